// Assertions on the memory interface: AXI4 master rules, slot traffic and engine requests.
module eh_mem_if_sva
  import eh_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             init_done,
          eh_memreq_if.mem                  req,
          eh_lb_wr_if.writer                lbw,
          eh_lb_rd_if.reader                lbr,
          eh_err_if.mem                     err,
    input logic              [MEM_ID_W-1:0] mem_awid,
    input logic              [  ADDR_W-1:0] mem_awaddr,
    input logic              [         7:0] mem_awlen,
    input logic              [         2:0] mem_awsize,
    input logic              [         1:0] mem_awburst,
    input logic                             mem_awlock,
    input logic              [         3:0] mem_awcache,
    input logic              [         2:0] mem_awprot,
    input logic                             mem_awvalid,
    input logic                             mem_awready,
    input logic              [  DATA_W-1:0] mem_wdata,
    input logic              [  STRB_W-1:0] mem_wstrb,
    input logic                             mem_wlast,
    input logic                             mem_wuser,
    input logic                             mem_wvalid,
    input logic                             mem_wready,
    input logic              [MEM_ID_W-1:0] mem_bid,
    input logic              [         1:0] mem_bresp,
    input logic                             mem_bvalid,
    input logic                             mem_bready,
    input logic              [MEM_ID_W-1:0] mem_arid,
    input logic              [  ADDR_W-1:0] mem_araddr,
    input logic              [         7:0] mem_arlen,
    input logic              [         2:0] mem_arsize,
    input logic              [         1:0] mem_arburst,
    input logic                             mem_arlock,
    input logic              [         3:0] mem_arcache,
    input logic              [         2:0] mem_arprot,
    input logic                             mem_arvalid,
    input logic                             mem_arready,
    input logic              [MEM_ID_W-1:0] mem_rid,
    input logic              [  DATA_W-1:0] mem_rdata,
    input logic              [         1:0] mem_rresp,
    input logic                             mem_rlast,
    input logic                             mem_ruser,
    input logic                             mem_rvalid,
    input logic                             mem_rready
);

  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // ---------------------------------------------------------------------------
  // OUTSTANDING TRANSACTIONS PER TRACKER
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0]             rd_asked_q;  // engine read not yet done
  logic [NUM_TRK-1:0]             ar_open_q;  // AR sent, last R beat not yet seen
  logic [NUM_TRK-1:0][BEAT_W-1:0] r_beat_q;
  logic [NUM_TRK-1:0]             aw_open_q;  // AW sent, B not yet seen
  logic                           ar_fire;
  logic                           aw_fire;
  logic                           r_fire;
  logic                           w_fire;
  logic                           b_fire;
  logic [ BEAT_W-1:0]             w_beat_q;

  assign ar_fire = mem_arvalid && mem_arready;
  assign aw_fire = mem_awvalid && mem_awready;
  assign r_fire  = mem_rvalid && mem_rready;
  assign w_fire  = mem_wvalid && mem_wready;
  assign b_fire  = mem_bvalid && mem_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_asked_q <= '0;
      ar_open_q  <= '0;
      r_beat_q   <= '0;
      aw_open_q  <= '0;
      w_beat_q   <= '0;
    end else begin
      if (req.rd_valid) rd_asked_q[req.rd_trk] <= 1'b1;
      if (req.rd_done) rd_asked_q[req.rd_done_trk] <= 1'b0;
      if (ar_fire) ar_open_q[mem_arid] <= 1'b1;
      if (r_fire) begin
        r_beat_q[mem_rid] <= r_beat_q[mem_rid] + 1'b1;
        if (mem_rlast) ar_open_q[mem_rid] <= 1'b0;
      end
      if (aw_fire) aw_open_q[mem_awid] <= 1'b1;
      if (b_fire) aw_open_q[mem_bid] <= 1'b0;
      if (w_fire) w_beat_q <= w_beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AXI VALID HELD WITH STABLE PAYLOAD
  // ---------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mem_arvalid && !mem_arready |=> mem_arvalid &&
                   $stable(
      {mem_arid, mem_araddr, mem_arlen, mem_arsize, mem_arburst, mem_arlock,
                            mem_arcache, mem_arprot}
  ))
  else failed("a_ar_stable");
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mem_awvalid && !mem_awready |=> mem_awvalid &&
                   $stable(
      {mem_awid, mem_awaddr, mem_awlen, mem_awsize, mem_awburst, mem_awlock,
                            mem_awcache, mem_awprot}
  ))
  else failed("a_aw_stable");
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid && !mem_wready |=> mem_wvalid &&
                   $stable(
      {mem_wdata, mem_wstrb, mem_wlast, mem_wuser}
  ))
  else failed("a_w_stable");

  // ---------------------------------------------------------------------------
  // WRITE STROBES
  // ---------------------------------------------------------------------------
  // W beats follow the accepted writes in order, and only a masked write may clear a strobe.
  bit          masked_order[$];
  int unsigned w_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      masked_order.delete();
      w_beat = 0;
    end else begin
      if (req.wr_valid && req.wr_ready) begin
        masked_order.push_back(req.wr_masked);
      end
      if (mem_wvalid && mem_wready) begin
        a_w_has_write :
        assert (masked_order.size() > 0)
        else failed("a_w_has_write");
        if (masked_order.size() > 0) begin
          a_wstrb_full :
          assert (masked_order[0] || mem_wstrb == '1)
          else failed("a_wstrb_full");
          if (w_beat == BEATS - 1) begin
            void'(masked_order.pop_front());
            w_beat = 0;
          end else begin
            w_beat++;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BURSTS
  // ---------------------------------------------------------------------------
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) mem_arvalid |-> mem_arlen == 8'(BEATS - 1) &&
                   mem_arsize == 3'($clog2(
      STRB_W
  )) && mem_arburst == 2'b01 && mem_araddr[OFFSET_W-1:0] == '0)
  else failed("a_ar_burst");
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) mem_awvalid |-> mem_awlen == 8'(BEATS - 1) &&
                   mem_awsize == 3'($clog2(
      STRB_W
  )) && mem_awburst == 2'b01 && mem_awaddr[OFFSET_W-1:0] == '0)
  else failed("a_aw_burst");
  a_wlast_on_fourth_beat :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wvalid |-> mem_wlast == (w_beat_q == BEAT_W'(BEATS - 1)))
  else failed("a_wlast_on_fourth_beat");
  a_no_second_read_of_a_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_open_q[mem_arid])
  else failed("a_no_second_read_of_a_tracker");
  a_no_second_write_of_a_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_open_q[mem_awid])
  else failed("a_no_second_write_of_a_tracker");

  // ---------------------------------------------------------------------------
  // RESPONSES, the memory side's part
  // ---------------------------------------------------------------------------
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |-> mem_rready && mem_bready)
  else failed("a_rready_high");
  a_r_for_open_read :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> ar_open_q[mem_rid])
  else failed("a_r_for_open_read");
  a_rlast_on_fourth_beat :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> mem_rlast == (r_beat_q[mem_rid] == BEAT_W'(BEATS - 1)))
  else failed("a_rlast_on_fourth_beat");
  a_b_for_open_write :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> aw_open_q[mem_bid])
  else failed("a_b_for_open_write");

  // ---------------------------------------------------------------------------
  // INITIALIZATION, SLOTS AND ENGINE
  // ---------------------------------------------------------------------------
  a_nothing_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !mem_arvalid && !mem_awvalid && !mem_wvalid && !lbr.valid)
  else failed("a_nothing_before_init");
  a_slot_write_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) lbw.valid |-> lbw.ready)
  else failed("a_slot_write_never_waits");
  a_slot_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) lbr.valid && lbr.ready |-> ##LB_RD_LAT lbr.rvalid)
  else failed("a_slot_read_returns");
  a_one_read_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) req.rd_valid |-> !rd_asked_q[req.rd_trk])
  else failed("a_one_read_per_tracker");
  a_done_for_asked_read :
  assert property (@(posedge clk) disable iff (!rst_n) req.rd_done |-> rd_asked_q[req.rd_done_trk])
  else failed("a_done_for_asked_read");
  a_poison_report_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) err.mem_poison |-> lbw.valid && lbw.poison &&
                   err.mem_poison_trk == lbw.trk)
  else failed("a_poison_report_with_beat");
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        mem_arvalid,
        mem_awvalid,
        mem_wvalid,
        mem_rready,
        mem_bready,
        lbw.valid,
        lbr.valid,
        req.rd_done,
        req.wr_done,
        req.wr_ready
      }
  ))
  else failed("a_known_control");

endmodule

bind eh_mem_if eh_mem_if_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init.init_done),
    .req        (req),
    .lbw        (lbw),
    .lbr        (lbr),
    .err        (err),
    .mem_awid   (mem_awid),
    .mem_awaddr (mem_awaddr),
    .mem_awlen  (mem_awlen),
    .mem_awsize (mem_awsize),
    .mem_awburst(mem_awburst),
    .mem_awlock (mem_awlock),
    .mem_awcache(mem_awcache),
    .mem_awprot (mem_awprot),
    .mem_awvalid(mem_awvalid),
    .mem_awready(mem_awready),
    .mem_wdata  (mem_wdata),
    .mem_wstrb  (mem_wstrb),
    .mem_wlast  (mem_wlast),
    .mem_wuser  (mem_wuser),
    .mem_wvalid (mem_wvalid),
    .mem_wready (mem_wready),
    .mem_bid    (mem_bid),
    .mem_bresp  (mem_bresp),
    .mem_bvalid (mem_bvalid),
    .mem_bready (mem_bready),
    .mem_arid   (mem_arid),
    .mem_araddr (mem_araddr),
    .mem_arlen  (mem_arlen),
    .mem_arsize (mem_arsize),
    .mem_arburst(mem_arburst),
    .mem_arlock (mem_arlock),
    .mem_arcache(mem_arcache),
    .mem_arprot (mem_arprot),
    .mem_arvalid(mem_arvalid),
    .mem_arready(mem_arready),
    .mem_rid    (mem_rid),
    .mem_rdata  (mem_rdata),
    .mem_rresp  (mem_rresp),
    .mem_rlast  (mem_rlast),
    .mem_ruser  (mem_ruser),
    .mem_rvalid (mem_rvalid),
    .mem_rready (mem_rready)
);
