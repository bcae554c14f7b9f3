// Error injection into the filter and the line buffer, armed by the registers.
interface eh_inject_if;
  import eh_pkg::*;

  // filter: flip bits of one way's stored word at the next write of the chosen set, or of any set
  logic                          filt_arm;
  logic                          filt_any_set;
  logic [SET_W-1:0]              filt_set;
  logic [WAY_W-1:0]              filt_way;
  logic [FILTER_BIT_W-1:0]       filt_bit0;
  logic [FILTER_BIT_W-1:0]       filt_bit1;
  logic                          filt_two;     // flip bit1 as well
  logic                          filt_done;    // pulse: the flip was written, the arm falls

  // line buffer: flip bits of one stored beat at its next write
  logic                          lb_arm;
  logic [TRK_W-1:0]              lb_trk;
  logic [BEAT_W-1:0]             lb_beat;
  logic [LB_BIT_W-1:0]           lb_bit0;      // 0-127 data, 128-143 check bits
  logic [LB_BIT_W-1:0]           lb_bit1;
  logic                          lb_two;
  logic                          lb_done;

  modport regs(
      output filt_arm,
      output filt_any_set,
      output filt_set,
      output filt_way,
      output filt_bit0,
      output filt_bit1,
      output filt_two,
      input filt_done,
      output lb_arm,
      output lb_trk,
      output lb_beat,
      output lb_bit0,
      output lb_bit1,
      output lb_two,
      input lb_done
  );
  modport filter(
      input filt_arm,
      input filt_any_set,
      input filt_set,
      input filt_way,
      input filt_bit0,
      input filt_bit1,
      input filt_two,
      output filt_done
  );
  modport lbuf(
      input lb_arm,
      input lb_trk,
      input lb_beat,
      input lb_bit0,
      input lb_bit1,
      input lb_two,
      output lb_done
  );
  modport monitor(
      input filt_arm,
      input filt_any_set,
      input filt_set,
      input filt_way,
      input filt_bit0,
      input filt_bit1,
      input filt_two,
      input filt_done,
      input lb_arm,
      input lb_trk,
      input lb_beat,
      input lb_bit0,
      input lb_bit1,
      input lb_two,
      input lb_done
  );
endinterface
