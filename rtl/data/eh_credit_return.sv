// Link credit return for one receive buffer: its full count after initialization, then one per freed entry.
module eh_credit_return #(
    parameter int unsigned CREDITS = 4,
    parameter int unsigned COUNT_W = $clog2(CREDITS + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic init_done,
    input  logic fenced,     // no credit to a fenced cluster
    input  logic readmit,    // full count again, as after reset
    input  logic freed,      // one buffer entry left this cycle
    output logic credit      // registered, one credit a cycle
);

  logic [COUNT_W-1:0] owed_q;
  logic               give;

  assign give = init_done && (owed_q != '0) && !fenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= COUNT_W'(CREDITS);
      credit <= 1'b0;
    end else begin
      if (fenced) begin
        owed_q <= '0;
      end else if (readmit) begin
        owed_q <= COUNT_W'(CREDITS);
      end else begin
        owed_q <= owed_q + COUNT_W'(freed) - COUNT_W'(give);
      end
      credit <= give;
    end
  end

endmodule
