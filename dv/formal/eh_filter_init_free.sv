// Formal stand-in for the filter initialization sequencer that ends after any number of cycles.
module eh_filter_init
  import eh_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    output logic             busy,
    output logic [ROW_W-1:0] row,
    output logic             done
);

  logic init_end;  // free, driven in the proof script

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b1;
      row  <= '0;
    end else if (busy) begin
      row <= row + 1'b1;
      if (init_end) begin
        busy <= 1'b0;
      end
    end
  end

  assign done = !busy;

endmodule
