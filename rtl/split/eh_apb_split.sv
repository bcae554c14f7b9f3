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


  logic [SLICE_W-1:0] slice;

  assign slice = apb_paddr[APB_ADDR_W+:SLICE_W];

  // PENABLE is gated with PSEL too, because a slice's register port must never see it alone.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign sl_psel[s]    = apb_psel && (slice == SLICE_W'(s));
    assign sl_penable[s] = apb_penable && sl_psel[s];
    assign sl_pwrite[s]  = apb_pwrite;
    assign sl_paddr[s]   = apb_paddr[APB_ADDR_W-1:0];
    assign sl_pwdata[s]  = apb_pwdata;
    assign sl_pstrb[s]   = apb_pstrb;
    assign sl_pprot[s]   = apb_pprot;
  end

  assign apb_prdata  = sl_prdata[slice];
  assign apb_pready  = sl_pready[slice];
  assign apb_pslverr = sl_pslverr[slice];

endmodule
