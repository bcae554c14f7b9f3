// Agent wait timer: counts shared ticks while a wait runs and flags it overdue after five of them.
module eh_agent_timer (
    input  logic clk,
    input  logic rst_n,
    input  logic run,      // the wait is on
    input  logic restart,  // the wait made progress
    input  logic tick,     // shared tick, a quarter of the limit apart
    output logic expired
);

  // The first tick comes anywhere in the first quarter, so five ticks give at least the whole limit.
  localparam logic [2:0] EXPIRY = 3'd5;

  logic [2:0] count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!run || restart) begin
      count_q <= '0;
    end else if (tick && (count_q != EXPIRY)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign expired = count_q == EXPIRY;

endmodule
