// AXI4 handshake, burst length and X checks on one port.
module eh_axi_sva #(
    parameter int unsigned NUM_PORTS = 1,
    parameter int unsigned PORT      = 0,
    parameter int unsigned ID_W      = 4,
    parameter int unsigned ADDR_W    = 32,
    parameter int unsigned DATA_W    = 128
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_PORTS-1:0][    ID_W-1:0] awid,
    input logic [NUM_PORTS-1:0][  ADDR_W-1:0] awaddr,
    input logic [NUM_PORTS-1:0][         7:0] awlen,
    input logic [NUM_PORTS-1:0][         2:0] awsize,
    input logic [NUM_PORTS-1:0][         1:0] awburst,
    input logic [NUM_PORTS-1:0]               awvalid,
    input logic [NUM_PORTS-1:0]               awready,
    input logic [NUM_PORTS-1:0][  DATA_W-1:0] wdata,
    input logic [NUM_PORTS-1:0][DATA_W/8-1:0] wstrb,
    input logic [NUM_PORTS-1:0]               wlast,
    input logic [NUM_PORTS-1:0]               wvalid,
    input logic [NUM_PORTS-1:0]               wready,
    input logic [NUM_PORTS-1:0][    ID_W-1:0] bid,
    input logic [NUM_PORTS-1:0][         1:0] bresp,
    input logic [NUM_PORTS-1:0]               bvalid,
    input logic [NUM_PORTS-1:0]               bready,
    input logic [NUM_PORTS-1:0][    ID_W-1:0] arid,
    input logic [NUM_PORTS-1:0][  ADDR_W-1:0] araddr,
    input logic [NUM_PORTS-1:0][         7:0] arlen,
    input logic [NUM_PORTS-1:0][         2:0] arsize,
    input logic [NUM_PORTS-1:0][         1:0] arburst,
    input logic [NUM_PORTS-1:0]               arvalid,
    input logic [NUM_PORTS-1:0]               arready,
    input logic [NUM_PORTS-1:0][    ID_W-1:0] rid,
    input logic [NUM_PORTS-1:0][  DATA_W-1:0] rdata,
    input logic [NUM_PORTS-1:0][         1:0] rresp,
    input logic [NUM_PORTS-1:0]               rlast,
    input logic [NUM_PORTS-1:0]               rvalid,
    input logic [NUM_PORTS-1:0]               rready
);

  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned BURSTS = 64;  // write bursts tracked between address and data
  localparam int unsigned BURST_W = $clog2(BURSTS);
  localparam int unsigned READ_DEPTH = 8;  // reads open per ID
  localparam int unsigned READ_W = $clog2(READ_DEPTH);

  if (PORT < NUM_PORTS) begin : g_port

    // ---------------------------------------------------------------------------
    // SIGNALS OF THIS PORT
    // ---------------------------------------------------------------------------
    logic            aw_fire;
    logic            w_fire;
    logic            b_fire;
    logic            ar_fire;
    logic            r_fire;
    logic [ID_W-1:0] r_id;
    logic [ID_W-1:0] b_id;

    assign aw_fire = awvalid[PORT] && awready[PORT];
    assign w_fire  = wvalid[PORT] && wready[PORT];
    assign b_fire  = bvalid[PORT] && bready[PORT];
    assign ar_fire = arvalid[PORT] && arready[PORT];
    assign r_fire  = rvalid[PORT] && rready[PORT];
    assign r_id    = rid[PORT];
    assign b_id    = bid[PORT];

    // ---------------------------------------------------------------------------
    // NO X AFTER RESET
    // ---------------------------------------------------------------------------
    a_control_known:
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {
          awvalid[PORT],
          awready[PORT],
          wvalid[PORT],
          wready[PORT],
          bvalid[PORT],
          bready[PORT],
          arvalid[PORT],
          arready[PORT],
          rvalid[PORT],
          rready[PORT]
        }
    ))
    else $error("AXI port %0d: a valid or ready is X", PORT);

    a_aw_known :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid[PORT] |-> !$isunknown(
        {awid[PORT], awaddr[PORT], awlen[PORT], awsize[PORT], awburst[PORT]}
    ))
    else $error("AXI port %0d: AW payload is X", PORT);

    a_w_known :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid[PORT] |-> !$isunknown(
        {wstrb[PORT], wlast[PORT]}
    ))
    else $error("AXI port %0d: W strobe or last is X", PORT);

    a_b_known :
    assert property (@(posedge clk) disable iff (!rst_n) bvalid[PORT] |-> !$isunknown(
        {bid[PORT], bresp[PORT]}
    ))
    else $error("AXI port %0d: B payload is X", PORT);

    a_ar_known :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid[PORT] |-> !$isunknown(
        {arid[PORT], araddr[PORT], arlen[PORT], arsize[PORT], arburst[PORT]}
    ))
    else $error("AXI port %0d: AR payload is X", PORT);

    a_r_known :
    assert property (@(posedge clk) disable iff (!rst_n) rvalid[PORT] |-> !$isunknown(
        {rid[PORT], rresp[PORT], rlast[PORT]}
    ))
    else $error("AXI port %0d: R payload is X", PORT);

    // ---------------------------------------------------------------------------
    // VALID HELD WITH STABLE PAYLOAD UNTIL READY
    // ---------------------------------------------------------------------------
    a_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      awvalid[PORT] && !awready[PORT] |=> awvalid[PORT] &&
        $stable(
        {awid[PORT], awaddr[PORT], awlen[PORT], awsize[PORT], awburst[PORT]}
    ))
    else $error("AXI port %0d: AW dropped or changed before AWREADY", PORT);

    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      wvalid[PORT] && !wready[PORT] |=> wvalid[PORT] && $stable(
        {wdata[PORT], wstrb[PORT], wlast[PORT]}
    ))
    else $error("AXI port %0d: W dropped or changed before WREADY", PORT);

    a_b_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      bvalid[PORT] && !bready[PORT] |=> bvalid[PORT] && $stable(
        {bid[PORT], bresp[PORT]}
    ))
    else $error("AXI port %0d: B dropped or changed before BREADY", PORT);

    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      arvalid[PORT] && !arready[PORT] |=> arvalid[PORT] &&
        $stable(
        {arid[PORT], araddr[PORT], arlen[PORT], arsize[PORT], arburst[PORT]}
    ))
    else $error("AXI port %0d: AR dropped or changed before ARREADY", PORT);

    a_r_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rvalid[PORT] && !rready[PORT] |=> rvalid[PORT] &&
        $stable(
        {rid[PORT], rdata[PORT], rresp[PORT], rlast[PORT]}
    ))
    else $error("AXI port %0d: R dropped or changed before RREADY", PORT);

    // ---------------------------------------------------------------------------
    // WLAST ON THE LAST BEAT
    // ---------------------------------------------------------------------------
    // W may lead AW, so both are counted per burst and compared once both are in.
    logic [      7:0] aw_len_of [BURSTS];
    logic [      8:0] w_beats_of[BURSTS];  // beats up to and including WLAST, 0 while open
    logic [BURST_W:0] aw_count;
    logic [BURST_W:0] w_count;
    logic [      8:0] w_beat;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        aw_count <= '0;
        w_count  <= '0;
        w_beat   <= '0;
      end else begin
        if (aw_fire) begin
          aw_len_of[aw_count[BURST_W-1:0]] <= awlen[PORT];
          aw_count                         <= aw_count + 1'b1;
        end
        if (w_fire) begin
          if (wlast[PORT]) begin
            w_beats_of[w_count[BURST_W-1:0]] <= w_beat + 1'b1;
            w_count                          <= w_count + 1'b1;
            w_beat                           <= '0;
          end else begin
            w_beat <= w_beat + 1'b1;
          end
        end
      end
    end

    // Address already in: WLAST exactly on beat AWLEN.
    a_wlast_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && (aw_count != w_count) |->
        (wlast[PORT] == (w_beat == {1'b0, aw_len_of[w_count[BURST_W-1:0]]})))
    else
      $error(
          "AXI port %0d: WLAST on beat %0d of a %0d-beat burst",
          PORT,
          w_beat,
          aw_len_of[w_count[BURST_W-1:0]] + 1
      );

    // Data ahead of its address: the beat count is checked when the address arrives.
    a_wlast_early :
    assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire && (w_count - aw_count) != '0 && (w_count - aw_count) <= (BURST_W + 1)'(BURSTS / 2) |->
        w_beats_of[aw_count[BURST_W-1:0]] == {1'b0, awlen[PORT]} + 9'd1)
    else
      $error("AXI port %0d: a burst sent ahead of its address had the wrong number of beats", PORT);

    // ---------------------------------------------------------------------------
    // RESPONSES ONLY FOR OPEN REQUESTS, RLAST ON THE LAST BEAT
    // ---------------------------------------------------------------------------
    logic [        7:0] read_len         [NUM_IDS] [READ_DEPTH];
    logic [   READ_W:0] read_head        [NUM_IDS];
    logic [   READ_W:0] read_tail        [NUM_IDS];
    logic [        8:0] r_beat           [NUM_IDS];
    logic [        8:0] writes_open      [NUM_IDS];
    logic [BURST_W+1:0] writes_with_data;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          read_head[i]   <= '0;
          read_tail[i]   <= '0;
          r_beat[i]      <= '0;
          writes_open[i] <= '0;
        end
        writes_with_data <= '0;
      end else begin
        if (ar_fire) begin
          read_len[arid[PORT]][read_tail[arid[PORT]][READ_W-1:0]] <= arlen[PORT];
          read_tail[arid[PORT]] <= read_tail[arid[PORT]] + 1'b1;
        end
        if (r_fire) begin
          if (rlast[PORT]) begin
            read_head[r_id] <= read_head[r_id] + 1'b1;
            r_beat[r_id]    <= '0;
          end else begin
            r_beat[r_id] <= r_beat[r_id] + 1'b1;
          end
        end
        if (aw_fire && !(b_fire && b_id == awid[PORT]))
          writes_open[awid[PORT]] <= writes_open[awid[PORT]] + 1'b1;
        if (b_fire && !(aw_fire && b_id == awid[PORT]))
          writes_open[b_id] <= writes_open[b_id] - 1'b1;
        writes_with_data <= writes_with_data + (BURST_W + 2)'(w_fire && wlast[PORT]) - (BURST_W + 2)'(b_fire);
      end
    end

    a_read_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire |-> (read_tail[arid[PORT]] - read_head[arid[PORT]]) < (READ_W + 1)'(READ_DEPTH))
    else
      $error(
          "AXI port %0d: more than %0d reads open on one ID, beyond this checker", PORT, READ_DEPTH
      );

    a_r_open :
    assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> read_head[r_id] != read_tail[r_id])
    else $error("AXI port %0d: read data for ID %0d, which has no read open", PORT, r_id);

    a_rlast_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      r_fire && read_head[r_id] != read_tail[r_id] |->
        (rlast[PORT] == (r_beat[r_id] == {1'b0, read_len[r_id][read_head[r_id][READ_W-1:0]]})))
    else $error("AXI port %0d: RLAST on beat %0d for ID %0d", PORT, r_beat[r_id], r_id);

    a_b_open :
    assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> writes_open[b_id] != '0)
    else $error("AXI port %0d: write response for ID %0d, which has no write open", PORT, b_id);

    a_b_after_data :
    assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> writes_with_data != '0)
    else $error("AXI port %0d: write response before the last data beat", PORT);

  end

endmodule
