// Assertions on the response router: link credits, message order and the sent pulses.
module eh_rsp_router_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 init_done,
    input logic              [NUM_CLUSTERS-1:0] cl_rspu_valid,
    input logic              [NUM_CLUSTERS-1:0] cl_rspu_credit,
    input logic              [NUM_CLUSTERS-1:0] cl_datu_valid,
    input logic              [NUM_CLUSTERS-1:0] cl_datu_credit,
    input logic              [NUM_CLUSTERS-1:0] cl_rspd_valid,
    input rsp_dn_flit_t      [NUM_CLUSTERS-1:0] cl_rspd_flit,
    input logic              [NUM_CLUSTERS-1:0] cl_rspd_credit,
    input logic              [NUM_CLUSTERS-1:0] cl_datd_valid,
    input dat_dn_flit_t      [NUM_CLUSTERS-1:0] cl_datd_flit,
    input logic              [NUM_CLUSTERS-1:0] cl_datd_credit,
          eh_fence_if.router                    fence,
    input logic              [NUM_CLUSTERS-1:0] rsp_sent,
    input logic              [NUM_CLUSTERS-1:0][TRK_W-1:0] rsp_sent_trk,
    input logic              [NUM_CLUSTERS-1:0] dat_sent,
    input logic              [NUM_CLUSTERS-1:0][TRK_W-1:0] dat_sent_trk,
    input logic                                 discard_q,
    input logic              [       TRK_W-1:0] discard_trk_q,
          eh_upev_if.router                     up,
          eh_dnmsg_if.router                    dn,
          eh_dnmsg_if.router                    retry,
          eh_lb_wr_if.writer                    lbw0,
          eh_lb_wr_if.writer                    lbw1,
          eh_lb_rd_if.reader                    lbr
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned CREDIT_MAX = (1 << CREDIT_W) - 1;

  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  function automatic logic engine_rsp(input rsp_dn_op_e opcode);
    return (opcode != RSPD_RETRY_ACK) && (opcode != RSPD_PCRD_GRANT);
  endfunction

  function automatic logic dat_last(input dat_dn_flit_t flit);
    return (flit.opcode == DATD_ATOMIC_DATA) || (flit.beat == BEAT_W'(BEATS - 1));
  endfunction

  // ---------------------------------------------------------------------------
  // DESCRIPTORS AND SLOT PORTS
  // ---------------------------------------------------------------------------
  a_dn_cluster_exists :
  assert property (@(posedge clk) disable iff (!rst_n) dn.valid |-> 32'(dn.cluster) < NUM_CLUSTERS)
  else failed("a_dn_cluster_exists");
  a_retry_cluster_exists :
  assert property (@(posedge clk) disable iff (!rst_n) retry.valid |-> 32'(retry.cluster) < NUM_CLUSTERS)
  else failed("a_retry_cluster_exists");
  a_retry_kinds :
  assert property (@(posedge clk) disable iff (!rst_n) retry.valid |->
                   retry.msg.kind inside {DN_RETRY_ACK, DN_PCRD_GRANT})
  else failed("a_retry_kinds");
  a_slot_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n) lbr.valid && lbr.ready |-> ##LB_RD_LAT lbr.rvalid)
  else failed("a_slot_read_returns");
  a_slot_read_return_was_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n [* LB_RD_LAT] ##1 lbr.rvalid |-> $past(
      lbr.valid && lbr.ready, LB_RD_LAT
  ))
  else failed("a_slot_read_return_was_asked");
  a_lane0_even :
  assert property (@(posedge clk) disable iff (!rst_n) lbw0.valid |-> !lbw0.trk[0])
  else failed("a_lane0_even");
  a_lane1_odd :
  assert property (@(posedge clk) disable iff (!rst_n) lbw1.valid |-> lbw1.trk[0])
  else failed("a_lane1_odd");
  a_beat_reported_when_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   up.dat_valid == {lbw1.valid && lbw1.ready, lbw0.valid && lbw0.ready})
  else failed("a_beat_reported_when_written");

  logic [MAX_CLUSTERS-1:0] fenced;
  logic [MAX_CLUSTERS-1:0] fenced_q;

  assign fenced = fence.fenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_q <= '0;
    end else begin
      fenced_q <= fenced;
    end
  end

  // a message for a fenced cluster is reported sent in the next cycle
  a_discard_sent :
  assert property (@(posedge clk) disable iff (!rst_n) dn.valid && fenced[dn.cluster] |=> dn.sent[$past(
      dn.msg.trk
  )])
  else failed("a_discard_sent");

  // ---------------------------------------------------------------------------
  // PER CLUSTER
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    logic [COUNT_W-1:0] rspu_given_q;  // credits returned less messages drained
    logic [COUNT_W-1:0] rspu_held_q;  // credits the cluster still holds
    logic [COUNT_W-1:0] datu_given_q;
    logic [COUNT_W-1:0] datu_held_q;
    logic [COUNT_W-1:0] rspd_credit_q;
    logic [COUNT_W-1:0] datd_credit_q;
    logic [ BEAT_W-1:0] next_beat_q;
    logic [  TRK_W-1:0] msg_trk_q;
    logic               rsp_drained;
    logic [        1:0] dat_drained;

    assign rsp_drained = up.rsp_valid && (up.rsp_cluster == 3'(c));
    assign dat_drained[0] = up.dat_valid[0] && (up.dat_cluster[0] == 3'(c));
    assign dat_drained[1] = up.dat_valid[1] && (up.dat_cluster[1] == 3'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rspu_given_q  <= '0;
        rspu_held_q   <= '0;
        datu_given_q  <= '0;
        datu_held_q   <= '0;
        rspd_credit_q <= '0;
        datd_credit_q <= '0;
        next_beat_q   <= '0;
        msg_trk_q     <= '0;
      end else begin
        // A fenced cluster holds nothing at the home, and comes back as after reset.
        if (fenced[c] || fence.readmit[c]) begin
          rspu_given_q  <= '0;
          datu_given_q  <= '0;
          rspd_credit_q <= '0;
          datd_credit_q <= '0;
        end else begin
          rspu_given_q <= rspu_given_q + COUNT_W'(cl_rspu_credit[c]) - COUNT_W'(rsp_drained);
          datu_given_q <= datu_given_q + COUNT_W'(cl_datu_credit[c]) - COUNT_W'($countones(
              dat_drained
          ));
          rspd_credit_q <= rspd_credit_q + COUNT_W'(cl_rspd_credit[c]) - COUNT_W'(cl_rspd_valid[c]);
          datd_credit_q <= datd_credit_q + COUNT_W'(cl_datd_credit[c]) - COUNT_W'(cl_datd_valid[c]);
        end
        if (fence.readmit[c]) begin
          rspu_held_q <= '0;
          datu_held_q <= '0;
        end else begin
          rspu_held_q <= rspu_held_q + COUNT_W'(cl_rspu_credit[c]) - COUNT_W'(cl_rspu_valid[c]);
          datu_held_q <= datu_held_q + COUNT_W'(cl_datu_credit[c]) - COUNT_W'(cl_datu_valid[c]);
        end
        // a message cut by the fence is not finished after re-admission
        if (cl_datd_valid[c]) begin
          next_beat_q <= dat_last(cl_datd_flit[c]) ? '0 : cl_datd_flit[c].beat + 1'b1;
          msg_trk_q   <= cl_datd_flit[c].htid;
        end else if (fenced[c]) begin
          next_beat_q <= '0;
        end
      end
    end

    // upstream credits never exceed the buffers, and none before initialization
    a_rspu_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) rspu_given_q <= COUNT_W'(RSP_UP_CREDITS))
    else failed("a_rspu_credit_bound");
    a_datu_credit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) datu_given_q <= COUNT_W'(DAT_UP_CREDITS))
    else failed("a_datu_credit_bound");
    a_no_credit_before_init :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspu_credit[c] || cl_datu_credit[c] |-> $past(
        rst_n && init_done
    ))
    else failed("a_no_credit_before_init");
    a_rspu_sent_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspu_valid[c] |-> rspu_held_q != '0)
    else failed("a_rspu_sent_with_credit");
    a_datu_sent_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datu_valid[c] |-> datu_held_q != '0)
    else failed("a_datu_sent_with_credit");

    // nothing goes to a fenced cluster and nothing of it is delivered
    a_nothing_down_fenced :
    assert property (@(posedge clk) disable iff (!rst_n) fenced_q[c] |->
                     !cl_rspd_valid[c] && !cl_datd_valid[c] && !cl_rspu_credit[c] && !cl_datu_credit[c])
    else failed("a_nothing_down_fenced");
    a_nothing_up_fenced :
    assert property (@(posedge clk) disable iff (!rst_n) fenced[c] |->
                     (dat_drained == '0) && !(rsp_drained && fenced_q[c]))
    else failed("a_nothing_up_fenced");
    a_room_fenced :
    assert property (@(posedge clk) disable iff (!rst_n) fenced[c] |-> dn.room[c])
    else failed("a_room_fenced");

    // downstream flits only on a held credit, counters within range
    a_rspd_flit_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspd_valid[c] |-> rspd_credit_q != '0)
    else failed("a_rspd_flit_has_credit");
    a_datd_flit_has_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datd_valid[c] |-> datd_credit_q != '0)
    else failed("a_datd_flit_has_credit");
    a_rspd_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) rspd_credit_q <= COUNT_W'(CREDIT_MAX))
    else failed("a_rspd_credit_range");
    a_datd_credit_range :
    assert property (@(posedge clk) disable iff (!rst_n) datd_credit_q <= COUNT_W'(CREDIT_MAX))
    else failed("a_datd_credit_range");

    // the beats of one DAT-down message follow each other in beat order
    a_datd_beat_order :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datd_valid[c] |->
                     (cl_datd_flit[c].opcode == DATD_ATOMIC_DATA) ? (next_beat_q == '0) :
                     (cl_datd_flit[c].beat == next_beat_q) &&
                     ((next_beat_q == '0) || (cl_datd_flit[c].htid == msg_trk_q)))
    else failed("a_datd_beat_order");

    // every last flit of an engine message raises its tracker's sent bit
    a_rspd_sent :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspd_valid[c] && engine_rsp(
        cl_rspd_flit[c].opcode
    ) |-> dn.sent[cl_rspd_flit[c].htid])
    else failed("a_rspd_sent");
    a_datd_sent :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datd_valid[c] && dat_last(
        cl_datd_flit[c]
    ) |-> dn.sent[cl_datd_flit[c].htid])
    else failed("a_datd_sent");
  end

  // ---------------------------------------------------------------------------
  // ONE SENT PULSE PER MESSAGE
  // ---------------------------------------------------------------------------
  // Messages of a fenced cluster leave without a flit, and two of one tracker may share a pulse.
  logic        [NUM_TRK-1:0] last_flit;
  logic        [NUM_TRK-1:0] quiet_sent;
  int unsigned               last_flits;

  always_comb begin
    last_flit  = '0;
    quiet_sent = '0;
    last_flits = 0;
    if (discard_q) begin
      quiet_sent[discard_trk_q] = 1'b1;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (fenced[c] || fenced_q[c]) begin
        if (rsp_sent[c]) quiet_sent[rsp_sent_trk[c]] = 1'b1;
        if (dat_sent[c]) quiet_sent[dat_sent_trk[c]] = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cl_rspd_valid[c] && engine_rsp(cl_rspd_flit[c].opcode)) begin
        last_flit[cl_rspd_flit[c].htid] = 1'b1;
        last_flits++;
      end
      if (cl_datd_valid[c] && dat_last(cl_datd_flit[c])) begin
        last_flit[cl_datd_flit[c].htid] = 1'b1;
        last_flits++;
      end
    end
  end

  a_sent_only_with_last_flit :
  assert property (@(posedge clk) disable iff (!rst_n) (dn.sent & ~last_flit & ~quiet_sent) == '0)
  else failed("a_sent_only_with_last_flit");
  a_one_message_of_a_tracker_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (quiet_sent == '0) |-> $countones(dn.sent) == last_flits)
  else failed("a_one_message_of_a_tracker_a_cycle");

endmodule

bind eh_rsp_router eh_rsp_router_sva #(
    .NUM_CLUSTERS(NUM_CLUSTERS)
) u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init.init_done),
    .cl_rspu_valid (cl_rspu_valid),
    .cl_rspu_credit(cl_rspu_credit),
    .cl_datu_valid (cl_datu_valid),
    .cl_datu_credit(cl_datu_credit),
    .cl_rspd_valid (cl_rspd_valid),
    .cl_rspd_flit  (cl_rspd_flit),
    .cl_rspd_credit(cl_rspd_credit),
    .cl_datd_valid (cl_datd_valid),
    .cl_datd_flit  (cl_datd_flit),
    .cl_datd_credit(cl_datd_credit),
    .fence         (fence),
    .rsp_sent      (rsp_sent),
    .rsp_sent_trk  (rsp_sent_trk),
    .dat_sent      (dat_sent),
    .dat_sent_trk  (dat_sent_trk),
    .discard_q     (discard_q),
    .discard_trk_q (discard_trk_q),
    .up            (up),
    .dn            (dn),
    .retry         (retry),
    .lbw0          (lbw0),
    .lbw1          (lbw1),
    .lbr           (lbr)
);
