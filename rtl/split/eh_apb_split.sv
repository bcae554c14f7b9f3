// Sends each APB transfer to the register block of the slice named by its top address bit.
module eh_apb_split
  import eh_pkg::*;
(
    // TOP SIDE
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [TOP_APB_ADDR_W-1:0] apb_paddr,
    input  logic [    APB_DATA_W-1:0] apb_pwdata,
    input  logic [    APB_STRB_W-1:0] apb_pstrb,
    input  logic [    APB_PROT_W-1:0] apb_pprot,
    output logic [    APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,

    // SLICE SIDE
    output logic [NUM_SLICES-1:0]                 sl_psel,
    output logic [NUM_SLICES-1:0]                 sl_penable,
    output logic [NUM_SLICES-1:0]                 sl_pwrite,
    output logic [NUM_SLICES-1:0][APB_ADDR_W-1:0] sl_paddr,
    output logic [NUM_SLICES-1:0][APB_DATA_W-1:0] sl_pwdata,
    output logic [NUM_SLICES-1:0][APB_STRB_W-1:0] sl_pstrb,
    output logic [NUM_SLICES-1:0][APB_PROT_W-1:0] sl_pprot,
    input  logic [NUM_SLICES-1:0][APB_DATA_W-1:0] sl_prdata,
    input  logic [NUM_SLICES-1:0]                 sl_pready,
    input  logic [NUM_SLICES-1:0]                 sl_pslverr
);

endmodule
