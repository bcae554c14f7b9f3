// I/O bridge ports into the ingress, and the per-tracker events between bridge and protocol engine.
interface eh_io_if #(
    parameter int unsigned NUM_IO_PORTS = 2
);
  import eh_pkg::*;

  // line requests, one queue per port in the ingress
  logic [NUM_IO_PORTS-1:0] req_valid;
  logic [NUM_IO_PORTS-1:0] req_ready;
  trk_req_t [NUM_IO_PORTS-1:0] req;

  // tracker given to the port's oldest request, in request order
  logic [NUM_IO_PORTS-1:0] alloc_valid;
  logic [NUM_IO_PORTS-1:0][TRK_W-1:0] alloc_trk;

  // bridge to engine
  logic [NUM_TRK-1:0] wdata_done;  // the write's AXI data is in the slot
  logic [NUM_TRK-1:0] rdata_taken;  // the read's line has left the slot on R

  // engine to bridge
  logic [NUM_TRK-1:0] rdata_ready;  // level: read data is in the slot
  logic [NUM_TRK-1:0] ordered;  // pulse: the write is looked up and every snoop answered
  logic [NUM_TRK-1:0] wr_resp;  // pulse: the write is complete
  logic [NUM_TRK-1:0] wr_err;  // with wr_resp

  modport bridge(
      output req_valid,
      input req_ready,
      output req,
      input alloc_valid,
      input alloc_trk,
      output wdata_done,
      output rdata_taken,
      input rdata_ready,
      input ordered,
      input wr_resp,
      input wr_err
  );
  modport ingress(
      input req_valid,
      output req_ready,
      input req,
      output alloc_valid,
      output alloc_trk
  );
  modport engine(
      input wdata_done,
      input rdata_taken,
      output rdata_ready,
      output ordered,
      output wr_resp,
      output wr_err
  );
  modport monitor(
      input req_valid,
      input req_ready,
      input req,
      input alloc_valid,
      input alloc_trk,
      input wdata_done,
      input rdata_taken,
      input rdata_ready,
      input ordered,
      input wr_resp,
      input wr_err
  );
endinterface
