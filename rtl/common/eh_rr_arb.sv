// Round-robin choice of one requester, the pointer moving past each accepted grant.
module eh_rr_arb #(
    parameter int unsigned N       = 32,
    parameter int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [      N-1:0] req,
    input  logic               accept,  // the granted requester was taken this cycle
    output logic               any,
    output logic [      N-1:0] grant,
    output logic [INDEX_W-1:0] index
);

  logic [N-1:0] after_last;  // requesters past the last accepted one
  logic [N-1:0] upper;
  logic [N-1:0] pick_from;

  assign upper     = req & after_last;
  assign pick_from = (upper != '0) ? upper : req;
  assign grant     = pick_from & (~pick_from + 1'b1);
  assign any       = req != '0;

  always_comb begin
    index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        index = index | INDEX_W'(i);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_last <= '1;
    end else if (accept && any) begin
      after_last <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
