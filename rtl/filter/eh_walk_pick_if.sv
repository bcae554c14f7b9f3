// Scrub scheduler to walk row pipeline: the read chosen, and the rows it must not collide with.
interface eh_walk_pick_if #(
    parameter int unsigned SLOTS = 3
);
  import eh_pkg::*;

  // scheduler side
  logic                        rd_valid;    // a walk read starts this cycle, late
  logic [SET_W-1:0]            rd_set;
  logic                        w1_pass;     // the row in W1 is a clear or sweep row
  logic                        w1_scrub;    // the row in W1 is a scrub row
  logic                        w1_claim;    // the row in W1 was forced

  // row pipeline side
  logic                        w1_valid;
  logic [SET_W-1:0]            w1_set;
  logic                        w1_kill;     // the row in W1 is cancelled or dropped, late
  logic                        w2_cancel;   // late
  logic [SET_W-1:0]            w2_set;
  logic                        w3_valid;
  logic [SET_W-1:0]            w3_set;
  logic                        issue_room;  // a read started now finds W2 free
  logic [SLOTS-1:0]            row_valid;   // W3 to W1
  logic [SLOTS-1:0][SET_W-1:0] row_set;
  logic                        pass_want;   // a clear or sweep row is ready to read
  logic [SET_W-1:0]            pass_set;

  modport sched(
      output rd_valid,
      output rd_set,
      output w1_pass,
      output w1_scrub,
      output w1_claim,
      input w1_valid,
      input w1_set,
      input w1_kill,
      input w2_cancel,
      input w2_set,
      input w3_valid,
      input w3_set,
      input issue_room,
      input row_valid,
      input row_set,
      input pass_want,
      input pass_set
  );
  modport rows(
      input rd_valid,
      input rd_set,
      input w1_pass,
      input w1_scrub,
      input w1_claim,
      output w1_valid,
      output w1_set,
      output w1_kill,
      output w2_cancel,
      output w2_set,
      output w3_valid,
      output w3_set,
      output issue_room,
      output row_valid,
      output row_set,
      output pass_want,
      output pass_set
  );
  modport monitor(
      input rd_valid,
      input rd_set,
      input w1_pass,
      input w1_scrub,
      input w1_claim,
      input w1_valid,
      input w1_set,
      input w1_kill,
      input w2_cancel,
      input w2_set,
      input w3_valid,
      input w3_set,
      input issue_room,
      input row_valid,
      input row_set,
      input pass_want,
      input pass_set
  );
endinterface
