// Protocol engine to tracker table: decided ways, parking, victims and closes.
interface eh_trk_ctl_if;
  import eh_pkg::*;

  // engine side, all sampled at the end of the F2 cycle
  logic decided_valid;  // tracker looked up decided_way of its set and holds it busy
  logic [TRK_W-1:0] decided_trk;
  logic [WAY_W-1:0] decided_way;
  logic park_valid;
  logic [TRK_W-1:0] park_trk;
  logic park_err;  // with park_valid: every way not busy is ERR and the broadcast found no holder
  logic victim_valid;  // open victim_line on int_free_trk in the next cycle, entered in the CAM
  logic [LINE_ADDR_W-1:0] victim_line;
  logic [WAY_W-1:0] victim_way;
  logic [NUM_TRK-1:0] close;  // trackers closing this cycle
  logic [NUM_TRK-1:0] relook;  // pulse: look the tracker up again, after its broadcast

  // table side
  logic int_free_valid;  // an internal tracker is free for a victim, registered
  logic [TRK_W-1:0] int_free_trk;
  logic [NUM_TRK-1:0] open;  // entry allocated and not closed
  logic [NUM_TRK-1:0] waiting;  // entry waits in a line chain: its lookup must be cancelled
  trk_req_t [NUM_TRK-1:0] entry;
  logic reclaim_valid;  // a reclaim opens on reclaim_trk this cycle, entered in the CAM
  logic [TRK_W-1:0] reclaim_trk;
  logic [LINE_ADDR_W-1:0] reclaim_line;

  modport engine(
      output decided_valid,
      output decided_trk,
      output decided_way,
      output park_valid,
      output park_trk,
      output park_err,
      output victim_valid,
      output victim_line,
      output victim_way,
      output close,
      output relook,
      input int_free_valid,
      input int_free_trk,
      input open,
      input waiting,
      input entry,
      input reclaim_valid,
      input reclaim_trk,
      input reclaim_line
  );
  modport tracker(
      input decided_valid,
      input decided_trk,
      input decided_way,
      input park_valid,
      input park_trk,
      input park_err,
      input victim_valid,
      input victim_line,
      input victim_way,
      input close,
      input relook,
      output int_free_valid,
      output int_free_trk,
      output open,
      output waiting,
      output entry,
      output reclaim_valid,
      output reclaim_trk,
      output reclaim_line
  );
  modport monitor(
      input decided_valid,
      input decided_trk,
      input decided_way,
      input park_valid,
      input park_trk,
      input park_err,
      input victim_valid,
      input victim_line,
      input victim_way,
      input close,
      input relook,
      input int_free_valid,
      input int_free_trk,
      input open,
      input waiting,
      input entry,
      input reclaim_valid,
      input reclaim_trk,
      input reclaim_line
  );
endinterface
