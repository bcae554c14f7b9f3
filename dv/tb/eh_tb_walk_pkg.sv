// Walker figures gathered by the probe bound into the filter pipeline.
package eh_tb_walk_pkg;

  bit          measuring;
  longint unsigned cycles;          // cycles counted while measuring
  longint unsigned walk_writes;     // cycles with a walk write
  longint unsigned blocked;         // cycles a lookup was kept out of F0 by the walker only
  longint unsigned taken;           // cycles with either of the two
  longint unsigned offered;         // cycles a lookup could have entered F0 without the walker
  longint unsigned pass_cycle[$];   // cycle of each scrub_pass pulse, counted from reset
  longint unsigned pass_rows[$];    // scrub_row pulses in each pass
  longint unsigned row_count;       // scrub_row pulses since the last scrub_pass
  longint unsigned now;             // cycles since reset

  function automatic void clear();
    cycles      = 0;
    walk_writes = 0;
    blocked     = 0;
    taken       = 0;
    offered     = 0;
  endfunction

endpackage
