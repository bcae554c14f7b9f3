// Bound checker of the snoop unit: link credits, queue order, outstanding answers, proxies and timers.
module eh_snoop_unit_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned QUEUE_DEPTH  = 4
) (
    input logic                                              clk,
    input logic                                              rst_n,
          eh_snp_if.snoop                                    snp,
          eh_upev_if.sink                                    up,
          eh_fence_if.snoop                                  fence,
    input logic             [NUM_CLUSTERS-1:0]               cl_snp_valid,
    input snp_flit_t        [NUM_CLUSTERS-1:0]               cl_snp_flit,
    input logic             [NUM_CLUSTERS-1:0]               cl_snp_credit,
    input logic             [NUM_CLUSTERS-1:0][CREDIT_W-1:0] credit,
    input logic             [NUM_CLUSTERS-1:0]               send,
    input logic             [NUM_CLUSTERS-1:0]               discard
);

  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);
  localparam int unsigned MAX_CREDITS = (1 << CREDIT_W) - 1;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 2);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  logic [MAX_CLUSTERS-1:0] fenced;
  logic [MAX_CLUSTERS-1:0] fenced_q;  // fenced in the cycle before

  assign fenced = fence.fenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_q <= '0;
    end else begin
      fenced_q <= fenced;
    end
  end

  // ---------------------------------------------------------------------------
  // MULTICAST
  // ---------------------------------------------------------------------------
  // handshake as the engine sees it, every target must have room
  logic accepted;

  assign accepted = snp.valid && ((snp.targets & ~snp.room) == '0);

  a_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp.valid |-> (snp.targets != '0) && ((snp.targets & ~CLUSTER_MASK) == '0));

  // ---------------------------------------------------------------------------
  // PER CLUSTER: CREDITS, QUEUE ORDER, NOTHING TO A FENCED CLUSTER
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    logic [CREDIT_W:0] link_credit;  // credits returned less flits sent, zero while fenced
    snp_flit_t expected[QUEUE_DEPTH];
    logic [COUNT_W-1:0] queued;
    int unsigned head;
    int unsigned tail;
    snp_flit_t pushed;
    snp_flit_t next_flit_q;
    logic pushing;

    assign pushed.opcode    = snp.opcode;
    assign pushed.htid      = snp.trk;
    assign pushed.line      = snp.line;
    assign pushed.req_agent = snp.req_agent;
    assign pushed.req_txn   = snp.req_txn;
    assign pushing          = accepted && snp.targets[c] && !fenced[c];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        link_credit <= '0;
        queued      <= '0;
        head        <= 0;
        tail        <= 0;
      end else begin
        if (fenced[c]) begin
          link_credit <= '0;
        end else begin
          link_credit <= link_credit + (CREDIT_W + 1)'(cl_snp_credit[c]) - (CREDIT_W + 1)'(cl_snp_valid[c]);
        end
        queued <= queued + COUNT_W'(pushing) - COUNT_W'(send[c] || discard[c]);
        if (pushing) begin
          expected[tail] <= pushed;
          tail           <= (tail + 1) % QUEUE_DEPTH;
        end
        if (send[c] || discard[c]) begin
          head <= (head + 1) % QUEUE_DEPTH;
        end
        if (send[c]) begin
          next_flit_q <= expected[head];
        end
      end
    end

    a_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_credit <= (CREDIT_W + 1)'(MAX_CREDITS));

    a_credit_held :
    assert property (@(posedge clk) disable iff (!rst_n) cl_snp_valid[c] && !fenced_q[c] |-> (link_credit != '0));

    a_credit_count :
    assert property (@(posedge clk) disable iff (!rst_n) !fenced_q[c] |->
      (CREDIT_W + 1)'(credit[c]) == link_credit - (CREDIT_W + 1)'(cl_snp_valid[c]));

    a_send_credit :
    assert property (@(posedge clk) disable iff (!rst_n) send[c] |-> (credit[c] != '0) && !fenced[c]);

    a_discard_fenced :
    assert property (@(posedge clk) disable iff (!rst_n) discard[c] |-> fenced[c] && (queued != '0));

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queued <= COUNT_W'(QUEUE_DEPTH));

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp.room[c] == ((queued < COUNT_W'(QUEUE_DEPTH)) || fenced[c]));

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      cl_snp_valid[c] |-> (cl_snp_flit[c] == next_flit_q));

    // The link register still shows a flit chosen before the fence, nothing after it. Proved in
    // dv/formal as nothing_to_fenced.
    a_nothing_to_fenced :
    assert property (@(posedge clk) disable iff (!rst_n) fenced_q[c] |-> !cl_snp_valid[c]);

    a_fenced_drains :
    assert property (@(posedge clk) disable iff (!rst_n) fenced[c] && (queued != '0) |-> discard[c]);
  end

  for (genvar c = NUM_CLUSTERS; c < MAX_CLUSTERS; c++) begin : g_absent
    a_no_room :
    assert property (@(posedge clk) disable iff (!rst_n) !snp.room[c]);
  end

  // ---------------------------------------------------------------------------
  // OUTSTANDING ANSWERS AND PROXIES
  // ---------------------------------------------------------------------------
  // Each snoop is followed from the handshake to the one answer its cluster gives (SnpResp, InvAck or
  // the last SnpRespData beat) or to the proxy answer given for a fenced cluster, lowest cluster first.
  // A forward is answered a cycle after both its SnpResp and, with fwd 1, its four FwdData beats are in.
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] pair_q;  // taken, not answered
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] on_link_q;  // the flit went out
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] answers;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] proxy_due;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] proxy_due_q;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] on_link;

  // forward answers
  logic [NUM_TRK-1:0]            fwd_snoop_q;
  logic [NUM_TRK-1:0]            fwd_resp_in_q;
  logic [NUM_TRK-1:0]            fwd_line_q;
  logic [NUM_TRK-1:0][BEATS-1:0] fwd_beats_in_q;
  logic [NUM_TRK-1:0]            fwd_answered;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (!rst_n) begin
        fwd_snoop_q[t]    <= 1'b0;
        fwd_resp_in_q[t]  <= 1'b0;
        fwd_line_q[t]     <= 1'b0;
        fwd_beats_in_q[t] <= '0;
      end else if (accepted && (snp.trk == TRK_W'(t))) begin
        fwd_snoop_q[t]    <= snp.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE};
        fwd_resp_in_q[t]  <= 1'b0;
        fwd_line_q[t]     <= 1'b0;
        fwd_beats_in_q[t] <= '0;
      end else begin
        if (up.rsp_valid && (up.rsp.opcode == RSPU_SNP_RESP) && (up.rsp.htid == TRK_W'(t)) &&
            !fwd_resp_in_q[t]) begin
          fwd_resp_in_q[t] <= 1'b1;
          fwd_line_q[t]    <= up.rsp.held && up.rsp.fwd;
        end
        for (int l = 0; l < up.LANES; l++) begin
          if (up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_FWD_DATA) && (up.dat_hdr[l].htid == TRK_W'(t))) begin
            fwd_beats_in_q[t][up.dat_hdr[l].beat] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_fwd_answered
    assign fwd_answered[t] = fwd_resp_in_q[t] && (!fwd_line_q[t] || (fwd_beats_in_q[t] == '1));
  end

  always_comb begin
    answers = '0;
    on_link = '0;
    if (up.rsp_valid && ((up.rsp.opcode == RSPU_SNP_RESP) || (up.rsp.opcode == RSPU_INV_ACK)) &&
        (int'(up.rsp_cluster) < NUM_CLUSTERS) && !fwd_snoop_q[up.rsp.htid]) begin
      answers[up.rsp.htid][up.rsp_cluster] = 1'b1;
    end
    for (int l = 0; l < up.LANES; l++) begin
      if (up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA) &&
          (up.dat_hdr[l].beat == LAST_BEAT) && (int'(up.dat_cluster[l]) < NUM_CLUSTERS) &&
          !fwd_snoop_q[up.dat_hdr[l].htid]) begin
        answers[up.dat_hdr[l].htid][up.dat_cluster[l]] = 1'b1;
      end
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (fwd_snoop_q[t] && fwd_answered[t]) begin
        answers[t] = pair_q[t];
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cl_snp_valid[c]) begin
        on_link[cl_snp_flit[c].htid][c] = 1'b1;
      end
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      proxy_due[t] = '0;
      for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
        if (pair_q[t][c] && fenced[c] && !answers[t][c]) begin
          proxy_due[t]    = '0;
          proxy_due[t][c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (!rst_n) begin
          pair_q[t][c]      <= 1'b0;
          on_link_q[t][c]   <= 1'b0;
          proxy_due_q[t][c] <= 1'b0;
        end else begin
          pair_q[t][c] <= (pair_q[t][c] && !answers[t][c] && !proxy_due[t][c]) ||
                          (accepted && (snp.trk == TRK_W'(t)) && snp.targets[c]);
          on_link_q[t][c] <= (on_link_q[t][c] || on_link[t][c]) && pair_q[t][c] && !answers[t][c] &&
                             !proxy_due[t][c];
          proxy_due_q[t][c] <= proxy_due[t][c];
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_trk
    // the engine closes a tracker only while pending is low
    a_pending :
    assert property (@(posedge clk) disable iff (!rst_n) snp.pending[t] == (pair_q[t] != '0))
    else $error("tracker %0d pending is %b, snoops unanswered %b", t, $sampled(snp.pending[t]),
                $sampled(pair_q[t]));

    // a snoop pending at a fenced cluster is answered on its behalf in the next cycle
    a_proxy_at_once :
    assert property (@(posedge clk) disable iff (!rst_n) snp.proxy[t] == (proxy_due_q[t] != '0))
    else $error("tracker %0d proxy answer %b, expected %b", t, $sampled(snp.proxy[t]),
                $sampled(proxy_due_q[t] != '0));

    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      // proved in dv/formal as proxy_bound
      a_proxy_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
        (pair_q[t][c] && fenced[c]) [* NUM_CLUSTERS] |=> !(pair_q[t][c] && fenced[c]))
      else $error("tracker %0d still waits on fenced cluster %0d", t, c);

      a_post_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        accepted && (snp.trk == TRK_W'(t)) && snp.targets[c] |-> !pair_q[t][c])
      else $error("second snoop of tracker %0d to cluster %0d before the first was answered", t, c);

      a_flit_accepted :
      assert property (@(posedge clk) disable iff (!rst_n) on_link[t][c] |-> pair_q[t][c] && !on_link_q[t][c])
      else $error("snoop flit of tracker %0d on link %0d without a handshake", t, c);

      a_answer_once :
      assert property (@(posedge clk) disable iff (!rst_n) answers[t][c] |-> on_link_q[t][c])
      else $error("answer from cluster %0d for tracker %0d without a snoop sent", c, t);
    end
  end

  // ---------------------------------------------------------------------------
  // ANSWER AND CREDIT TIMERS
  // ---------------------------------------------------------------------------
  // A timeout names a cluster that was not fenced and a tracker whose wait there is at least the limit.
  // A wait past 1.25 times the limit and 16 cycles has been reported or fenced. A wait that spans a
  // TIMEOUT write is held to the smallest limit in force during it for the first rule and to the
  // largest for the second.
  int unsigned limit;
  longint unsigned now;
  longint unsigned sent_at[NUM_TRK][NUM_CLUSTERS];
  int unsigned low_limit[NUM_TRK][NUM_CLUSTERS];
  int unsigned high_limit[NUM_TRK][NUM_CLUSTERS];
  logic [NUM_CLUSTERS-1:0] told_q;  // reported since the cluster was last unfenced

  assign limit = (fence.limit < 16) ? 16 : int'(fence.limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now    <= 0;
      told_q <= '0;
    end else begin
      now    <= now + 1;
      told_q <= (told_q | fence.snp_timeout[NUM_CLUSTERS-1:0]) & ~fenced[NUM_CLUSTERS-1:0];
      for (int t = 0; t < NUM_TRK; t++) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (on_link[t][c]) begin
            sent_at[t][c]    <= now;
            low_limit[t][c]  <= limit;
            high_limit[t][c] <= limit;
          end else begin
            low_limit[t][c]  <= (limit < low_limit[t][c]) ? limit : low_limit[t][c];
            high_limit[t][c] <= (limit > high_limit[t][c]) ? limit : high_limit[t][c];
          end
        end
      end
    end
  end

  a_timeout_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(fence.snp_timeout) && ((fence.snp_timeout & ~CLUSTER_MASK) == '0));

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_timer
    a_timeout_late_enough :
    assert property (@(posedge clk) disable iff (!rst_n) fence.snp_timeout[c] |->
      !fenced_q[c] && (now - sent_at[fence.snp_timeout_trk][c] >=
                       longint'(low_limit[fence.snp_timeout_trk][c])))
    else $error("cluster %0d timed out on tracker %0d too early", c, $sampled(fence.snp_timeout_trk));

    for (genvar t = 0; t < NUM_TRK; t++) begin : g_trk
      a_timeout_in_time :
      assert property (@(posedge clk) disable iff (!rst_n)
        on_link_q[t][c] && !fenced[c] &&
          (now - sent_at[t][c] > longint'(high_limit[t][c] + high_limit[t][c] / 4 + 16)) |->
          told_q[c] || fence.snp_timeout[c])
      else $error("tracker %0d waits on cluster %0d past its limit without a timeout", t, c);
    end
  end

  // ---------------------------------------------------------------------------
  // FORWARD ANSWER TIMER
  // ---------------------------------------------------------------------------
  // A forward stays outstanding at its owner, and timed from the send, until the SnpResp and, with fwd 1,
  // all four FwdData beats are in, or until the owner is fenced.
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] fwd_wait_q;  // forward on the owner's link, answer not whole

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (!rst_n) begin
          fwd_wait_q[t][c] <= 1'b0;
        end else if (on_link[t][c]) begin
          fwd_wait_q[t][c] <= fwd_snoop_q[t];
        end else if (fwd_answered[t] || fenced[c]) begin
          fwd_wait_q[t][c] <= 1'b0;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_fwd
    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_owner
      a_fwd_pending :
      assert property (@(posedge clk) disable iff (!rst_n)
        fwd_wait_q[t][c] && !fwd_answered[t] && !fenced[c] |-> snp.pending[t])
      else $error("tracker %0d forward at cluster %0d no longer pending before its answer is whole", t, c);

      a_fwd_timed :
      assert property (@(posedge clk) disable iff (!rst_n)
        fwd_wait_q[t][c] && !fwd_answered[t] && !fenced[c] &&
          (now - sent_at[t][c] > longint'(high_limit[t][c] + high_limit[t][c] / 4 + 16)) |->
          told_q[c] || fence.snp_timeout[c])
      else $error("tracker %0d forward at cluster %0d past its limit without a timeout", t, c);
    end
  end

endmodule

bind eh_snoop_unit eh_snoop_unit_sva #(
    .NUM_CLUSTERS(NUM_CLUSTERS),
    .QUEUE_DEPTH (QUEUE_DEPTH)
) u_snoop_unit_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .snp          (snp),
    .up           (up),
    .fence        (fence),
    .cl_snp_valid (cl_snp_valid),
    .cl_snp_flit  (cl_snp_flit),
    .cl_snp_credit(cl_snp_credit),
    .credit       (credit),
    .send         (send),
    .discard      (discard)
);

// Bound checker of the answer collection: each outstanding bit follows its own post, answer or proxy.
module eh_snp_collect_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                take,
    input logic           [       TRK_W-1:0]                   take_trk,
    input logic           [MAX_CLUSTERS-1:0]                   take_targets,
    input logic                                                take_fwd,
          eh_upev_if.sink                                      up,
    input logic           [MAX_CLUSTERS-1:0]                   fenced,
    input logic           [     NUM_TRK-1:0][NUM_CLUSTERS-1:0] outstanding,
    input logic           [     NUM_TRK-1:0][NUM_CLUSTERS-1:0] proxy_pick,
    input logic           [     NUM_TRK-1:0]                   pending
);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] posted;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] answered;

  // a forward counts as answered once its SnpResp and, with fwd 1, all four FwdData beats were in
  logic [NUM_TRK-1:0]            fwd_taken_q;
  logic [NUM_TRK-1:0]            resp_seen_q;
  logic [NUM_TRK-1:0]            line_due_q;
  logic [NUM_TRK-1:0][BEATS-1:0] beats_seen_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (!rst_n) begin
        fwd_taken_q[t]  <= 1'b0;
        resp_seen_q[t]  <= 1'b0;
        line_due_q[t]   <= 1'b0;
        beats_seen_q[t] <= '0;
      end else if (take && (take_trk == TRK_W'(t))) begin
        fwd_taken_q[t]  <= take_fwd;
        resp_seen_q[t]  <= 1'b0;
        line_due_q[t]   <= 1'b0;
        beats_seen_q[t] <= '0;
      end else begin
        if (up.rsp_valid && (up.rsp.opcode == RSPU_SNP_RESP) && (up.rsp.htid == TRK_W'(t)) && !resp_seen_q[t]) begin
          resp_seen_q[t] <= 1'b1;
          line_due_q[t]  <= up.rsp.held && up.rsp.fwd;
        end
        for (int l = 0; l < up.LANES; l++) begin
          if (up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_FWD_DATA) && (up.dat_hdr[l].htid == TRK_W'(t))) begin
            beats_seen_q[t][up.dat_hdr[l].beat] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        posted[t][c] = take && take_trk == TRK_W'(t) && take_targets[c];
        answered[t][c] = up.rsp_valid && (up.rsp.opcode == RSPU_SNP_RESP || up.rsp.opcode == RSPU_INV_ACK) &&
                         up.rsp.htid == TRK_W'(t) && up.rsp_cluster == 3'(c);
        for (int l = 0; l < up.LANES; l++) begin
          if (up.dat_valid[l] && up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA &&
              up.dat_hdr[l].beat == LAST_BEAT && up.dat_hdr[l].htid == TRK_W'(t) &&
              up.dat_cluster[l] == 3'(c)) begin
            answered[t][c] = 1'b1;
          end
        end
        if (fwd_taken_q[t]) begin
          answered[t][c] = resp_seen_q[t] && (!line_due_q[t] || (beats_seen_q[t] == '1));
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_trk
    a_pending_any :
    assert property (@(posedge clk) disable iff (!rst_n) pending[t] == (outstanding[t] != '0));

    a_one_proxy :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(proxy_pick[t]));

    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      a_set_by_post :
      assert property (@(posedge clk) disable iff (!rst_n)
        !outstanding[t][c] ##1 outstanding[t][c] |-> $past(
          posted[t][c]
      ));

      a_cleared_by_answer :
      assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[t][c] ##1 !outstanding[t][c] |-> $past(
          answered[t][c] || proxy_pick[t][c]
      ));

      a_proxy_fenced :
      assert property (@(posedge clk) disable iff (!rst_n)
        proxy_pick[t][c] |-> fenced[c] && outstanding[t][c] && !answered[t][c]);
    end
  end

endmodule

bind eh_snp_collect eh_snp_collect_sva #(
    .NUM_CLUSTERS(NUM_CLUSTERS)
) u_snp_collect_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (take),
    .take_trk    (take_trk),
    .take_targets(take_targets),
    .take_fwd    (take_fwd),
    .up          (up),
    .fenced      (fenced),
    .outstanding (outstanding),
    .proxy_pick  (proxy_pick),
    .pending     (pending)
);
