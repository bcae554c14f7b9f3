// Round-robin choice among entries queued for re-issue, held until F0 takes it.
module eh_trk_reissue_arb
  import eh_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_TRK-1:0] ready,
    input  logic               take,
    output logic               valid,
    output logic [  TRK_W-1:0] trk
);

  logic [TRK_W-1:0] last_q;
  logic             hold_q;
  logic [TRK_W-1:0] hold_trk_q;
  logic [TRK_W-1:0] lowest;
  logic [TRK_W-1:0] above;
  logic             above_valid;

  // ROUND ROBIN
  always_comb begin
    lowest      = '0;
    above       = '0;
    above_valid = 1'b0;
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (ready[i]) begin
        lowest = TRK_W'(i);
      end
      if (ready[i] && (TRK_W'(i) > last_q)) begin
        above       = TRK_W'(i);
        above_valid = 1'b1;
      end
    end
  end

  assign valid = |ready;

  always_comb begin
    if (hold_q && ready[hold_trk_q]) begin
      trk = hold_trk_q;
    end else if (above_valid) begin
      trk = above;
    end else begin
      trk = lowest;
    end
  end

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q     <= TRK_W'(NUM_TRK - 1);
      hold_q     <= 1'b0;
      hold_trk_q <= '0;
    end else begin
      if (valid && take) begin
        last_q <= trk;
      end
      hold_q     <= valid && !take;
      hold_trk_q <= trk;
    end
  end

endmodule
