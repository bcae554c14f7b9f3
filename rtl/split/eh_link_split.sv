// Joins one cluster link to the two home slices.
module eh_link_split
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  init_done,  // every slice has initialized its filter
    input logic [NUM_SLICES-1:0] fenced,     // this cluster, as each slice sees it

    // CLUSTER SIDE
    input  logic         cl_req_valid,
    input  req_flit_t    cl_req_flit,
    output logic         cl_req_credit,

    output logic         cl_snp_valid,
    output snp_flit_t    cl_snp_flit,
    output logic         cl_snp_slice,    // top htid bit
    input  logic         cl_snp_credit,

    input  logic         cl_rspu_valid,
    input  rsp_up_flit_t cl_rspu_flit,
    input  logic         cl_rspu_slice,
    output logic         cl_rspu_credit,

    output logic         cl_rspd_valid,
    output rsp_dn_flit_t cl_rspd_flit,
    output logic         cl_rspd_slice,
    input  logic         cl_rspd_credit,

    input  logic         cl_datu_valid,
    input  dat_up_flit_t cl_datu_flit,
    input  logic         cl_datu_slice,
    output logic         cl_datu_credit,

    output logic         cl_datd_valid,
    output dat_dn_flit_t cl_datd_flit,
    output logic         cl_datd_slice,
    input  logic         cl_datd_credit,

    // SLICE SIDE
    output logic         [NUM_SLICES-1:0] sl_req_valid,
    output req_flit_t    [NUM_SLICES-1:0] sl_req_flit,
    input  logic         [NUM_SLICES-1:0] sl_req_credit,

    input  logic         [NUM_SLICES-1:0] sl_snp_valid,
    input  snp_flit_t    [NUM_SLICES-1:0] sl_snp_flit,
    output logic         [NUM_SLICES-1:0] sl_snp_credit,

    output logic         [NUM_SLICES-1:0] sl_rspu_valid,
    output rsp_up_flit_t [NUM_SLICES-1:0] sl_rspu_flit,
    input  logic         [NUM_SLICES-1:0] sl_rspu_credit,

    input  logic         [NUM_SLICES-1:0] sl_rspd_valid,
    input  rsp_dn_flit_t [NUM_SLICES-1:0] sl_rspd_flit,
    output logic         [NUM_SLICES-1:0] sl_rspd_credit,

    output logic         [NUM_SLICES-1:0] sl_datu_valid,
    output dat_up_flit_t [NUM_SLICES-1:0] sl_datu_flit,
    input  logic         [NUM_SLICES-1:0] sl_datu_credit,

    input  logic         [NUM_SLICES-1:0] sl_datd_valid,
    input  dat_dn_flit_t [NUM_SLICES-1:0] sl_datd_flit,
    output logic         [NUM_SLICES-1:0] sl_datd_credit
);

endmodule
