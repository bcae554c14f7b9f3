// Formal harness of the filter pipeline and its walker over free RAM contents and free neighbours.
module eh_filter_pipe_props
  import eh_pkg::*;
#(
    parameter bit INVARIANTS = 1'b1  // invariants that make the induction close
) (
    input logic                               clk,
    input logic                               alloc_valid,
    input trk_req_t                           alloc_req,
    input logic          [         TRK_W-1:0] alloc_trk,
    input logic                               reissue_valid,
    input logic          [         TRK_W-1:0] reissue_trk,
    input trk_req_t                           reissue_req,
    input logic          [      NUM_WAYS-1:0] f2_busy_ways,
    input f2_outcome_e                        outcome,
    input logic                               wr_valid,
    input logic          [         WAY_W-1:0] wr_way,
    input filter_entry_t                      wr_entry,
    input logic                               plru_valid,
    input logic          [         WAY_W-1:0] plru_way,
    input logic                               scrub_en,
    input logic          [SCRUB_PERIOD_W-1:0] scrub_period,
    input logic                               clear_start,
    input logic          [  MAX_CLUSTERS-1:0] sweep_req,
    input logic          [      NUM_WAYS-1:0] walk_busy_ways,
    input logic                               free_valid,
    input logic                               victim_open,
    input logic                               err_parked,
    input logic                               filt_arm,
    input logic                               filt_any_set,
    input logic          [         SET_W-1:0] filt_set,
    input logic          [         WAY_W-1:0] filt_way,
    input logic          [  FILTER_BIT_W-1:0] filt_bit0,
    input logic          [  FILTER_BIT_W-1:0] filt_bit1,
    input logic                               filt_two
);

  // ---------------------------------------------------------------------------
  // RESET AND WATCHED SET
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // A register without reset that keeps its value acts as a free constant.
  logic [SET_W-1:0] watched;

  always_ff @(posedge clk) watched <= watched;

  // ---------------------------------------------------------------------------
  // DEVICE
  // ---------------------------------------------------------------------------
  // Every input is left free. The tracker, the engine, the registers and the fence control give the
  // filter nothing that the interlock relies on, and the RAM stand-in returns any contents.
  eh_alloc_if alloc ();
  eh_reissue_if reissue ();
  eh_busy_if busy ();
  eh_f2_if f2 ();
  eh_err_if err ();
  eh_walk_if walk ();
  eh_walk_trk_if walk_trk ();
  eh_inject_if inject ();

  assign alloc.valid          = alloc_valid;
  assign alloc.req            = alloc_req;
  assign alloc.trk            = alloc_trk;
  assign reissue.valid        = reissue_valid;
  assign reissue.trk          = reissue_trk;
  assign reissue.req          = reissue_req;
  assign busy.f2_busy_ways    = f2_busy_ways;
  assign f2.outcome           = outcome;
  assign f2.wr_valid          = wr_valid;
  assign f2.wr_way            = wr_way;
  assign f2.wr_entry          = wr_entry;
  assign f2.plru_valid        = plru_valid;
  assign f2.plru_way          = plru_way;
  assign walk.scrub_en        = scrub_en;
  assign walk.scrub_period    = scrub_period;
  assign walk.clear_start     = clear_start;
  assign walk.sweep_req       = sweep_req;
  assign walk_trk.busy_ways   = walk_busy_ways;
  assign walk_trk.free_valid  = free_valid;
  assign walk_trk.victim_open = victim_open;
  assign walk_trk.err_parked  = err_parked;
  assign inject.filt_arm      = filt_arm;
  assign inject.filt_any_set  = filt_any_set;
  assign inject.filt_set      = filt_set;
  assign inject.filt_way      = filt_way;
  assign inject.filt_bit0     = filt_bit0;
  assign inject.filt_bit1     = filt_bit1;
  assign inject.filt_two      = filt_two;

  eh_filter_pipe u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc.filter),
      .reissue (reissue.filter),
      .busy    (busy.filter),
      .f2      (f2.filter),
      .err     (err.filter),
      .walk    (walk.filter),
      .walk_trk(walk_trk.walker),
      .inject  (inject.filter)
  );

  // ---------------------------------------------------------------------------
  // READS AND WRITES OF THE WATCHED SET
  // ---------------------------------------------------------------------------
  // A lookup reads its set in F0 and writes it back in F3, three cycles later. A walk row reads in
  // its issue cycle and ends with its write in W3, in W2 when it has nothing to write, or when a lookup
  // of its set cancels it in W1 or W2.
  logic [          1:0] lookup_read;  // re-issue, allocation
  logic                 walk_read;
  logic                 walk_write;
  logic                 walk_retire;
  logic                 walk_kill;
  logic                 set_write;  // any write of the watched set after initialization

  logic [NUM_BANKS-1:0] bank_write;

  assign lookup_read[0] = reissue.valid && reissue.ready && set_of(line_of(reissue.req.addr)) == watched;
  assign lookup_read[1] = alloc.fire && set_of(line_of(alloc.req.addr)) == watched;
  assign walk_read      = u_dut.walk_rd_valid && {u_dut.walk_rd_row, u_dut.walk_rd_bank} == watched;
  assign walk_write     = (u_dut.walk_wr_entry_en || u_dut.walk_wr_plru_en) &&
                          {u_dut.walk_wr_row, u_dut.walk_wr_bank} == watched;
  assign walk_retire    = u_dut.u_walk.u_rows.w2_advance && !u_dut.u_walk.u_rows.w2_cancel && !u_dut.u_walk.u_rows.w2_write &&
                          u_dut.u_walk.u_rows.w2_set == watched;
  assign walk_kill      = (u_dut.u_walk.u_rows.w1_kill && u_dut.u_walk.u_rows.w1_set == watched) ||
                          (u_dut.u_walk.u_rows.w2_cancel && u_dut.u_walk.u_rows.w2_set == watched);
  assign bank_write     = u_dut.bank_entry_wr_en | u_dut.bank_plru_wr_en;
  assign set_write      = !u_dut.init_busy && bank_write[bank_of(watched)] &&
                          u_dut.wr_row[bank_of(watched)] == row_of(watched);

  // Open windows on the watched set: lookups by age (F1, F2, F3) and walk rows by count.
  logic [2:0] lookup_open_q;
  logic [1:0] walk_open_q;
  logic       lookup_closed_q;  // a lookup of the set was in F3 in the cycle before

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_open_q   <= '0;
      walk_open_q     <= '0;
      lookup_closed_q <= 1'b0;
    end else begin
      lookup_open_q   <= {lookup_open_q[1:0], lookup_read != '0};
      walk_open_q     <= walk_open_q + 2'(walk_read) - 2'(walk_write || walk_retire || walk_kill);
      lookup_closed_q <= lookup_open_q[2];
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  // one bit per rule, so each property is one expression
  logic lookup_alone;
  logic walk_alone;
  logic write_owned;
  logic scrub_in_front;  // an unclaimed scrub row of the set in W1 or W2
  logic held_elsewise;
  logic not_held_by_scrub;
  logic kill_scrub_only;

  assign scrub_in_front =
      (u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == watched && u_dut.u_walk.u_rows.w1_scrub &&
       !u_dut.u_walk.u_rows.w1_claim) ||
      (u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == watched && !u_dut.u_walk.u_rows.w2_pass &&
       !u_dut.u_walk.u_rows.w2_claim);

  // A lookup reads a set that a walk row holds only when it cancels that row, a scrub row in W1 or W2.
  assign lookup_alone = lookup_read == '0 ||
                        (lookup_read != 2'b11 && !walk_read && lookup_open_q == '0 &&
                         (walk_open_q == '0 || (scrub_in_front && walk_kill)));

  // DR-16: an allocation of the set that nothing but a scrub row in W1 or W2 stands against is taken
  assign held_elsewise =
      !u_dut.init_done || (reissue.valid && reissue.ready) || lookup_open_q != '0 ||
      (u_dut.f3_bank_write && bank_of(u_dut.f3_set) == bank_of(watched)) ||
      u_dut.walk_hold_banks[bank_of(watched)] ||
      (u_dut.u_walk.u_rows.w3_valid && u_dut.u_walk.u_rows.w3_set == watched) ||
      (u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == watched &&
       (u_dut.u_walk.u_rows.w2_pass || u_dut.u_walk.u_rows.w2_claim)) ||
      (u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == watched &&
       (u_dut.u_walk.u_rows.w1_pass || u_dut.u_walk.u_rows.w1_claim));
  assign not_held_by_scrub = !(alloc.valid && set_of(line_of(alloc.req.addr)) == watched) || held_elsewise ||
                             alloc.f0_ready;
  assign kill_scrub_only = !walk_kill || scrub_in_front;

  assign walk_alone   = !walk_read || (lookup_open_q == '0 && walk_open_q == '0);
  assign write_owned  = !set_write || (walk_write && walk_open_q != '0) || (!walk_write && lookup_open_q[2]);

  // DR-16: an allocation of the set that waited for a walk write of its bank is not held by the walker
  // in the next cycle. Pass rows and claimed rows in W2 behind that write keep their own rule.
  logic walk_write_wait;
  logic walk_write_wait_q;
  logic claim_watched_bank;  // a forced row keeps lookups out of the watched set's bank

  assign claim_watched_bank =
      u_dut.u_walk.u_sched.claim[bank_of(watched)] ||
      (u_dut.u_walk.u_sched.claim[NUM_BANKS] && bank_of(u_dut.u_walk.u_sched.pass_set_q) == bank_of(watched));
  logic held_by_others;
  logic one_walk_write;

  assign walk_write_wait =
      alloc.valid && set_of(line_of(alloc.req.addr)) == watched && !alloc.fire &&
      u_dut.u_walk.u_rows.w3_fire && bank_of(u_dut.u_walk.u_rows.w3_set) == bank_of(watched) &&
      !claim_watched_bank &&
      !(u_dut.u_walk.u_rows.w2_valid && bank_of(u_dut.u_walk.u_rows.w2_set) == bank_of(watched) &&
        (u_dut.u_walk.u_rows.w2_pass || u_dut.u_walk.u_rows.w2_claim));
  assign held_by_others =
      !u_dut.init_done || (reissue.valid && reissue.ready) || lookup_open_q != '0 ||
      (u_dut.f3_bank_write && bank_of(u_dut.f3_set) == bank_of(watched)) ||
      claim_watched_bank ||
      (u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == watched &&
       (u_dut.u_walk.u_rows.w2_pass || u_dut.u_walk.u_rows.w2_claim)) ||
      (u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == watched &&
       (u_dut.u_walk.u_rows.w1_pass || u_dut.u_walk.u_rows.w1_claim));
  assign one_walk_write = !(walk_write_wait_q && alloc.valid && set_of(line_of(alloc.req.addr)) == watched) ||
                          held_by_others || alloc.f0_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_write_wait_q <= 1'b0;
    end else begin
      walk_write_wait_q <= walk_write_wait;
    end
  end

  // REDO ROWS
  // A scrub row cancelled in W2, and a redo row cancelled or dropped in W1, must be the bank's redo row
  // in the next cycle unless the scrub is switched off. Otherwise the row is lost from the pass.
  logic [BANK_W-1:0] w1_bank;
  logic [BANK_W-1:0] w2_bank;
  logic              w2_owed;
  logic              w1_owed;
  logic              w2_owed_q;
  logic              w1_owed_q;
  logic [BANK_W-1:0] w2_bank_q;
  logic [BANK_W-1:0] w1_bank_q;
  logic [ ROW_W-1:0] w2_row_q;
  logic [ ROW_W-1:0] w1_row_q;
  logic              redo_w1_held;  // a redo row in W1 is still the bank's pending redo row
  logic              redo_w1_alone;  // a scrub row in W1 that is not a redo row has none pending
  logic              redo_w2_same;  // a cancellable row in W2 is its bank's redo row if one is pending

  assign w1_bank = bank_of(u_dut.u_walk.u_rows.w1_set);
  assign w2_bank = bank_of(u_dut.u_walk.u_rows.w2_set);
  assign w2_owed = u_dut.u_walk.u_rows.w2_cancel && u_dut.u_walk.u_sched.scrub_on;
  assign w1_owed = u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_sched.w1_redo && u_dut.u_walk.u_rows.w1_kill &&
                   u_dut.u_walk.u_sched.scrub_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w2_owed_q <= 1'b0;
      w1_owed_q <= 1'b0;
    end else begin
      w2_owed_q <= w2_owed;
      w1_owed_q <= w1_owed;
    end
    w2_bank_q <= w2_bank;
    w1_bank_q <= w1_bank;
    w2_row_q  <= row_of(u_dut.u_walk.u_rows.w2_set);
    w1_row_q  <= row_of(u_dut.u_walk.u_rows.w1_set);
  end

  assign redo_w1_held  = !(u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_sched.w1_redo) ||
                         (u_dut.u_walk.u_sched.redo_q[w1_bank] &&
                          u_dut.u_walk.u_sched.redo_row_q[w1_bank] == row_of(u_dut.u_walk.u_rows.w1_set));
  assign redo_w1_alone = !(u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_scrub && !u_dut.u_walk.u_sched.w1_redo) ||
                         !u_dut.u_walk.u_sched.redo_q[w1_bank];
  assign redo_w2_same  = !(u_dut.u_walk.u_rows.w2_valid && !u_dut.u_walk.u_rows.w2_pass && !u_dut.u_walk.u_rows.w2_claim &&
                           u_dut.u_walk.u_sched.redo_q[w2_bank]) ||
                         u_dut.u_walk.u_sched.redo_row_q[w2_bank] == row_of(u_dut.u_walk.u_rows.w2_set);

  logic row_up_ok;

  always_comb begin
    row_up_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (u_dut.u_walk.u_sched.row_up_q[b] != u_dut.u_walk.u_sched.row_q[b] + 1'b1) begin
        row_up_ok = 1'b0;
      end
    end
  end

  // FORCED ROWS
  // A bank kept from lookups with no walk write waiting in it is read by a forced row in that same cycle,
  // so a forced row costs one lookup slot. A forced scrub row is at least LATE_ROWS periods late, which
  // the rows its bank owes show.
  localparam int unsigned LATE_ROWS = 32;  // of the specification
  localparam int unsigned CANDIDATES = NUM_BANKS + 1;

  logic [NUM_BANKS-1:0]  hold_alone;  // held with no walk write waiting in the bank
  logic                  forced_read;
  logic                  forced_late;
  logic [CANDIDATES-1:0] forced_pick;
  logic [NUM_BANKS-1:0]  owed_rows_ok;

  assign forced_pick = u_dut.u_walk.u_sched.pick &
                        u_dut.u_walk.u_sched.copy_forced[u_dut.u_walk.u_sched.counted_q];
  assign forced_read  = u_dut.walk_rd_valid && forced_pick != '0;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      hold_alone[b]   = u_dut.walk_hold_banks[b] &&
                        !(u_dut.u_walk.u_rows.w3_valid && bank_of(u_dut.u_walk.u_rows.w3_set) == BANK_W'(b));
      owed_rows_ok[b] = !(forced_read && forced_pick[b]) ||
                        u_dut.u_walk.u_sched.pending_q[b] > (ROW_W + 1)'(LATE_ROWS) +
                                                             (ROW_W + 1)'(u_dut.u_walk.u_sched.in_w1[b]);
    end
  end

  assign forced_late = owed_rows_ok == '1;

  logic [2:0] lookup_stages;
  logic [1:0] walk_stages;

  assign lookup_stages = {
    u_dut.f3_valid && u_dut.f3_set == watched,
    u_dut.f2_valid && u_dut.f2_set == watched,
    u_dut.f1_valid && u_dut.f1_set == watched
  };
  assign walk_stages   = 2'(u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == watched) +
                         2'(u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == watched) +
                         2'(u_dut.u_walk.u_rows.w3_valid && u_dut.u_walk.u_rows.w3_set == watched);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // DR-04: no read of a set while another operation has read it and not yet written it back
      lookup_read_alone : assert (lookup_alone);
      walk_read_alone : assert (walk_alone);
      lookup_not_held_by_scrub : assert (not_held_by_scrub);
      lookup_waits_one_walk_write : assert (one_walk_write);
      // pass rows and claimed rows are never cancelled
      cancel_scrub_only : assert (kill_scrub_only);
      // every write of the set after initialization closes an open window
      write_in_window : assert (write_owned);
      one_window : assert (3'($countones(lookup_open_q)) + 3'(walk_open_q) <= 3'd1);
      // no cancelled row is lost from the pass through the redo register
      redo_w2_kept :
      assert (!w2_owed_q || (u_dut.u_walk.u_sched.redo_q[w2_bank_q] && u_dut.u_walk.u_sched.redo_row_q[w2_bank_q] == w2_row_q));
      redo_w1_kept :
      assert (!w1_owed_q || (u_dut.u_walk.u_sched.redo_q[w1_bank_q] && u_dut.u_walk.u_sched.redo_row_q[w1_bank_q] == w1_row_q));
      // the bank gives a walk read its own row, not the row of a lookup read beside it
      walk_read_own_bank : assert (!u_dut.walk_rd_valid || !u_dut.f0_banks[u_dut.walk_rd_bank]);
      // a forced row costs one lookup slot, the cycle of its read
      forced_hold_read :
      assert (hold_alone == '0 ||
              (forced_read && hold_alone == (NUM_BANKS'(1) << u_dut.walk_rd_bank)));
      // a scrub row is never forced before its bank owes LATE_ROWS rows after it
      forced_pick_late : assert (forced_late);
      // a forced row waits a bounded time whatever the lookups do
      if (INVARIANTS) begin
        lookup_open_exact : assert (lookup_open_q == lookup_stages);
        walk_open_exact : assert (walk_open_q == walk_stages);
        // a walk row enters W1 only when W2 will be free for it
        walk_room : assert (!(u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w3_valid));
        walk_w3_writes :
        assert (!u_dut.u_walk.u_rows.w3_valid || u_dut.u_walk.u_rows.w3_entry_write || u_dut.u_walk.u_rows.w3_plru_write);
        walk_w1_pick : assert (u_dut.u_walk.u_rows.w1_valid == (u_dut.u_walk.u_sched.w1_cand != '0) &&
                               $countones(u_dut.u_walk.u_sched.w1_cand) <= 1);
        walk_w1_bank : assert (!(u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_scrub) || u_dut.u_walk.u_sched.w1_cand[w1_bank]);
        walk_w1_redo : assert (!u_dut.u_walk.u_sched.w1_redo || (u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_scrub));
        walk_redo_w1_held : assert (redo_w1_held);
        walk_redo_w1_alone : assert (redo_w1_alone);
        walk_redo_w2_same : assert (redo_w2_same);
        walk_row_up : assert (row_up_ok);
      end

      // REACHABILITY
      scrub_row_written : cover (walk_write && !u_dut.u_walk.u_rows.w3_reclaim && walk_open_q != '0);
      pass_read : cover (walk_read && u_dut.u_walk.u_sched.pick[NUM_BANKS]);
      lookup_written : cover (set_write && !walk_write);
      alloc_held_by_walk :
      cover (alloc.valid && set_of(line_of(alloc.req.addr)) == watched && walk_open_q != '0);
      reissue_held_by_lookup :
      cover (reissue.valid && set_of(line_of(reissue.req.addr)) == watched && lookup_open_q != '0);
      walk_after_lookup : cover (walk_read && lookup_closed_q);
      walk_row_retired : cover (walk_retire);
      scrub_cancelled_w1 :
      cover (lookup_read != '0 && u_dut.u_walk.u_rows.w1_kill && u_dut.u_walk.u_rows.w1_set == watched);
      scrub_cancelled_w2 :
      cover (lookup_read != '0 && u_dut.u_walk.u_rows.w2_cancel && u_dut.u_walk.u_rows.w2_set == watched);
      walk_write_then_lookup : cover (walk_write_wait_q && lookup_read[1]);
    end
  end

endmodule
