// Busy ways of the set in F1, returned registered for the F2 victim choice.
interface eh_busy_if;
  import eh_pkg::*;

  logic                f1_valid;
  logic [   SET_W-1:0] f1_set;
  logic [NUM_WAYS-1:0] f2_busy_ways;  // ways of that set looked up by a still-open tracker

  modport filter(output f1_valid, output f1_set, input f2_busy_ways);
  modport tracker(input f1_valid, input f1_set, output f2_busy_ways);
endinterface
