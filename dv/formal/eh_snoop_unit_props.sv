// Formal harness of the snoop unit with two clusters that answer only what they owe and can be fenced.
module eh_snoop_unit_props
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 2,
    parameter bit          INVARIANTS   = 1'b1  // invariants that make the induction close
) (
    input logic                                 clk,
    input logic                                 post,
    input logic         [       TRK_W-1:0]      post_trk,
    input logic         [MAX_CLUSTERS-1:0]      post_targets,
    input snp_op_e                              post_opcode,
    input logic                                 rsp_valid,
    input logic         [             2:0]      rsp_cluster,
    input rsp_up_flit_t                         rsp,
    input logic         [             1:0]      dat_valid,
    input logic         [             1:0][2:0] dat_cluster,
    input dat_up_hdr_t  [             1:0]      dat_hdr,
    input logic         [NUM_CLUSTERS-1:0]      snp_credit,
    input logic                                 fence_ask,
    input logic         [             2:0]      fence_pick,
    input logic                                 readmit_ask,
    input logic         [             2:0]      readmit_pick,
    input logic                                 tick
);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);
  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // ---------------------------------------------------------------------------
  // DEVICE
  // ---------------------------------------------------------------------------
  eh_snp_if snp ();
  eh_upev_if up ();
  eh_fence_if fence ();

  assign fence.tick = tick;

  logic      [NUM_CLUSTERS-1:0] cl_snp_valid;
  snp_flit_t [NUM_CLUSTERS-1:0] cl_snp_flit;
  logic      [NUM_CLUSTERS-1:0] cl_snp_credit;

  eh_snoop_unit #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .snp          (snp.snoop),
      .up           (up.sink),
      .fence        (fence.snoop),
      .cl_snp_valid (cl_snp_valid),
      .cl_snp_flit  (cl_snp_flit),
      .cl_snp_credit(cl_snp_credit)
  );

  // ---------------------------------------------------------------------------
  // FENCE CONTROL
  // ---------------------------------------------------------------------------
  // One new fence a cycle. A cluster is re-admitted only once nothing is owed at it.
  logic [MAX_CLUSTERS-1:0] fenced_q;
  logic [MAX_CLUSTERS-1:0] fenced_prev_q;  // fenced in the cycle before
  logic [MAX_CLUSTERS-1:0] fence_set;
  logic [MAX_CLUSTERS-1:0] fence_clear;
  logic [NUM_CLUSTERS-1:0] owed_at;

  always_comb begin
    fence_set   = '0;
    fence_clear = '0;
    if (fence_ask && int'(fence_pick) < NUM_CLUSTERS) begin
      fence_set[fence_pick] = !fenced_q[fence_pick];
    end
    if (readmit_ask && int'(readmit_pick) < NUM_CLUSTERS && !fence_set[readmit_pick]) begin
      fence_clear[readmit_pick] = fenced_q[readmit_pick] && !owed_at[readmit_pick[0]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_q      <= '0;
      fenced_prev_q <= '0;
    end else begin
      fenced_q      <= (fenced_q | fence_set) & ~fence_clear;
      fenced_prev_q <= fenced_q;
    end
  end

  assign fence.fenced      = fenced_q;
  assign fence.fence_now   = fenced_q & ~fenced_prev_q;
  assign fence.readmit     = fenced_prev_q & ~fenced_q;
  assign fence.limit       = TIMEOUT_W'(1024);
  assign fence.force_fence = '0;
  assign fence.readmit_req = '0;

  // ---------------------------------------------------------------------------
  // EXPECTED ANSWERS
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] expected_q;  // posted, answer not yet seen
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] posted;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] answer;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] proxied;  // answered on behalf of a fenced cluster, lowest first
  logic [NUM_TRK-1:0]                   expected_any;
  logic                                 taken;
  logic                                 rsp_answer;
  logic [        1:0]                   dat_answer;

  // A forward is answered by its SnpResp and, when that says held 1 and fwd 1, all four FwdData beats in
  // either order. It counts as answered in the cycle after the last of them.
  logic [NUM_TRK-1:0]            fwd_q;
  logic [NUM_TRK-1:0]            fwd_resp_q;
  logic [NUM_TRK-1:0]            fwd_line_q;
  logic [NUM_TRK-1:0][BEATS-1:0] fwd_beats_q;
  logic [NUM_TRK-1:0]            fwd_done;

  assign taken = snp.valid && (snp.targets & ~snp.room) == '0;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (!rst_n) begin
        fwd_q[t]       <= 1'b0;
        fwd_resp_q[t]  <= 1'b0;
        fwd_line_q[t]  <= 1'b0;
        fwd_beats_q[t] <= '0;
      end else if (taken && snp.trk == TRK_W'(t)) begin
        fwd_q[t]       <= snp.opcode == SNP_FWD_SHARED || snp.opcode == SNP_FWD_UNIQUE;
        fwd_resp_q[t]  <= 1'b0;
        fwd_line_q[t]  <= 1'b0;
        fwd_beats_q[t] <= '0;
      end else begin
        if (up.rsp_valid && up.rsp.opcode == RSPU_SNP_RESP && up.rsp.htid == TRK_W'(t) && !fwd_resp_q[t]) begin
          fwd_resp_q[t] <= 1'b1;
          fwd_line_q[t] <= up.rsp.held && up.rsp.fwd;
        end
        for (int l = 0; l < 2; l++) begin
          if (up.dat_valid[l] && up.dat_hdr[l].opcode == DATU_FWD_DATA && up.dat_hdr[l].htid == TRK_W'(t)) begin
            fwd_beats_q[t][up.dat_hdr[l].beat] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_fwd_done
    assign fwd_done[t] = fwd_resp_q[t] && (!fwd_line_q[t] || fwd_beats_q[t] == '1);
  end

  assign rsp_answer = up.rsp_valid && (up.rsp.opcode == RSPU_SNP_RESP || up.rsp.opcode == RSPU_INV_ACK);

  for (genvar l = 0; l < 2; l++) begin : g_lane
    assign dat_answer[l] = up.dat_valid[l] && up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA &&
                           up.dat_hdr[l].beat == LAST_BEAT;
  end

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        posted[t][c] = taken && snp.trk == TRK_W'(t) && snp.targets[c];
        answer[t][c] = 1'b0;
        if (rsp_answer && up.rsp.htid == TRK_W'(t) && up.rsp_cluster == 3'(c)) begin
          answer[t][c] = 1'b1;
        end
        for (int l = 0; l < 2; l++) begin
          if (dat_answer[l] && up.dat_hdr[l].htid == TRK_W'(t) && up.dat_cluster[l] == 3'(c)) begin
            answer[t][c] = 1'b1;
          end
        end
        if (fwd_q[t]) begin
          answer[t][c] = fwd_done[t];
        end
      end
      expected_any[t] = expected_q[t] != '0;
      proxied[t] = '0;
      for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
        if (expected_q[t][c] && fenced_q[c] && !answer[t][c]) begin
          proxied[t]    = '0;
          proxied[t][c] = 1'b1;
        end
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      owed_at[c] = 1'b0;
      for (int t = 0; t < NUM_TRK; t++) begin
        owed_at[c] = owed_at[c] || expected_q[t][c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else begin
      expected_q <= (expected_q & ~answer & ~proxied) | posted;
    end
  end

  // ---------------------------------------------------------------------------
  // ENGINE AND CLUSTERS
  // ---------------------------------------------------------------------------
  // The engine posts to a cluster only once its earlier snoop of the tracker is answered. A cluster
  // answers once, and only a snoop it was sent. Other upstream messages pass freely.
  logic [     NUM_TRK-1:0][NUM_CLUSTERS-1:0] offered;
  logic [     NUM_TRK-1:0][NUM_CLUSTERS-1:0] offered_twice;
  logic                                      answers_legal;
  logic [NUM_CLUSTERS-1:0][    CREDIT_W-1:0] link_credit_q;

  always_comb begin
    answers_legal = 1'b1;
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        offered[t][c]       = 1'b0;
        offered_twice[t][c] = 1'b0;
        if (rsp_valid && (rsp.opcode == RSPU_SNP_RESP || rsp.opcode == RSPU_INV_ACK) &&
            rsp.htid == TRK_W'(t) && rsp_cluster == 3'(c)) begin
          offered[t][c] = 1'b1;
        end
        for (int l = 0; l < 2; l++) begin
          if (dat_valid[l] && dat_hdr[l].opcode == DATU_SNP_RESP_DATA && dat_hdr[l].beat == LAST_BEAT &&
              dat_hdr[l].htid == TRK_W'(t) && dat_cluster[l] == 3'(c)) begin
            offered_twice[t][c] = offered[t][c];
            offered[t][c]       = 1'b1;
          end
        end
        if ((offered[t][c] && !expected_q[t][c]) || offered_twice[t][c]) begin
          answers_legal = 1'b0;
        end
      end
    end
  end

  always_comb begin
    snp.valid     = post && post_targets != '0 && (post_targets & ~CLUSTER_MASK) == '0 &&
                    (post_targets[NUM_CLUSTERS-1:0] & expected_q[post_trk]) == '0;
    snp.trk = post_trk;
    snp.targets = post_targets;
    snp.opcode = post_opcode;
    snp.line = '0;
    snp.req_agent = '0;
    snp.req_txn = '0;

    up.rsp_valid = rsp_valid && answers_legal && int'(rsp_cluster) < NUM_CLUSTERS;
    up.rsp_cluster = rsp_cluster;
    up.rsp = rsp;
    for (int l = 0; l < 2; l++) begin
      up.dat_valid[l]   = dat_valid[l] && answers_legal && int'(dat_cluster[l]) < NUM_CLUSTERS;
      up.dat_cluster[l] = dat_cluster[l];
      up.dat_hdr[l]     = dat_hdr[l];
    end
  end

  // a cluster returns no more snoop credits than its buffers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_credit_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (fenced_q[c]) begin
          link_credit_q[c] <= '0;
        end else begin
          link_credit_q[c] <= link_credit_q[c] + CREDIT_W'(cl_snp_credit[c]) - CREDIT_W'(cl_snp_valid[c]);
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_credit
    assign cl_snp_credit[c] = snp_credit[c] && link_credit_q[c] != '1;
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] outstanding;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] outstanding_q;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] posted_q;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] answer_q;
  logic [NUM_TRK-1:0]                   proxy_q;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] dropped;  // cleared without an answer
  logic                                 past_valid_q = 1'b0;

  // cycles in a row a snoop has been pending at a fenced cluster
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0][1:0] fenced_wait_q;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0]      at_fenced;

  // one bit per tracker or pair, so each property is one expression
  logic [NUM_TRK-1:0]                   clear_ok;
  logic [NUM_TRK-1:0]                   proxy_dropped;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] bound_ok;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] fwd_open_ok;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] age_kept_ok;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] age_range_ok;

  // forward answer timers
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0][2:0] age;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0][2:0] age_q;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0]      on_link;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0]      on_link_q;

  assign age = u_dut.u_collect.age_q;

  always_comb begin
    on_link = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cl_snp_valid[c]) begin
        on_link[cl_snp_flit[c].htid][c] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        at_fenced[t][c] = outstanding[t][c] && fenced_q[c];
        bound_ok[t][c]  = !at_fenced[t][c] || (fenced_wait_q[t][c] < 2'(NUM_CLUSTERS));
        // an open forward keeps its owner's bit until the whole answer is in or the owner is fenced
        fwd_open_ok[t][c] = !(expected_q[t][c] && fwd_q[t] && !fwd_done[t] && !fenced_q[c]) ||
                            outstanding[t][c];
        // an answer timer that stays outstanding only counts up, apart from the send
        age_kept_ok[t][c] = !(outstanding_q[t][c] && outstanding[t][c] && !on_link_q[t][c]) ||
                            (age[t][c] >= age_q[t][c]);
        age_range_ok[t][c] = !outstanding[t][c] || (age[t][c] <= 3'd6);
      end
      dropped[t] = outstanding_q[t] & ~outstanding[t] & ~answer_q[t];
      // cleared by an answer, or by one proxy answer for a cluster that was fenced
      clear_ok[t] = (dropped[t] == '0) || (snp.proxy[t] && ((dropped[t] & (dropped[t] - 1'b1)) == '0) &&
                                          ((dropped[t] & ~fenced_prev_q[NUM_CLUSTERS-1:0]) == '0));
      proxy_dropped[t] = dropped[t] != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (!rst_n || !at_fenced[t][c]) begin
          fenced_wait_q[t][c] <= '0;
        end else if (fenced_wait_q[t][c] != 2'd3) begin
          fenced_wait_q[t][c] <= fenced_wait_q[t][c] + 1'b1;
        end
      end
    end
  end

  assign outstanding = u_dut.u_collect.outstanding;

  always_ff @(posedge clk) begin
    outstanding_q <= outstanding;
    posted_q      <= posted;
    answer_q      <= answer;
    proxy_q       <= snp.proxy;
    age_q         <= age;
    on_link_q     <= on_link;
    past_valid_q  <= rst_n;
  end

  always_ff @(posedge clk) begin
    if (rst_n && past_valid_q) begin
      set_by_post : assert ((outstanding & ~outstanding_q & ~posted_q) == '0);
      cleared_by_answer : assert (clear_ok == '1);
      proxy_with_drop : assert ((snp.proxy & ~proxy_dropped) == '0);
      fwd_timer_kept : assert (age_kept_ok == '1);
      // the link register may still hold a flit chosen before the fence, nothing follows
      nothing_to_fenced : assert ((cl_snp_valid & fenced_prev_q[NUM_CLUSTERS-1:0]) == '0);
    end
    if (rst_n) begin
      if (INVARIANTS) begin
        outstanding_exact : assert (outstanding == expected_q);
        fwd_state_exact : assert (u_dut.u_collect.fwd_q == fwd_q && u_dut.u_collect.fwd_resp_q == fwd_resp_q &&
                                  u_dut.u_collect.fwd_line_q == fwd_line_q &&
                                  u_dut.u_collect.fwd_beats_q == fwd_beats_q);
        age_in_range : assert (age_range_ok == '1);
      end
      fwd_open : assert (fwd_open_ok == '1);
      pending_while_owed : assert ((expected_any & ~snp.pending) == '0);
      pending_only_owed : assert ((snp.pending & ~expected_any) == '0);

      // a snoop pending at a fenced cluster is answered on its behalf within NUM_CLUSTERS cycles
      proxy_bound : assert (bound_ok == '1);
      no_timeout_fenced : assert ((fence.snp_timeout & fenced_prev_q) == '0);
      room_fenced : assert ((fenced_q[NUM_CLUSTERS-1:0] & ~snp.room[NUM_CLUSTERS-1:0]) == '0);
    end
  end

endmodule
