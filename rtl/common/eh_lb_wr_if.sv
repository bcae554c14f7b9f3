// One writer of the line buffer; beats go to the bank of the tracker's low bit.
interface eh_lb_wr_if;
  import eh_pkg::*;

  logic              valid;
  logic              ready;
  logic [ TRK_W-1:0] trk;
  logic [BEAT_W-1:0] beat;
  logic [DATA_W-1:0] data;
  logic              poison;

  modport writer(output valid, input ready, output trk, output beat, output data, output poison);
  modport buffer(input valid, output ready, input trk, input beat, input data, input poison);
  modport monitor(input valid, input ready, input trk, input beat, input data, input poison);
endinterface
