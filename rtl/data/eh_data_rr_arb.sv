// Round-robin arbiter whose priority moves past the last accepted grant.
module eh_data_rr_arb #(
    parameter int unsigned N     = 4,
    parameter int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             accept,      // the grant was taken this cycle
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  logic [IDX_W-1:0] last_q;
  logic [    N-1:0] upper;
  logic [    N-1:0] masked;

  // PRIORITY MASK
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper[i] = (IDX_W'(i) > last_q);
    end
  end

  assign masked = req & upper;

  // LOWEST REQUEST ABOVE THE LAST GRANT, ELSE LOWEST OVERALL
  always_comb begin
    grant_idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req[i]) begin
        grant_idx = IDX_W'(i);
      end
    end
    if (masked != '0) begin
      for (int i = N - 1; i >= 0; i--) begin
        if (masked[i]) begin
          grant_idx = IDX_W'(i);
        end
      end
    end
  end

  assign grant_valid = (req != '0);

  always_comb begin
    grant = '0;
    grant[grant_idx] = grant_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= IDX_W'(N - 1);
    end else if (accept && grant_valid) begin
      last_q <= grant_idx;
    end
  end

endmodule
