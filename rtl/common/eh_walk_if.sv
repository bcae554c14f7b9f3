// Filter walks beside the lookups: scrub, sweep of fenced clusters and clearing of ERR ways.
interface eh_walk_if;
  import eh_pkg::*;

  // scrub, from the registers
  logic                        scrub_en;
  logic [SCRUB_PERIOD_W-1:0]   scrub_period;  // cycles between rows of one bank
  logic                        scrub_row;     // pulse: a row of every bank was read
  logic                        scrub_pass;    // pulse: the last row of a pass was read

  // ERR way clear, from the registers
  logic                        clear_start;   // pulse
  logic                        clear_busy;
  logic                        clear_pass;    // an ERR way clear pass runs, low between two passes
  logic                        err_parked;    // a lookup waits on a set whose free ways are all ERR

  // sweep, from the fence control
  logic [MAX_CLUSTERS-1:0]     sweep_req;     // level: clusters whose presence is to be swept
  logic                        sweep_busy;
  logic [MAX_CLUSTERS-1:0]     sweep_done;    // pulse: a whole pass has run for these clusters

  modport filter(
      input scrub_en,
      input scrub_period,
      output scrub_row,
      output scrub_pass,
      input clear_start,
      output clear_busy,
      output clear_pass,
      output err_parked,
      input sweep_req,
      output sweep_busy,
      output sweep_done
  );
  modport regs(
      output scrub_en,
      output scrub_period,
      input scrub_row,
      input scrub_pass,
      output clear_start,
      input clear_busy,
      input err_parked,
      input sweep_busy,
      input sweep_done
  );
  modport fence(output sweep_req, input sweep_busy, input sweep_done);
  modport monitor(
      input scrub_en,
      input scrub_period,
      input scrub_row,
      input scrub_pass,
      input clear_start,
      input clear_busy,
      input clear_pass,
      input err_parked,
      input sweep_req,
      input sweep_busy,
      input sweep_done
  );
endinterface
