// Directed check of the SRAM models against the operation tables of the macros' data sheets.
`timescale 1ns / 1ps
module tb_gl_sram;

  logic clk;
  initial clk = 1'b0;
  always #5ns clk = ~clk;

  // SINGLE PORT, 1,024 x 8
  logic       men;
  logic       wen;
  logic       ren;
  logic [9:0] addr;
  logic [7:0] din;
  logic [7:0] mask;
  logic [7:0] dout;

  RM_IHPSG13_1P_1024x8_c2_bm_bist u_single (
      .A_CLK      (clk),
      .A_MEN      (men),
      .A_WEN      (wen),
      .A_REN      (ren),
      .A_ADDR     (addr),
      .A_DIN      (din),
      .A_DLY      (1'b1),
      .A_DOUT     (dout),
      .A_BM       (mask),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

  // TWO PORTS, 64 x 32, A WRITES AND B READS
  logic        write_en;
  logic [ 5:0] write_addr;
  logic [31:0] write_data;
  logic        read_en;
  logic [ 5:0] read_addr;
  logic [31:0] read_data;

  RM_IHPSG13_2P_64x32_c2 u_dual (
      .A_CLK (clk),
      .A_MEN (write_en),
      .A_WEN (write_en),
      .A_REN (1'b0),
      .A_ADDR(write_addr),
      .A_DIN (write_data),
      .A_DLY (1'b1),
      .A_DOUT(),
      .B_CLK (clk),
      .B_MEN (read_en),
      .B_WEN (1'b0),
      .B_REN (read_en),
      .B_ADDR(read_addr),
      .B_DIN ('0),
      .B_DLY (1'b1),
      .B_DOUT(read_data)
  );

  // OTHER SINGLE-PORT SIZES
  // They share the core above, so only their address range is checked.
  logic        range_men;
  logic        range_wen;
  logic [ 9:0] range_addr;
  logic [63:0] range_din;
  logic [63:0] dout_1024x64;
  logic [63:0] dout_512x64;
  logic [ 7:0] dout_512x8;

  RM_IHPSG13_1P_1024x64_c2_bm_bist u_1024x64 (
      .A_CLK      (clk),
      .A_MEN      (range_men),
      .A_WEN      (range_wen),
      .A_REN      (~range_wen),
      .A_ADDR     (range_addr),
      .A_DIN      (range_din),
      .A_DLY      (1'b1),
      .A_DOUT     (dout_1024x64),
      .A_BM       ('1),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

  RM_IHPSG13_1P_512x64_c2_bm_bist u_512x64 (
      .A_CLK      (clk),
      .A_MEN      (range_men),
      .A_WEN      (range_wen),
      .A_REN      (~range_wen),
      .A_ADDR     (range_addr[8:0]),
      .A_DIN      (range_din),
      .A_DLY      (1'b1),
      .A_DOUT     (dout_512x64),
      .A_BM       ('1),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

  RM_IHPSG13_1P_512x8_c3_bm_bist u_512x8 (
      .A_CLK      (clk),
      .A_MEN      (range_men),
      .A_WEN      (range_wen),
      .A_REN      (~range_wen),
      .A_ADDR     (range_addr[8:0]),
      .A_DIN      (range_din[7:0]),
      .A_DLY      (1'b1),
      .A_DOUT     (dout_512x8),
      .A_BM       ('1),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR('0),
      .A_BIST_DIN ('0),
      .A_BIST_BM  ('0)
  );

  int unsigned errors;

  task automatic expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      errors++;
      $error("%s: %h, expected %h", what, seen, expected);
    end
  endtask

  // Inputs change just after the rising edge and outputs are read just before the next one.
  task automatic step();
    @(posedge clk);
    #1ns;
  endtask

  initial begin
    {men, wen, ren, addr, din, mask} = '0;
    {write_en, write_addr, write_data, read_en, read_addr} = '0;
    {range_men, range_wen, range_addr, range_din} = '0;
    step();

    // single port
    {men, wen, ren, addr} = {1'b1, 1'b0, 1'b1, 10'd5};
    step();
    expect_value("read of a word never written", 32'(dout), {24'd0, 8'hxx});
    {wen, ren, din, mask} = {1'b1, 1'b0, 8'hA5, 8'h0F};
    step();
    expect_value("output during a write", 32'(dout), {24'd0, 8'hxx});
    {din, mask} = {8'h3C, 8'hF0};
    step();
    {wen, ren} = {1'b0, 1'b1};
    step();
    expect_value("read of two masked writes", 32'(dout), 32'h35);
    men  = 1'b0;
    addr = 10'd6;
    step();
    expect_value("output held without enable", 32'(dout), 32'h35);
    {men, wen, ren, din, mask} = {1'b1, 1'b1, 1'b1, 8'h77, 8'hFF};
    step();
    expect_value("write-through", 32'(dout), 32'h77);
    {wen, ren, addr} = {1'bx, 1'b0, 10'd5};
    step();
    {wen, ren} = {1'b0, 1'b1};
    step();
    expect_value("word after an unknown write enable", 32'(dout), {24'd0, 8'b0x1101x1});
    addr = 10'd6;
    step();
    expect_value("other word after an unknown write enable", 32'(dout), 32'h77);
    men = 1'b0;

    // two ports
    {write_en, write_addr, write_data} = {1'b1, 6'd3, 32'h1234_5678};
    step();
    {write_data, read_en, read_addr} = {32'hCAFE_F00D, 1'b1, 6'd3};
    step();
    expect_value("read of the word written by the other port in the same cycle", read_data,
                 32'hxxxx_xxxx);
    {write_en, write_addr} = {1'b1, 6'd4};
    step();
    expect_value("read after the write", read_data, 32'hCAFE_F00D);
    {write_en, read_en} = '0;
    step();
    expect_value("read data held", read_data, 32'hCAFE_F00D);

    // other sizes, top word and a word one address bit below it
    {range_men, range_wen, range_addr, range_din} = {1'b1, 1'b1, 10'h3FF, 64'h0123_4567_89AB_CDEF};
    step();
    {range_addr, range_din} = {10'h0FF, 64'hFEDC_BA98_7654_3210};
    step();
    {range_wen, range_addr} = {1'b0, 10'h3FF};
    step();
    expect_value("1,024 x 64, top word", dout_1024x64[31:0], 32'h89AB_CDEF);
    expect_value("512 x 64, top word", dout_512x64[63:32], 32'h0123_4567);
    expect_value("512 x 8, top word", 32'(dout_512x8), 32'hEF);
    range_addr = 10'h0FF;
    step();
    expect_value("1,024 x 64, word 255", dout_1024x64[63:32], 32'hFEDC_BA98);
    expect_value("512 x 64, word 255", dout_512x64[31:0], 32'h7654_3210);
    expect_value("512 x 8, word 255", 32'(dout_512x8), 32'h10);
    range_men = 1'b0;

    if (errors == 0) $display("TEST gl_sram PASS");
    else $error("TEST gl_sram FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
