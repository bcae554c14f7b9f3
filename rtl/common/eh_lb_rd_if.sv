// One reader of the line buffer; data follows a granted request by LB_RD_LAT cycles.
interface eh_lb_rd_if;
  import eh_pkg::*;

  logic              valid;
  logic              ready;
  logic [ TRK_W-1:0] trk;
  logic [BEAT_W-1:0] beat;
  logic              nocheck;  // forced poison: no SECDED check, data reads as zero

  logic              rvalid;
  logic [DATA_W-1:0] rdata;
  logic              rpoison;  // stored poison, or an uncorrectable error found in this read

  modport reader(
      output valid,
      input ready,
      output trk,
      output beat,
      output nocheck,
      input rvalid,
      input rdata,
      input rpoison
  );
  modport buffer(
      input valid,
      output ready,
      input trk,
      input beat,
      input nocheck,
      output rvalid,
      output rdata,
      output rpoison
  );
  modport monitor(
      input valid,
      input ready,
      input trk,
      input beat,
      input nocheck,
      input rvalid,
      input rdata,
      input rpoison
  );
endinterface
