// Two-port RAM, one write and one read port: behavioral model, or IHP SG13G2 macros when EH_SRAM_MACROS is defined.
module eh_sram_2p #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 144,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef EH_SRAM_MACROS
  localparam bit UseMacro = (DEPTH * WIDTH > 4096);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
`ifdef EH_SRAM_MACROS
    // MACRO TILES, port A writes and port B reads
    if (DEPTH == 64) begin : g_64x32
      localparam int unsigned TILES = (WIDTH + 31) / 32;
      logic [TILES*32-1:0] din;
      logic [TILES*32-1:0] dout;

      assign din     = {{(TILES * 32 - WIDTH) {1'b0}}, wr_data};
      assign rd_data = dout[WIDTH-1:0];

      for (genvar t = 0; t < TILES; t++) begin : g_tile
        RM_IHPSG13_2P_64x32_c2 u_macro (
            .A_CLK (clk),
            .A_MEN (wr_en),
            .A_WEN (wr_en),
            .A_REN (1'b0),
            .A_ADDR(wr_addr),
            .A_DIN (din[t*32+:32]),
            .A_DLY (1'b1),
            .A_DOUT(),
            .B_CLK (clk),
            .B_MEN (rd_en),
            .B_WEN (1'b0),
            .B_REN (rd_en),
            .B_ADDR(rd_addr),
            .B_DIN ('0),
            .B_DLY (1'b1),
            .B_DOUT(dout[t*32+:32])
        );
      end
    end else begin : g_unmapped
      $error("eh_sram_2p: no macro tiling for %0d x %0d", DEPTH, WIDTH);
    end
`endif
  end else begin : g_flops
    // BEHAVIORAL ARRAY, a read of the address written in the same cycle returns the old word
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
  end

endmodule
