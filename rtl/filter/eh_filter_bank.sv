// One filter bank: the entry array and the PLRU array of its sets.
module eh_filter_bank
  import eh_pkg::*;
  import eh_filter_pkg::*;
(
    input logic clk,

    // WRITE PORT
    input logic                 entry_wr_en,
    input logic                 plru_wr_en,
    input logic [    ROW_W-1:0] wr_row,
    input logic [ ROW_BITS-1:0] entry_wr_data,
    input logic [ ROW_BITS-1:0] entry_wr_mask,
    input logic [PLRU_BITS-1:0] plru_wr_data,

    // READ PORT
    input  logic                 rd_en,
    input  logic [    ROW_W-1:0] rd_row,
    output logic [ ROW_BITS-1:0] entry_rd_data,
    output logic [PLRU_BITS-1:0] plru_rd_data
);

  // ENTRY ARRAY
  eh_sram_1p #(
      .DEPTH(ROWS),
      .WIDTH(ROW_BITS)
  ) u_entries (
      .clk  (clk),
      .en   (entry_wr_en || rd_en),
      .we   (entry_wr_en),
      .addr (entry_wr_en ? wr_row : rd_row),
      .wdata(entry_wr_data),
      .wmask(entry_wr_mask),
      .rdata(entry_rd_data)
  );

  // PLRU ARRAY
  eh_sram_1p #(
      .DEPTH(ROWS),
      .WIDTH(PLRU_BITS)
  ) u_plru (
      .clk  (clk),
      .en   (plru_wr_en || rd_en),
      .we   (plru_wr_en),
      .addr (plru_wr_en ? wr_row : rd_row),
      .wdata(plru_wr_data),
      .wmask({PLRU_BITS{1'b1}}),
      .rdata(plru_rd_data)
  );

endmodule
