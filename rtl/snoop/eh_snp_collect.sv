// Outstanding snoop answers, one bit and one answer timer per tracker and cluster.
module eh_snp_collect
  import eh_pkg::*;
  import eh_pe_pkg::spread_up;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         take,
    input  logic           [       TRK_W-1:0]            take_trk,
    input  logic           [MAX_CLUSTERS-1:0]            take_targets,
    input  logic                                         take_fwd,     // SnpFwdShared or SnpFwdUnique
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
  logic             rsp_answer;
  logic [LANES-1:0] dat_answer;
  logic             snp_resp;
  logic [LANES-1:0] fwd_beat;

  assign rsp_answer = up.rsp_valid && ((up.rsp.opcode == RSPU_SNP_RESP) || (up.rsp.opcode == RSPU_INV_ACK));
  assign snp_resp   = up.rsp_valid && (up.rsp.opcode == RSPU_SNP_RESP);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign dat_answer[l] = up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA) &&
                           (up.dat_hdr[l].beat == LAST_BEAT);
    assign fwd_beat[l]   = up.dat_valid[l] && (up.dat_hdr[l].opcode == DATU_FWD_DATA);
  end

  // FORWARD ANSWERS
  // A forward is answered by the owner's SnpResp and, when it says fwd 1, all four FwdData beats, in
  // either order. Its bit is cleared from these registered flags a cycle after the last part, so that the
  // upstream lanes stay out of the clear and the answer timer keeps running until the line is in.
  logic [NUM_TRK-1:0]            fwd_q;       // the tracker's snoop is a forward
  logic [NUM_TRK-1:0]            fwd_resp_q;  // owner's SnpResp in
  logic [NUM_TRK-1:0]            fwd_line_q;  // that SnpResp said held 1, fwd 1
  logic [NUM_TRK-1:0][BEATS-1:0] fwd_beats_q;
  logic [NUM_TRK-1:0]            fwd_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_q       <= '0;
      fwd_resp_q  <= '0;
      fwd_line_q  <= '0;
      fwd_beats_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TRK; t++) begin
        if (take && (take_trk == TRK_W'(t))) begin
          fwd_q[t]       <= take_fwd;
          fwd_resp_q[t]  <= 1'b0;
          fwd_line_q[t]  <= 1'b0;
          fwd_beats_q[t] <= '0;
        end else begin
          if (snp_resp && (up.rsp.htid == TRK_W'(t)) && !fwd_resp_q[t]) begin
            fwd_resp_q[t] <= 1'b1;
            fwd_line_q[t] <= up.rsp.held && up.rsp.fwd;
          end
          for (int l = 0; l < LANES; l++) begin
            if (fwd_beat[l] && (up.dat_hdr[l].htid == TRK_W'(t))) begin
              fwd_beats_q[t][up.dat_hdr[l].beat] <= 1'b1;
            end
          end
        end
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_fwd_done
    assign fwd_done[t] = fwd_resp_q[t] && (!fwd_line_q[t] || (fwd_beats_q[t] == '1));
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
        clear[t][c] = fwd_q[t] ? fwd_done[t] : clear[t][c];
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

  // The lowest overdue tracker is found for every cluster at once and taken with the one-hot report, because
  // a priority chain over all trackers and clusters misses the clock at the slow corner.
  logic [NUM_CLUSTERS-1:0][NUM_TRK-1:0] overdue_trk;
  logic [NUM_CLUSTERS-1:0][NUM_TRK-1:0] first_trk;

  always_comb begin
    report = '0;
    for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
      if (overdue_any[c]) begin
        report    = '0;
        report[c] = 1'b1;
      end
    end
  end

  always_comb begin
    report_trk = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      for (int t = 0; t < NUM_TRK; t++) begin
        overdue_trk[c][t] = overdue[t][c];
      end
      first_trk[c] = overdue_trk[c] & ~spread_up(overdue_trk[c] << 1);
      for (int t = 0; t < NUM_TRK; t++) begin
        report_trk = report_trk | ((report[c] && first_trk[c][t]) ? TRK_W'(t) : '0);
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
