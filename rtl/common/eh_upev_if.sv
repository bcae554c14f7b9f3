// Upstream messages as accepted by the router: one response and up to one data beat per line buffer bank.
interface eh_upev_if;
  import eh_pkg::*;

  localparam int unsigned LANES = 2;

  logic                          rsp_valid;
  logic         [      2:0]      rsp_cluster;
  rsp_up_flit_t                  rsp;

  logic         [LANES-1:0]      dat_valid;  // beat written into its slot this cycle
  logic         [LANES-1:0][2:0] dat_cluster;
  dat_up_hdr_t  [LANES-1:0]      dat_hdr;

  modport router(
      output rsp_valid,
      output rsp_cluster,
      output rsp,
      output dat_valid,
      output dat_cluster,
      output dat_hdr
  );
  modport sink(
      input rsp_valid,
      input rsp_cluster,
      input rsp,
      input dat_valid,
      input dat_cluster,
      input dat_hdr
  );
endinterface
