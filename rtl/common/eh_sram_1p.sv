// Single-port RAM with bit mask: behavioral model, or IHP SG13G2 macros when EH_SRAM_MACROS is defined.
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

  // The 512 x 8 PLRU array of the two-slice build holds exactly 4,096 bits. It goes to a macro too, because
  // its flops alone would take about eight times the macro's area.
`ifdef EH_SRAM_MACROS
  localparam bit UseMacro = (DEPTH * WIDTH >= 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef EH_SRAM_MACROS
    // MACRO TILES
    if (DEPTH == 1024 && WIDTH % 64 == 0) begin : g_1024x64
      for (genvar t = 0; t < WIDTH / 64; t++) begin : g_tile
        RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata[t*64+:64]),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata[t*64+:64]),
            .A_BM       (wmask[t*64+:64]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end else if (DEPTH == 1024 && WIDTH == 8) begin : g_1024x8
      RM_IHPSG13_1P_1024x8_c2_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (!we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       (wmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else if (DEPTH == 512 && WIDTH % 64 == 0) begin : g_512x64
      for (genvar t = 0; t < WIDTH / 64; t++) begin : g_tile
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (en),
            .A_WEN      (we),
            .A_REN      (!we),
            .A_ADDR     (addr),
            .A_DIN      (wdata[t*64+:64]),
            .A_DLY      (1'b1),
            .A_DOUT     (rdata[t*64+:64]),
            .A_BM       (wmask[t*64+:64]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end
    end else if (DEPTH == 512 && WIDTH == 8) begin : g_512x8
      RM_IHPSG13_1P_512x8_c3_bm_bist u_macro (
          .A_CLK      (clk),
          .A_MEN      (en),
          .A_WEN      (we),
          .A_REN      (!we),
          .A_ADDR     (addr),
          .A_DIN      (wdata),
          .A_DLY      (1'b1),
          .A_DOUT     (rdata),
          .A_BM       (wmask),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end else begin : g_unmapped
      $error("eh_sram_1p: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end
`endif
  end else begin : g_flops
    // BEHAVIORAL ARRAY
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
