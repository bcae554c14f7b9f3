// Joins the memory masters of the two slices into one AXI4 master.
module eh_mem_merge
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SLICE SIDE
    input  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_awid,
    input  axi_ax_t [NUM_SLICES-1:0]               sl_aw,
    input  logic    [NUM_SLICES-1:0]               sl_awvalid,
    output logic    [NUM_SLICES-1:0]               sl_awready,
    input  axi_w_t  [NUM_SLICES-1:0]               sl_w,
    input  logic    [NUM_SLICES-1:0]               sl_wuser,
    input  logic    [NUM_SLICES-1:0]               sl_wvalid,
    output logic    [NUM_SLICES-1:0]               sl_wready,
    output logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_bid,
    output logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp,
    output logic    [NUM_SLICES-1:0]               sl_bvalid,
    input  logic    [NUM_SLICES-1:0]               sl_bready,
    input  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_arid,
    input  axi_ax_t [NUM_SLICES-1:0]               sl_ar,
    input  logic    [NUM_SLICES-1:0]               sl_arvalid,
    output logic    [NUM_SLICES-1:0]               sl_arready,
    output logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_rid,
    output axi_r_t  [NUM_SLICES-1:0]               sl_r,
    output logic    [NUM_SLICES-1:0]               sl_ruser,
    output logic    [NUM_SLICES-1:0]               sl_rvalid,
    input  logic    [NUM_SLICES-1:0]               sl_rready,

    // MEMORY SIDE
    output logic    [TOP_MEM_ID_W-1:0] mem_awid,
    output axi_ax_t                    mem_aw,
    output logic                       mem_awvalid,
    input  logic                       mem_awready,
    output axi_w_t                     mem_w,
    output logic                       mem_wuser,
    output logic                       mem_wvalid,
    input  logic                       mem_wready,
    input  logic    [TOP_MEM_ID_W-1:0] mem_bid,
    input  logic    [     XRESP_W-1:0] mem_bresp,
    input  logic                       mem_bvalid,
    output logic                       mem_bready,
    output logic    [TOP_MEM_ID_W-1:0] mem_arid,
    output axi_ax_t                    mem_ar,
    output logic                       mem_arvalid,
    input  logic                       mem_arready,
    input  logic    [TOP_MEM_ID_W-1:0] mem_rid,
    input  axi_r_t                     mem_r,
    input  logic                       mem_ruser,
    input  logic                       mem_rvalid,
    output logic                       mem_rready
);


  localparam int unsigned W_ORDER_DEPTH = 8;  // AW ahead of their W bursts

  // ---------------------------------------------------------------------------
  // AR
  // ---------------------------------------------------------------------------
  // No register on the AR path, because the link split takes the one cycle that the two-slice build
  // may add to a miss. A slice shown but not taken keeps the grant, so the address stays stable.
  logic [NUM_SLICES-1:0] ar_held_q;
  logic [NUM_SLICES-1:0] ar_request;
  logic [NUM_SLICES-1:0] ar_grant;
  logic [   SLICE_W-1:0] ar_slice;

  assign ar_request = (ar_held_q != '0) ? ar_held_q : sl_arvalid;

  eh_rr_arb #(
      .N      (NUM_SLICES),
      .INDEX_W(SLICE_W)
  ) u_ar_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (ar_request),
      .accept(mem_arready),
      .any   (mem_arvalid),
      .grant (ar_grant),
      .index (ar_slice)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_held_q <= '0;
    end else begin
      ar_held_q <= (mem_arvalid && !mem_arready) ? ar_grant : '0;
    end
  end

  assign mem_arid   = {ar_slice, sl_arid[ar_slice]};
  assign mem_ar     = sl_ar[ar_slice];
  assign sl_arready = ar_grant & {NUM_SLICES{mem_arready}};

  // ---------------------------------------------------------------------------
  // AW
  // ---------------------------------------------------------------------------
  // The slice choice is queued when an AW is first shown, not when it is taken. A slice may present W
  // before its AW, and a memory controller may wait for WVALID before AWREADY, so W must be able to
  // pass while its AW waits.
  logic [NUM_SLICES-1:0] aw_held_q;
  logic [NUM_SLICES-1:0] aw_request;
  logic [NUM_SLICES-1:0] aw_grant;
  logic [   SLICE_W-1:0] aw_slice;
  logic                  aw_first;
  logic                  order_full;

  assign aw_request = (aw_held_q != '0) ? aw_held_q : (order_full ? '0 : sl_awvalid);

  eh_rr_arb #(
      .N      (NUM_SLICES),
      .INDEX_W(SLICE_W)
  ) u_aw_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (aw_request),
      .accept(mem_awready),
      .any   (mem_awvalid),
      .grant (aw_grant),
      .index (aw_slice)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_q <= '0;
    end else begin
      aw_held_q <= (mem_awvalid && !mem_awready) ? aw_grant : '0;
    end
  end

  assign aw_first   = mem_awvalid && (aw_held_q == '0);
  assign mem_awid   = {aw_slice, sl_awid[aw_slice]};
  assign mem_aw     = sl_aw[aw_slice];
  assign sl_awready = aw_grant & {NUM_SLICES{mem_awready}};

  // ---------------------------------------------------------------------------
  // W, IN AW ORDER
  // ---------------------------------------------------------------------------
  logic               order_empty;
  logic [SLICE_W-1:0] w_slice;

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH(SLICE_W),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (aw_first),
      .wdata(aw_slice),
      .pop  (mem_wvalid && mem_wready && mem_w.last),
      .rdata(w_slice),
      .empty(order_empty),
      .full (order_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W fields read as zero with no burst open, so that no output is unknown after reset
  assign mem_wvalid = !order_empty && sl_wvalid[w_slice];
  assign mem_w      = order_empty ? '0 : sl_w[w_slice];
  assign mem_wuser  = !order_empty && sl_wuser[w_slice];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_wready
    assign sl_wready[s] = mem_wready && !order_empty && (w_slice == SLICE_W'(s));
  end

  // ---------------------------------------------------------------------------
  // R AND B, BY THE TOP ID BITS
  // ---------------------------------------------------------------------------
  // Every slice takes R and B in each cycle after reset, so nothing is buffered here and the ready
  // signals are the AND of the slices' own.
  logic [SLICE_W-1:0] r_slice;
  logic [SLICE_W-1:0] b_slice;

  assign r_slice = mem_rid[MEM_ID_W+:SLICE_W];
  assign b_slice = mem_bid[MEM_ID_W+:SLICE_W];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_return
    assign sl_rvalid[s] = mem_rvalid && (r_slice == SLICE_W'(s));
    assign sl_rid[s]    = mem_rid[MEM_ID_W-1:0];
    assign sl_r[s]      = mem_r;
    assign sl_ruser[s]  = mem_ruser;
    assign sl_bvalid[s] = mem_bvalid && (b_slice == SLICE_W'(s));
    assign sl_bid[s]    = mem_bid[MEM_ID_W-1:0];
    assign sl_bresp[s]  = mem_bresp;
  end

  assign mem_rready = &sl_rready;
  assign mem_bready = &sl_bready;

endmodule
