// Outstanding snoop answers, one bit per tracker and cluster.
module eh_snp_collect
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              take,
    input  logic           [       TRK_W-1:0] take_trk,
    input  logic           [MAX_CLUSTERS-1:0] take_targets,
           eh_upev_if.sink                    up,
    output logic           [     NUM_TRK-1:0] pending
);

  localparam int unsigned LANES = up.LANES;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= (outstanding & ~clear) | set;
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_pending
    assign pending[t] = outstanding[t] != '0;
  end

endmodule
