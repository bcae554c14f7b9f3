// Checker of the shared agent timer tick, bound to the fence control.
module eh_fence_ctl_sva
  import eh_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          eh_fence_if.ctl      fence,
    input logic                timer_tick
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned failures = 0;  // read by the testbench for its verdict

  // QUARTERS IN FORCE SINCE THE LAST TICK
  int unsigned quarter;
  int unsigned gap_q;
  int unsigned least_q;
  int unsigned most_q;
  logic        seen_q;

  assign quarter = (int'(fence.limit) < 16) ? 4 : (int'(fence.limit) + 3) / 4;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q  <= 1'b0;
      gap_q   <= 0;
      least_q <= 0;
      most_q  <= 0;
    end else if (timer_tick) begin
      seen_q  <= 1'b1;
      gap_q   <= 1;
      least_q <= quarter;
      most_q  <= quarter;
    end else begin
      gap_q   <= gap_q + 1;
      least_q <= (quarter < least_q) ? quarter : least_q;
      most_q  <= (quarter > most_q) ? quarter : most_q;
    end
  end

  // TICK SPACING
  // The least limit of 16 gives a quarter of 4, so two ticks are never in consecutive cycles.
  no_back_to_back_tick :
  assert property (timer_tick |=> !timer_tick)
  else begin
    failures++;
    $error("no_back_to_back_tick");
  end

  tick_gap_in_quarters :
  assert property (timer_tick && seen_q |-> gap_q >= least_q && gap_q <= most_q)
  else begin
    failures++;
    $error("tick_gap_in_quarters: %0d cycles, quarters %0d to %0d", gap_q, least_q, most_q);
  end

endmodule

bind eh_fence_ctl eh_fence_ctl_sva u_fence_ctl_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .fence     (fence),
    .timer_tick(fence.tick)
);
