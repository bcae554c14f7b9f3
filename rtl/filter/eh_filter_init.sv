// Initialization sequencer that walks every row of the filter banks after reset.
module eh_filter_init
  import eh_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    output logic             busy,
    output logic [ROW_W-1:0] row,
    output logic             done
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b1;
      row  <= '0;
    end else if (busy) begin
      row <= row + 1'b1;
      if (row == ROW_W'(ROWS - 1)) begin
        busy <= 1'b0;
      end
    end
  end

  assign done = !busy;

endmodule
