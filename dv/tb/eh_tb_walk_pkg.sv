// Walker figures gathered by the probe bound into the filter pipeline, one set a slice.
package eh_tb_walk_pkg;
  import eh_pkg::NUM_SLICES;

  bit              measuring;
  longint unsigned cycles          [NUM_SLICES];  // cycles counted while measuring
  longint unsigned walk_writes     [NUM_SLICES];  // cycles with a walk write
  longint unsigned blocked         [NUM_SLICES];  // cycles a lookup was kept out of F0 by the walker only
  longint unsigned taken           [NUM_SLICES];  // cycles with either of the two
  longint unsigned offered         [NUM_SLICES];  // cycles a lookup could have entered F0 without the walker
  longint unsigned pass_cycle      [NUM_SLICES][$];  // cycle of each scrub_pass pulse, counted from reset
  longint unsigned pass_rows       [NUM_SLICES][$];  // scrub_row pulses in each pass
  longint unsigned row_count       [NUM_SLICES];  // scrub_row pulses since the last scrub_pass
  longint unsigned now;                           // cycles since reset

  // Scope of each slice's home node, filled by the tags bound into it.
  int              slice_of_scope  [string];

  function automatic void clear();
    for (int s = 0; s < NUM_SLICES; s++) begin
      cycles[s]      = 0;
      walk_writes[s] = 0;
      blocked[s]     = 0;
      taken[s]       = 0;
      offered[s]     = 0;
    end
  endfunction

  // Slice of the home node around an instance path. One-slice builds have no tags, so slice 0.
  function automatic int slice_at(string path);
    int longest = -1;
    int slice = 0;
    foreach (slice_of_scope[scope])
      if (scope.len() > longest && scope.len() < path.len() && path.substr(0, scope.len() - 1) == scope &&
          path[scope.len()] == ".") begin
        longest = scope.len();
        slice   = slice_of_scope[scope];
      end
    return slice;
  endfunction

endpackage
