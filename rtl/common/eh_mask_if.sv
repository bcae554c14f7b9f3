// Byte mask of an I/O write's slot beat, read by the memory write path for WSTRB.
interface eh_mask_if;
  import eh_pkg::*;

  logic [ TRK_W-1:0] trk;
  logic [BEAT_W-1:0] beat;
  logic [STRB_W-1:0] strb;  // bytes the I/O write wrote in that beat

  modport store(input trk, input beat, output strb);
  modport reader(output trk, output beat, input strb);
  modport monitor(input trk, input beat, input strb);
endinterface
