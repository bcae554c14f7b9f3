// Filter walker to tracker table: busy ways of the walked set, reclaim opens and ERR wakes.
interface eh_walk_trk_if;
  import eh_pkg::*;

  // walker side
  logic                   set_valid;    // a walk read of set is in W1
  logic [SET_W-1:0]       set;
  logic                   sweeping;     // keep a reclaim entry reserved
  logic                   open;         // open the reserved entry as a reclaim of line, this cycle
  logic [LINE_ADDR_W-1:0] line;
  logic                   clear_end;    // pulse: an ERR way clear pass has ended

  // table side
  logic [NUM_WAYS-1:0]    busy_ways;    // ways of set held by open entries, same cycle
  logic                   free_valid;   // a reclaim entry is reserved, registered
  logic                   victim_open;  // a victim opens this cycle, registered
  logic                   err_parked;   // a lookup waits on an all-ERR set

  modport walker(
      output set_valid,
      output set,
      output sweeping,
      output open,
      output line,
      output clear_end,
      input busy_ways,
      input free_valid,
      input victim_open,
      input err_parked
  );
  modport tracker(
      input set_valid,
      input set,
      input sweeping,
      input open,
      input line,
      input clear_end,
      output busy_ways,
      output free_valid,
      output victim_open,
      output err_parked
  );
  modport monitor(
      input set_valid,
      input set,
      input sweeping,
      input open,
      input line,
      input clear_end,
      input busy_ways,
      input free_valid,
      input victim_open,
      input err_parked
  );
endinterface
