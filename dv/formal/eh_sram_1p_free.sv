// Formal stand-in for the RAM wrapper whose read data is free in every cycle.
module eh_sram_1p #(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  // Any content of the array is covered, so no write needs to be kept.
  logic [WIDTH-1:0] any_data;  // free, driven in the proof script

  assign rdata = any_data;

endmodule
