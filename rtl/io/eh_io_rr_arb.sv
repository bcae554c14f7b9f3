// Round-robin arbiter that holds its grant until the granted request is taken.
module eh_io_rr_arb #(
    parameter int unsigned N = 2
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] request,
    input  logic         taken,
    output logic [N-1:0] grant
);

  logic [N-1:0] mask_q;  // requesters after the last one served
  logic [N-1:0] held_q;
  logic         hold_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  function automatic logic [N-1:0] lowest(input logic [N-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  assign masked = request & mask_q;
  assign pick   = (masked != '0) ? lowest(masked) : lowest(request);
  assign grant  = hold_q ? held_q : pick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
      held_q <= '0;
      hold_q <= 1'b0;
    end else if (grant != '0) begin
      if (taken) begin
        mask_q <= ~((grant << 1) - 1'b1);
        hold_q <= 1'b0;
      end else begin
        held_q <= grant;
        hold_q <= 1'b1;
      end
    end
  end

endmodule
