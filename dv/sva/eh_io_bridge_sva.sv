// AXI4 slave protocol of the I/O ports and the bridge's handshakes with the home.
module eh_io_bridge_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_IO_PORTS = 2
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               init_done,
          eh_io_if.bridge                                     io,
          eh_lb_wr_if.writer                                  lbw,
          eh_lb_rd_if.reader                                  lbr,
    input logic              [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_awid,
    input logic              [NUM_IO_PORTS-1:0][  ADDR_W-1:0] io_awaddr,
    input logic              [NUM_IO_PORTS-1:0][         7:0] io_awlen,
    input logic              [NUM_IO_PORTS-1:0][         2:0] io_awsize,
    input logic              [NUM_IO_PORTS-1:0][         1:0] io_awburst,
    input logic              [NUM_IO_PORTS-1:0]               io_awvalid,
    input logic              [NUM_IO_PORTS-1:0]               io_awready,
    input logic              [NUM_IO_PORTS-1:0][  DATA_W-1:0] io_wdata,
    input logic              [NUM_IO_PORTS-1:0][  STRB_W-1:0] io_wstrb,
    input logic              [NUM_IO_PORTS-1:0]               io_wlast,
    input logic              [NUM_IO_PORTS-1:0]               io_wvalid,
    input logic              [NUM_IO_PORTS-1:0]               io_wready,
    input logic              [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_bid,
    input logic              [NUM_IO_PORTS-1:0][         1:0] io_bresp,
    input logic              [NUM_IO_PORTS-1:0]               io_bvalid,
    input logic              [NUM_IO_PORTS-1:0]               io_bready,
    input logic              [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_arid,
    input logic              [NUM_IO_PORTS-1:0][  ADDR_W-1:0] io_araddr,
    input logic              [NUM_IO_PORTS-1:0][         7:0] io_arlen,
    input logic              [NUM_IO_PORTS-1:0][         2:0] io_arsize,
    input logic              [NUM_IO_PORTS-1:0][         1:0] io_arburst,
    input logic              [NUM_IO_PORTS-1:0]               io_arvalid,
    input logic              [NUM_IO_PORTS-1:0]               io_arready,
    input logic              [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_rid,
    input logic              [NUM_IO_PORTS-1:0][  DATA_W-1:0] io_rdata,
    input logic              [NUM_IO_PORTS-1:0][         1:0] io_rresp,
    input logic              [NUM_IO_PORTS-1:0]               io_rlast,
    input logic              [NUM_IO_PORTS-1:0]               io_rvalid,
    input logic              [NUM_IO_PORTS-1:0]               io_rready
);

  // failures are counted so that a testbench can fold them into its verdict
  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  localparam int unsigned FIRST_AGENT = NUM_AGENTS - NUM_IO_PORTS;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  // LINE BUFFER AND ENGINE HANDSHAKES
  a_lbw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lbw.valid && !lbw.ready |=>
                   lbw.valid && $stable(
      {lbw.trk, lbw.beat, lbw.data, lbw.poison}
  ))
  else failed("a_lbw_stable");

  a_lbr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) lbr.valid && !lbr.ready |=>
                   lbr.valid && $stable(
      {lbr.trk, lbr.beat}
  ))

  else failed("a_lbr_stable");

  a_lbr_latency :
  assert property (@(posedge clk) disable iff (!rst_n) lbr.valid && lbr.ready |-> ##LB_RD_LAT lbr.rvalid)

  else failed("a_lbr_latency");

  a_wdata_done_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(io.wdata_done))

  else failed("a_wdata_done_one");

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_trk
    a_taken_after_ready :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && io.rdata_taken[t] |-> $past(
        io.rdata_ready[t]
    ))
    else failed("a_taken_after_ready");
  end

  // PER PORT
  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_port
    int unsigned requests;  // line requests not yet given a tracker
    int unsigned w_done;
    int unsigned b_done;
    int unsigned w_beat;
    int unsigned aw_len[$];
    int unsigned ar_len[IDS][$];
    int unsigned r_beat[IDS];
    int unsigned writes_open;  // AW accepted, B not yet sent
    int unsigned reads_open;  // AR accepted, last R not yet sent

    // READY gating
    a_no_ready_in_reset :
    assert property (@(posedge clk) !rst_n || !init_done |->
                     !io_awready[p] && !io_wready[p] && !io_arready[p])
    else failed("a_no_ready_in_reset");

    // master side
    a_aw_stable :
    assert property (@(posedge clk) disable iff (!rst_n) io_awvalid[p] && !io_awready[p] |=> io_awvalid[p]
                     && $stable(
        {io_awid[p], io_awaddr[p], io_awlen[p], io_awsize[p], io_awburst[p]}
    ))
    else failed("a_aw_stable");

    a_w_stable :
    assert property (@(posedge clk) disable iff (!rst_n) io_wvalid[p] && !io_wready[p] |=> io_wvalid[p]
                     && $stable(
        {io_wdata[p], io_wstrb[p], io_wlast[p]}
    ))

    else failed("a_w_stable");

    a_ar_stable :
    assert property (@(posedge clk) disable iff (!rst_n) io_arvalid[p] && !io_arready[p] |=> io_arvalid[p]
                     && $stable(
        {io_arid[p], io_araddr[p], io_arlen[p], io_arsize[p], io_arburst[p]}
    ))

    else failed("a_ar_stable");

    // slave side
    a_b_stable :
    assert property (@(posedge clk) disable iff (!rst_n) io_bvalid[p] && !io_bready[p] |=> io_bvalid[p]
                     && $stable(
        {io_bid[p], io_bresp[p]}
    ))
    else failed("a_b_stable");

    a_r_stable :
    assert property (@(posedge clk) disable iff (!rst_n) io_rvalid[p] && !io_rready[p] |=> io_rvalid[p]
                     && $stable(
        {io_rid[p], io_rdata[p], io_rresp[p], io_rlast[p]}
    ))

    else failed("a_r_stable");

    a_b_after_w :
    assert property (@(posedge clk) disable iff (!rst_n) io_bvalid[p] |-> w_done > b_done)

    else failed("a_b_after_w");

    a_no_exokay :
    assert property (@(posedge clk) disable iff (!rst_n) (io_bvalid[p] |-> io_bresp[p] inside {2'b00, 2'b10})
                     and (io_rvalid[p] |-> io_rresp[p] inside {2'b00, 2'b10}))

    else failed("a_no_exokay");

    // requests to the home
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n) io.req_valid[p] && !io.req_ready[p] |=>
                     io.req_valid[p] && $stable(
        io.req[p]
    ))
    else failed("a_req_stable");

    a_req_fields :
    assert property (@(posedge clk) disable iff (!rst_n) io.req_valid[p] |->
                     (io.req[p].op == TOP_IO_READ || io.req[p].op == TOP_IO_WRITE)
                     && io.req[p].agent == AGENT_W'(FIRST_AGENT + p)
                     && (io.req[p].op == TOP_IO_WRITE || !io.req[p].io_full)
                     && io.req[p].addr[OFFSET_W-1:0] == '0 && !io.req[p].allow_retry)

    else failed("a_req_fields");

    a_alloc_expected :
    assert property (@(posedge clk) disable iff (!rst_n) io.alloc_valid[p] |-> requests > 0)

    else failed("a_alloc_expected");

    a_writes_open :
    assert property (@(posedge clk) disable iff (!rst_n) writes_open <= 4)
    else failed("a_writes_open");

    a_reads_open :
    assert property (@(posedge clk) disable iff (!rst_n) reads_open <= 4)
    else failed("a_reads_open");

    c_four_writes :
    cover property (@(posedge clk) disable iff (!rst_n) writes_open == 4);

    c_four_reads :
    cover property (@(posedge clk) disable iff (!rst_n) reads_open == 4);

    c_b_slverr :
    cover property (@(posedge clk) disable iff (!rst_n) io_bvalid[p] && io_bready[p] && io_bresp[p] == 2'b10);

    c_r_backpressure :
    cover property (@(posedge clk) disable iff (!rst_n) io_rvalid[p] && !io_rready[p]);

    // BURST SCOREBOARD
    always @(posedge clk) begin
      if (!rst_n) begin
        requests = 0;
        w_done   = 0;
        b_done   = 0;
        w_beat   = 0;
        writes_open = 0;
        reads_open = 0;
        aw_len.delete();
        for (int i = 0; i < IDS; i++) begin
          ar_len[i].delete();
          r_beat[i] = 0;
        end
      end else begin
        if (io.req_valid[p] && io.req_ready[p]) begin
          requests++;
        end
        if (io.alloc_valid[p]) begin
          requests--;
        end

        if (io_awvalid[p] && io_awready[p]) begin
          aw_len.push_back(io_awlen[p]);
          writes_open++;
        end
        if (io_arvalid[p] && io_arready[p]) begin
          reads_open++;
        end
        if (io_rvalid[p] && io_rready[p] && io_rlast[p]) begin
          reads_open--;
        end
        if (io_wvalid[p] && io_wready[p]) begin
          a_w_has_aw :
          assert (aw_len.size() > 0)
          else failed($sformatf("port %0d: W beat accepted before its AW", p));
          if (aw_len.size() > 0) begin
            a_wlast_place :
            assert (io_wlast[p] == (w_beat == aw_len[0]))
            else failed($sformatf("port %0d: WLAST on beat %0d of %0d", p, w_beat, aw_len[0] + 1));
            if (w_beat == aw_len[0]) begin
              void'(aw_len.pop_front());
              w_beat = 0;
              w_done++;
            end else begin
              w_beat++;
            end
          end
        end
        if (io_bvalid[p] && io_bready[p]) begin
          b_done++;
          writes_open--;
        end

        if (io_arvalid[p] && io_arready[p]) begin
          ar_len[io_arid[p]].push_back(io_arlen[p]);
        end
        if (io_rvalid[p] && io_rready[p]) begin
          a_r_has_ar :
          assert (ar_len[io_rid[p]].size() > 0)
          else failed($sformatf("port %0d: R beat for ID %0d without a read", p, io_rid[p]));
          if (ar_len[io_rid[p]].size() > 0) begin
            a_rlast_place :
            assert (io_rlast[p] == (r_beat[io_rid[p]] == ar_len[io_rid[p]][0]))
            else
              failed($sformatf(
                     "port %0d: RLAST wrong on beat %0d of ID %0d", p, r_beat[io_rid[p]], io_rid[p]
                     ));
            if (r_beat[io_rid[p]] == ar_len[io_rid[p]][0]) begin
              void'(ar_len[io_rid[p]].pop_front());
              r_beat[io_rid[p]] = 0;
            end else begin
              r_beat[io_rid[p]]++;
            end
          end
        end
      end
    end
  end

endmodule

bind eh_io_bridge eh_io_bridge_sva #(.NUM_IO_PORTS(NUM_IO_PORTS)) u_io_bridge_sva (
    .init_done(init.init_done),
    .*
);
