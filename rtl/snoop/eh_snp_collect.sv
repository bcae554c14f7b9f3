// Outstanding snoop answers, one bit and one answer timer per tracker and cluster.
module eh_snp_collect
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         take,
    input  logic           [       TRK_W-1:0]            take_trk,
    input  logic           [MAX_CLUSTERS-1:0]            take_targets,
           eh_upev_if.sink                               up,
    input  logic           [NUM_CLUSTERS-1:0]            sent,         // snoop flit on the link
    input  logic           [NUM_CLUSTERS-1:0][TRK_W-1:0] sent_trk,
    input  logic           [MAX_CLUSTERS-1:0]            fenced,
    input  logic                                         tick,
    output logic           [     NUM_TRK-1:0]            pending,
    output logic           [     NUM_TRK-1:0]            proxy,
    output logic           [MAX_CLUSTERS-1:0]            timeout,
    output logic           [       TRK_W-1:0]            timeout_trk
);

  localparam int unsigned LANES = up.LANES;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  // answer age: 0 while queued or idle, 1 when sent, one more a tick, overdue at 6
  localparam int unsigned AGE_W = 3;
  localparam logic [AGE_W-1:0] AGE_SENT = AGE_W'(1);
  localparam logic [AGE_W-1:0] AGE_OVERDUE = AGE_W'(6);

  // ---------------------------------------------------------------------------
  // ANSWERS
  // ---------------------------------------------------------------------------
  // FwdData is not an answer: only the owner's own SnpResp ends a forward.
  logic             rsp_answer;
  logic [LANES-1:0] dat_answer;

  assign rsp_answer = up.rsp_valid && ((up.rsp.opcode == RSPU_SNP_RESP) || (up.rsp.opcode == RSPU_INV_ACK));

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign dat_answer[l] = up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA) &&
                           (up.dat_hdr[l].beat == LAST_BEAT);
  end

  // ---------------------------------------------------------------------------
  // OUTSTANDING BITS
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] outstanding;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] set;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] clear;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0] proxy_pick;  // answered on behalf of a fenced cluster

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        set[t][c]   = take && (take_trk == TRK_W'(t)) && take_targets[c];
        clear[t][c] = rsp_answer && (up.rsp.htid == TRK_W'(t)) && (up.rsp_cluster == 3'(c));
        for (int l = 0; l < LANES; l++) begin
          if (dat_answer[l] && (up.dat_hdr[l].htid == TRK_W'(t)) && (up.dat_cluster[l] == 3'(c))) begin
            clear[t][c] = 1'b1;
          end
        end
      end
    end
  end

  // PROXY ANSWERS
  // One fenced cluster a tracker per cycle, the lowest first, so the engine sees at most one proxy
  // answer per tracker and cycle. A real answer that arrives in the fence cycle wins.
  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      proxy_pick[t] = '0;
      for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
        if (outstanding[t][c] && fenced[c] && !clear[t][c]) begin
          proxy_pick[t]    = '0;
          proxy_pick[t][c] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      proxy       <= '0;
    end else begin
      outstanding <= (outstanding & ~clear & ~proxy_pick) | set;
      for (int t = 0; t < NUM_TRK; t++) begin
        proxy[t] <= proxy_pick[t] != '0;
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_pending
    assign pending[t] = outstanding[t] != '0;
  end

  // ---------------------------------------------------------------------------
  // ANSWER TIMERS
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0][AGE_W-1:0] age_q;
  logic [NUM_TRK-1:0][NUM_CLUSTERS-1:0]            overdue;

  // The ages are not reset, to keep the reset fan-out off the slot read path. An age counts only while
  // its outstanding bit is set, and that bit is reset.
  always_ff @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (!outstanding[t][c] || clear[t][c] || proxy_pick[t][c]) begin
          age_q[t][c] <= '0;
        end else if (sent[c] && (sent_trk[c] == TRK_W'(t))) begin
          age_q[t][c] <= AGE_SENT;
        end else if (tick && (age_q[t][c] != '0) && (age_q[t][c] != AGE_OVERDUE)) begin
          age_q[t][c] <= age_q[t][c] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        overdue[t][c] = outstanding[t][c] && (age_q[t][c] == AGE_OVERDUE);
      end
    end
  end

  // REPORT
  // One cluster a cycle, once until it is fenced.
  logic [NUM_CLUSTERS-1:0] overdue_any;
  logic [NUM_CLUSTERS-1:0] reported_q;
  logic [NUM_CLUSTERS-1:0] report;
  logic [   TRK_W-1:0]     report_trk;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      overdue_any[c] = 1'b0;
      for (int t = 0; t < NUM_TRK; t++) begin
        overdue_any[c] = overdue_any[c] || overdue[t][c];
      end
      overdue_any[c] = overdue_any[c] && !reported_q[c] && !fenced[c];
    end
  end

  always_comb begin
    report     = '0;
    report_trk = '0;
    for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
      if (overdue_any[c]) begin
        report    = '0;
        report[c] = 1'b1;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int t = NUM_TRK - 1; t >= 0; t--) begin
        if (report[c] && overdue[t][c]) begin
          report_trk = TRK_W'(t);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported_q  <= '0;
      timeout     <= '0;
      timeout_trk <= '0;
    end else begin
      reported_q  <= (reported_q | report) & ~fenced[NUM_CLUSTERS-1:0];
      timeout     <= MAX_CLUSTERS'(report);
      timeout_trk <= report_trk;
    end
  end

endmodule
