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

endmodule
