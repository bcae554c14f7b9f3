// Bound checker of the snoop unit: link credits, queue order and outstanding answers.
module eh_snoop_unit_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned QUEUE_DEPTH  = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
          eh_snp_if.snoop                                  snp,
          eh_upev_if.sink                                  up,
    input logic           [NUM_CLUSTERS-1:0]               cl_snp_valid,
    input snp_flit_t      [NUM_CLUSTERS-1:0]               cl_snp_flit,
    input logic           [NUM_CLUSTERS-1:0]               cl_snp_credit,
    input logic           [NUM_CLUSTERS-1:0][CREDIT_W-1:0] credit,
    input logic           [NUM_CLUSTERS-1:0]               send
);

  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);
  localparam int unsigned MAX_CREDITS = (1 << CREDIT_W) - 1;
  localparam int unsigned SLOTS = QUEUE_DEPTH + 1;  // queue and link register
  localparam int unsigned SLOT_W = $clog2(SLOTS + 1);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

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
  // PER CLUSTER: CREDITS AND QUEUE ORDER
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    logic [CREDIT_W:0] link_credit;  // credits returned less flits sent, one bit wider
    snp_flit_t expected[SLOTS];
    logic [SLOT_W-1:0] queued;
    int unsigned head;
    int unsigned tail;
    snp_flit_t pushed;

    assign pushed.opcode    = snp.opcode;
    assign pushed.htid      = snp.trk;
    assign pushed.line      = snp.line;
    assign pushed.req_agent = snp.req_agent;
    assign pushed.req_txn   = snp.req_txn;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        link_credit <= '0;
        queued      <= '0;
        head        <= 0;
        tail        <= 0;
      end else begin
        link_credit <= link_credit + (CREDIT_W + 1)'(cl_snp_credit[c]) - (CREDIT_W + 1)'(cl_snp_valid[c]);
        queued <= queued + SLOT_W'(accepted && snp.targets[c]) - SLOT_W'(cl_snp_valid[c]);
        if (accepted && snp.targets[c]) begin
          expected[tail] <= pushed;
          tail           <= (tail + 1) % SLOTS;
        end
        if (cl_snp_valid[c]) begin
          head <= (head + 1) % SLOTS;
        end
      end
    end

    a_credit_max :
    assert property (@(posedge clk) disable iff (!rst_n)
      link_credit <= (CREDIT_W + 1)'(MAX_CREDITS));

    a_credit_held :
    assert property (@(posedge clk) disable iff (!rst_n) cl_snp_valid[c] |-> (link_credit != '0));

    a_credit_count :
    assert property (@(posedge clk) disable iff (!rst_n)
      (CREDIT_W + 1)'(credit[c]) == link_credit - (CREDIT_W + 1)'(cl_snp_valid[c]));

    a_send_credit :
    assert property (@(posedge clk) disable iff (!rst_n) send[c] |-> (credit[c] != '0));

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queued <= SLOT_W'(SLOTS));

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp.room[c] == ((queued - SLOT_W'(cl_snp_valid[c])) < SLOT_W'(QUEUE_DEPTH)));

    a_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      cl_snp_valid[c] |-> (queued != '0) && (cl_snp_flit[c] == expected[head]));
  end

  for (genvar c = NUM_CLUSTERS; c < MAX_CLUSTERS; c++) begin : g_absent
    a_no_room :
    assert property (@(posedge clk) disable iff (!rst_n) !snp.room[c]);
  end

  // ---------------------------------------------------------------------------
  // OUTSTANDING ANSWERS
  // ---------------------------------------------------------------------------
  // Each snoop is followed from the handshake through its flit on the cluster's link to the one answer
  // that cluster gives: SnpResp, InvAck or the last SnpRespData beat. FwdData is never an answer.
  int unsigned queued_snoops[NUM_TRK][NUM_CLUSTERS];  // accepted, not yet on the link
  int unsigned sent_snoops[NUM_TRK][NUM_CLUSTERS];  // on the link, not answered
  int unsigned answers[NUM_TRK][NUM_CLUSTERS];  // answers seen this cycle
  logic [NUM_TRK-1:0] waiting_answer;

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        answers[t][c] = 0;
      end
    end
    if (up.rsp_valid && ((up.rsp.opcode == RSPU_SNP_RESP) || (up.rsp.opcode == RSPU_INV_ACK)) &&
        (int'(up.rsp_cluster) < NUM_CLUSTERS)) begin
      answers[up.rsp.htid][up.rsp_cluster]++;
    end
    for (int l = 0; l < up.LANES; l++) begin
      if (up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA) &&
          (up.dat_hdr[l].beat == LAST_BEAT) && (int'(up.dat_cluster[l]) < NUM_CLUSTERS)) begin
        answers[up.dat_hdr[l].htid][up.dat_cluster[l]]++;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (!rst_n) begin
          queued_snoops[t][c] <= 0;
          sent_snoops[t][c]   <= 0;
        end else begin
          queued_snoops[t][c] <= queued_snoops[t][c] +
              int'(accepted && (snp.trk == TRK_W'(t)) && snp.targets[c]) -
              int'(cl_snp_valid[c] && (cl_snp_flit[c].htid == TRK_W'(t)));
          sent_snoops[t][c] <= sent_snoops[t][c] +
              int'(cl_snp_valid[c] && (cl_snp_flit[c].htid == TRK_W'(t))) - answers[t][c];
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      waiting_answer[t] = 1'b0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (queued_snoops[t][c] != 0 || sent_snoops[t][c] != 0) begin
          waiting_answer[t] = 1'b1;
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_trk
    // the engine closes a tracker only while pending is low
    a_pending :
    assert property (@(posedge clk) disable iff (!rst_n) snp.pending[t] == waiting_answer[t])
    else
      $error(
          "tracker %0d pending is %b with snoops unanswered %b",
          t,
          $sampled(
              snp.pending[t]
          ),
          $sampled(
              waiting_answer[t]
          )
      );

    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      a_post_once :
      assert property (@(posedge clk) disable iff (!rst_n)
        accepted && (snp.trk == TRK_W'(t)) && snp.targets[c] |->
          (queued_snoops[t][c] == 0) && (sent_snoops[t][c] == 0))
      else $error("second snoop of tracker %0d to cluster %0d before the first was answered", t, c);

      a_flit_accepted :
      assert property (@(posedge clk) disable iff (!rst_n)
        cl_snp_valid[c] && (cl_snp_flit[c].htid == TRK_W'(t)) |-> queued_snoops[t][c] != 0)
      else $error("snoop flit of tracker %0d on link %0d without a handshake", t, c);

      a_answer_once :
      assert property (@(posedge clk) disable iff (!rst_n) answers[t][c] <= sent_snoops[t][c])
      else $error("answer from cluster %0d for tracker %0d without a snoop sent", c, t);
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
    .cl_snp_valid (cl_snp_valid),
    .cl_snp_flit  (cl_snp_flit),
    .cl_snp_credit(cl_snp_credit),
    .credit       (credit),
    .send         (send)
);

// Bound checker of the answer collection: each outstanding bit follows its own post and answer.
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
          eh_upev_if.sink                                      up,
    input logic           [     NUM_TRK-1:0][NUM_CLUSTERS-1:0] outstanding,
    input logic           [     NUM_TRK-1:0]                   pending
);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] posted;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] answered;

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
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_trk
    a_pending_any :
    assert property (@(posedge clk) disable iff (!rst_n) pending[t] == (outstanding[t] != '0));

    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      a_set_by_post :
      assert property (@(posedge clk) disable iff (!rst_n)
        !outstanding[t][c] ##1 outstanding[t][c] |-> $past(
          posted[t][c]
      ));

      a_cleared_by_answer :
      assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[t][c] ##1 !outstanding[t][c] |-> $past(
          answered[t][c]
      ));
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
    .up          (up),
    .outstanding (outstanding),
    .pending     (pending)
);
