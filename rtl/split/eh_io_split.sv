// Sends the bursts of one AXI4 I/O port to the slices of their start addresses.
module eh_io_split
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_done,  // every slice has initialized its filter

    // I/O PORT SIDE
    input  logic [AXI_ID_W-1:0] io_awid,
    input  axi_ax_t             io_aw,
    input  logic                io_awvalid,
    output logic                io_awready,
    input  axi_w_t              io_w,
    input  logic                io_wvalid,
    output logic                io_wready,
    output logic [AXI_ID_W-1:0] io_bid,
    output logic [ XRESP_W-1:0] io_bresp,
    output logic                io_bvalid,
    input  logic                io_bready,
    input  logic [AXI_ID_W-1:0] io_arid,
    input  axi_ax_t             io_ar,
    input  logic                io_arvalid,
    output logic                io_arready,
    output logic [AXI_ID_W-1:0] io_rid,
    output axi_r_t              io_r,
    output logic                io_rvalid,
    input  logic                io_rready,

    // SLICE SIDE
    output logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_awid,
    output axi_ax_t [NUM_SLICES-1:0]               sl_aw,
    output logic    [NUM_SLICES-1:0]               sl_awvalid,
    input  logic    [NUM_SLICES-1:0]               sl_awready,
    output axi_w_t  [NUM_SLICES-1:0]               sl_w,
    output logic    [NUM_SLICES-1:0]               sl_wvalid,
    input  logic    [NUM_SLICES-1:0]               sl_wready,
    input  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_bid,
    input  logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp,
    input  logic    [NUM_SLICES-1:0]               sl_bvalid,
    output logic    [NUM_SLICES-1:0]               sl_bready,
    output logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_arid,
    output axi_ax_t [NUM_SLICES-1:0]               sl_ar,
    output logic    [NUM_SLICES-1:0]               sl_arvalid,
    input  logic    [NUM_SLICES-1:0]               sl_arready,
    input  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_rid,
    input  axi_r_t  [NUM_SLICES-1:0]               sl_r,
    input  logic    [NUM_SLICES-1:0]               sl_rvalid,
    output logic    [NUM_SLICES-1:0]               sl_rready
);

endmodule
