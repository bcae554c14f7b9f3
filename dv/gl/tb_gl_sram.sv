// Directed check of the SRAM models against the operation tables of the macros' data sheets, and of the RAM wrapper on them.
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

  // WRAPPER AT EACH SIZE OF THE DESIGN
  // These read back words that the testbench wrote, which checks the wrapper's tiles, mask and data slices as
  // well as each macro's address range.
  localparam int SIZES = 4;
  localparam int unsigned SIZE_DEPTH[SIZES] = '{1024, 1024, 512, 512};
  localparam int unsigned SIZE_WIDTH[SIZES] = '{256, 8, 256, 8};
  localparam int unsigned MAX_WIDTH = 256;

  logic                 size_en;
  logic                 size_we;
  logic                 size_top_half;  // top word, or the word that differs from it in the top address bit
  logic [MAX_WIDTH-1:0] size_wdata;
  logic [MAX_WIDTH-1:0] size_wmask;
  logic [MAX_WIDTH-1:0] size_rdata    [SIZES];

  for (genvar s = 0; s < SIZES; s++) begin : g_size
    localparam int unsigned ADDR_W = $clog2(SIZE_DEPTH[s]);
    logic [SIZE_WIDTH[s]-1:0] rdata;

    eh_sram_1p #(
        .DEPTH(SIZE_DEPTH[s]),
        .WIDTH(SIZE_WIDTH[s])
    ) u_sram (
        .clk  (clk),
        .en   (size_en),
        .we   (size_we),
        .addr ({size_top_half, {(ADDR_W - 1) {1'b1}}}),
        .wdata(size_wdata[SIZE_WIDTH[s]-1:0]),
        .wmask(size_wmask[SIZE_WIDTH[s]-1:0]),
        .rdata(rdata)
    );

    assign size_rdata[s] = MAX_WIDTH'(rdata);
  end

  int unsigned errors;

  task automatic expect_value(string what, logic [31:0] seen, logic [31:0] expected);
    if (seen !== expected) begin
      errors++;
      $error("%s: %h, expected %h", what, seen, expected);
    end
  endtask

  task automatic expect_word(string what, int size, logic [MAX_WIDTH-1:0] expected);
    logic [MAX_WIDTH-1:0] used;
    used = {MAX_WIDTH{1'b1}} >> (MAX_WIDTH - SIZE_WIDTH[size]);
    if (size_rdata[size] !== (expected & used)) begin
      errors++;
      $error("%0d x %0d, %s: %h, expected %h", SIZE_DEPTH[size], SIZE_WIDTH[size], what, size_rdata[size],
             expected & used);
    end
  endtask

  function automatic logic [MAX_WIDTH-1:0] random_word();
    for (int i = 0; i < MAX_WIDTH / 32; i++) random_word[i*32+:32] = $urandom();
  endfunction

  // Inputs change just after the rising edge and outputs are read just before the next one.
  task automatic step();
    @(posedge clk);
    #1ns;
  endtask

  initial begin
    logic [MAX_WIDTH-1:0] top_word, low_word;

    {men, wen, ren, addr, din, mask} = '0;
    {write_en, write_addr, write_data, read_en, read_addr} = '0;
    {size_en, size_we, size_top_half, size_wdata, size_wmask} = '0;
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

    // wrapper sizes: the top word, the word below it in the top address bit, then a masked write
    top_word = random_word();
    low_word = random_word();
    {size_en, size_we, size_top_half, size_wdata, size_wmask} = {1'b1, 1'b1, 1'b1, top_word, {MAX_WIDTH{1'b1}}};
    step();
    {size_top_half, size_wdata} = {1'b0, low_word};
    step();
    {size_we, size_top_half} = {1'b0, 1'b1};
    step();
    for (int s = 0; s < SIZES; s++) expect_word("top word", s, top_word);
    size_top_half = 1'b0;
    step();
    for (int s = 0; s < SIZES; s++) expect_word("word below the top", s, low_word);
    {size_we, size_top_half, size_wdata, size_wmask} = {1'b1, 1'b1, random_word(), random_word()};
    top_word = (top_word & ~size_wmask) | (size_wdata & size_wmask);
    step();
    size_we = 1'b0;
    step();
    for (int s = 0; s < SIZES; s++) expect_word("top word after a masked write", s, top_word);
    size_en = 1'b0;

    if (errors == 0) $display("TEST gl_sram PASS");
    else $error("TEST gl_sram FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
