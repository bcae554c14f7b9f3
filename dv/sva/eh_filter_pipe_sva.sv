// Assertions on the snoop filter pipeline, bound into every instance.
module eh_filter_pipe_sva
  import eh_pkg::*;
#(
    parameter int unsigned LOCK_SLOTS = 3
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   init_busy,
    input logic                                   init_done,
    input logic                                   alloc_valid,
    input logic                                   alloc_ready,
    input logic                                   alloc_fire,
    input logic       [     TRK_W-1:0]            alloc_trk,
    input trk_req_t                               alloc_req,
    input logic                                   reissue_valid,
    input logic                                   reissue_ready,
    input logic       [     TRK_W-1:0]            reissue_trk,
    input trk_req_t                               reissue_req,
    input logic                                   f0_fire,
    input logic       [     SET_W-1:0]            f0_set,
    input logic       [LOCK_SLOTS-1:0]            lock_valid,
    input logic       [LOCK_SLOTS-1:0][SET_W-1:0] lock_set,
    input logic       [ NUM_BANKS-1:0]            bank_entry_wr_en,
    input logic       [ NUM_BANKS-1:0]            bank_plru_wr_en,
    input logic       [ NUM_BANKS-1:0]            bank_rd_en,
    input logic                                   f1_valid,
    input logic       [     TRK_W-1:0]            f1_trk,
    input trk_req_t                               f1_req,
    input logic                                   f2_valid,
    input f2_lookup_t                             lk,
    input logic       [  NUM_WAYS-1:0]            match,
    input logic       [  NUM_WAYS-1:0]            busy_ways,
    input logic       [           1:0]            outcome,
    input logic                                   wr_valid,
    input logic                                   plru_valid,
    input logic                                   filt_ce,
    input logic                                   filt_ue,
    input logic                                   plru_err,
    input logic       [ NUM_BANKS-1:0]            f0_banks,
    input logic                                   walk_rd_valid,
    input logic       [    BANK_W-1:0]            walk_rd_bank,
    input logic       [     ROW_W-1:0]            walk_rd_row,
    input logic       [LOCK_SLOTS-1:0]            walk_lock_valid,
    input logic       [LOCK_SLOTS-1:0][SET_W-1:0] walk_lock_set,
    input logic       [ NUM_BANKS-1:0]            walk_hold_banks,
    input logic       [LOCK_SLOTS-1:0]            walk_row_valid,  // every walk row, W1 to W3
    input logic                                   walk_w1_valid,
    input logic       [     SET_W-1:0]            walk_w1_set,
    input logic                                   walk_w1_scrub,
    input logic                                   walk_w1_pass,
    input logic                                   walk_w1_claim,
    input logic                                   walk_w1_kill,
    input logic                                   walk_w2_valid,
    input logic                                   walk_w2_pass,
    input logic                                   walk_w2_claim,
    input logic                                   walk_w2_cancel,
    input logic                                   walk_w2_advance,
    input logic                                   walk_w3_valid,
    input logic       [     SET_W-1:0]            walk_w3_set,
    input logic       [ NUM_BANKS-1:0][ROW_W+1:0] walk_lead,
    input logic                                   walk_wr_entry_en,
    input logic                                   walk_wr_plru_en,
    input logic       [    BANK_W-1:0]            walk_wr_bank,
    input logic       [     ROW_W-1:0]            walk_wr_row,
    input logic                                   walk_w2_write,
    input logic       [     SET_W-1:0]            walk_w2_set,
    input logic                                   f3_bank_write,
    input logic       [    BANK_W-1:0]            f3_bank,
    input logic                                   reclaim_open,
    input logic                                   victim_open,
    input logic                                   filt_arm,
    input logic                                   filt_done,
    input logic                                   scrub_ce,
    input logic                                   scrub_ue,
    input logic                                   scrub_plru_err
);

  default clocking cb @(posedge clk);
  endclocking

  // A reset leaves the sampled history of $past in place, so a rule that looks back also needs rst_n
  // high over that depth.

  // F0
  a_nothing_before_init :
  assert property (f0_fire |-> init_done && rst_n)
  else $error("a lookup left F0 before initialization ended");

  a_readies_need_init :
  assert property ((alloc_ready || reissue_ready) |-> init_done && rst_n)
  else $error("F0 ready while initializing or in reset");

  // A re-issue can enter when no earlier read of its set is in F1 to F3 and no F3 write holds its bank.
  logic [SET_W-1:0] reissue_set;
  logic             reissue_can_enter;

  assign reissue_set = set_of(line_of(reissue_req.addr));

  always_comb begin
    reissue_can_enter = reissue_valid && init_done && rst_n &&
        !bank_entry_wr_en[bank_of(reissue_set)] && !bank_plru_wr_en[bank_of(reissue_set)] &&
        !walk_hold_banks[bank_of(reissue_set)];
    for (int s = 0; s < LOCK_SLOTS; s++) begin
      if (lock_valid[s] && lock_set[s] == reissue_set) begin
        reissue_can_enter = 1'b0;
      end
      if (walk_lock_valid[s] && walk_lock_set[s] == reissue_set) begin
        reissue_can_enter = 1'b0;
      end
    end
  end

  a_reissue_taken :
  assert property (reissue_can_enter |-> reissue_ready)
  else $error("re-issue refused although its set and bank were free");

  a_reissue_wins :
  assert property (reissue_can_enter |-> !alloc_fire)
  else $error("allocation took F0 from a re-issue that could enter");

  logic [SET_W-1:0] alloc_set;
  logic             alloc_can_enter;

  assign alloc_set = set_of(line_of(alloc_req.addr));

  always_comb begin
    alloc_can_enter = alloc_valid && init_done && rst_n && !(reissue_valid && reissue_ready) &&
        !bank_entry_wr_en[bank_of(alloc_set)] && !bank_plru_wr_en[bank_of(alloc_set)] &&
        !walk_hold_banks[bank_of(alloc_set)];
    for (int s = 0; s < LOCK_SLOTS; s++) begin
      if (lock_valid[s] && lock_set[s] == alloc_set) begin
        alloc_can_enter = 1'b0;
      end
      if (walk_lock_valid[s] && walk_lock_set[s] == alloc_set) begin
        alloc_can_enter = 1'b0;
      end
    end
  end

  a_alloc_taken :
  assert property (alloc_can_enter |-> alloc_ready)
  else $error("allocation refused although its set and bank were free");

  // DR-16
  // Only pass rows and claimed rows hold lookups in W1 and W2. A lookup that leaves F0 cancels a scrub
  // row of its set there instead.
  a_scrub_w1_holds_nothing :
  assert property (disable iff (!rst_n) walk_lock_valid[0] |-> walk_w1_pass || walk_w1_claim)
  else $error("scrub row in W1 holds lookups of set %h", walk_lock_set[0]);

  a_scrub_w2_holds_nothing :
  assert property (disable iff (!rst_n) walk_lock_valid[1] |-> walk_w2_pass || walk_w2_claim)
  else $error("scrub row in W2 holds lookups of set %h", walk_lock_set[1]);

  a_scrub_w1_cancelled :
  assert property (disable iff (!rst_n) f0_fire && walk_w1_valid && walk_w1_scrub && !walk_w1_claim &&
                   f0_set == walk_w1_set |-> walk_w1_kill)
  else $error("lookup of set %h left F0 beside its scrub row in W1", f0_set);

  a_scrub_w2_cancelled :
  assert property (disable iff (!rst_n) f0_fire && walk_w2_valid && !walk_w2_pass && !walk_w2_claim &&
                   f0_set == walk_w2_set |-> walk_w2_cancel)
  else $error("lookup of set %h left F0 beside its scrub row in W2", f0_set);

  // A lookup that waits for a walk write of its bank cancels the scrub row of that bank in W2, so the
  // next cycle brings it no second walk write.
  logic [NUM_BANKS-1:0] wait_banks;  // banks of the lookups offered to F0
  logic                 w2_behind_write;

  always_comb begin
    wait_banks = '0;
    if (reissue_valid) wait_banks[bank_of(reissue_set)] = 1'b1;
    if (alloc_valid) wait_banks[bank_of(set_of(line_of(alloc_req.addr)))] = 1'b1;
  end

  assign w2_behind_write = walk_w2_valid && walk_w3_valid && bank_of(walk_w3_set) == bank_of(walk_w2_set);

  a_scrub_w2_yields :
  assert property (disable iff (!rst_n) w2_behind_write && !walk_w2_pass && !walk_w2_claim &&
                   wait_banks[bank_of(walk_w2_set)] |-> walk_w2_cancel)
  else $error("lookup of bank %0d waited for a walk write beside a scrub row of the bank in W2",
              bank_of(walk_w2_set));

  a_cancel_needs_lookup :
  assert property (disable iff (!rst_n) walk_w2_cancel |->
                   (f0_fire && f0_set == walk_w2_set) || (w2_behind_write && wait_banks[bank_of(walk_w2_set)]))
  else $error("scrub row in W2 cancelled without a lookup of its set or a waiting lookup of its bank");

  // F1 ENTRY
  a_f1_one_source :
  assert property (disable iff (!rst_n) $past(rst_n) |-> f1_valid == ((int'($past(
      reissue_valid && reissue_ready
  )) + int'($past(
      alloc_fire
  ))) == 1))
  else $error("F1 entry without exactly one source");

  a_f1_reissue :
  assert property (disable iff (!rst_n) $past(rst_n) && $past(
      reissue_valid && reissue_ready
  ) |-> f1_trk == $past(
      reissue_trk
  ) && f1_req == $past(
      reissue_req
  ))
  else $error("F1 holds another lookup than the re-issue that entered");

  a_f1_alloc :
  assert property (disable iff (!rst_n) $past(rst_n) && $past(
      alloc_fire
  ) |-> f1_trk == $past(
      alloc_trk
  ) && f1_req == $past(
      alloc_req
  ))
  else $error("F1 holds another lookup than the allocation that entered");

  for (genvar s = 0; s < LOCK_SLOTS; s++) begin : g_lock
    a_set_interlock :
    assert property (f0_fire && lock_valid[s] |-> f0_set != lock_set[s])
    else $error("read of set %h left F0 while the set was in F%0d", f0_set, s + 1);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_write_first :
    assert property (!(bank_rd_en[b] && (bank_entry_wr_en[b] || bank_plru_wr_en[b])))
    else $error("bank %0d read and written in one cycle", b);
  end

  a_one_read :
  assert property ($onehot0(f0_banks))
  else $error("more than one bank read by lookups");

  // WALKER
  logic [SET_W-1:0] walk_rd_set;

  a_one_f0_fire :
  assert property (disable iff (!rst_n) !(alloc_fire && reissue_valid && reissue_ready))
  else $error("re-issue and allocation both left F0");

  assign walk_rd_set = {walk_rd_row, walk_rd_bank};

  a_walk_own_bank :
  assert property (disable iff (!rst_n) walk_rd_valid |-> !f0_banks[walk_rd_bank])
  else $error("walk read took the bank of a lookup read");

  a_walk_reads :
  assert property (disable iff (!rst_n) (bank_rd_en & ~f0_banks) == (walk_rd_valid ? NUM_BANKS'(1) << walk_rd_bank : '0))
  else $error("bank read by neither a lookup nor the walker");

  for (genvar s = 0; s < LOCK_SLOTS; s++) begin : g_walk_lock
    a_walk_after_lookup :
    assert property (disable iff (!rst_n) walk_rd_valid && lock_valid[s] |-> walk_rd_set != lock_set[s])
    else $error("walk read of set %h while a lookup of it was in F%0d", walk_rd_set, s + 1);

    a_lookup_after_walk :
    assert property (disable iff (!rst_n) f0_fire && walk_lock_valid[s] |-> f0_set != walk_lock_set[s])
    else $error("lookup of set %h left F0 while a walk of it was in W%0d", f0_set, s + 1);

    a_walk_after_walk :
    assert property (disable iff (!rst_n) walk_rd_valid && walk_row_valid[s] |-> walk_rd_set != walk_lock_set[s])
    else $error("walk read of set %h while another walk of it was in W%0d", walk_rd_set, s + 1);
  end

  // The walker's row count tests a zero lead in place of the sum, so a lead must never wrap.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_walk_lead
    a_walk_lead_bound :
    assert property (disable iff (!rst_n) walk_lead[b] <= (ROW_W + 2)'(ROWS))
    else $error("bank %0d is %0d rows ahead of the slowest bank", b, $sampled(walk_lead[b]));
  end

  // DR-04
  // A lookup holds its set from the F0 read to the F3 write. A walk row holds its set from its read to
  // its W3 write, or to W2 when it has nothing to write or is cancelled there. Nothing else reads a held
  // set, apart from a lookup that cancels the scrub row holding it.
  localparam int unsigned WALK_ROWS = 4;  // more than the walker can have in flight

  logic                                   lookup_rd;
  logic [          SET_W-1:0]             lookup_rd_set;
  logic                                   walk_wr;
  logic [          SET_W-1:0]             walk_wr_set;
  logic                                   walk_retire;  // nothing to write, the row ends in W2
  logic [LOCK_SLOTS-1:0]                  lookup_held_q;  // F1 to F3
  logic [LOCK_SLOTS-1:0][SET_W-1:0]       lookup_held_set_q;
  logic [ WALK_ROWS-1:0]                  walk_held_q;
  logic [ WALK_ROWS-1:0][SET_W-1:0]       walk_held_set_q;
  logic [ WALK_ROWS-1:0]                  walk_held_next;
  logic [           1:0]                  walk_place;
  logic                                   walk_overflow;
  logic                                   lookup_rd_held;
  logic                                   walk_rd_held;
  logic [ WALK_ROWS-1:0]                  walk_killed;  // rows cancelled or dropped this cycle

  assign lookup_rd     = (reissue_valid && reissue_ready) || alloc_fire;
  assign lookup_rd_set = (reissue_valid && reissue_ready) ? reissue_set : set_of(line_of(alloc_req.addr));
  assign walk_wr       = walk_wr_entry_en || walk_wr_plru_en;
  assign walk_wr_set   = {walk_wr_row, walk_wr_bank};
  assign walk_retire   = walk_w2_advance && !walk_w2_cancel && !walk_w2_write;

  always_comb begin
    lookup_rd_held = 1'b0;
    walk_rd_held   = 1'b0;
    for (int s = 0; s < LOCK_SLOTS; s++) begin
      if (lookup_held_q[s] && lookup_held_set_q[s] == lookup_rd_set) begin
        lookup_rd_held = 1'b1;
      end
      if (lookup_held_q[s] && lookup_held_set_q[s] == walk_rd_set) begin
        walk_rd_held = 1'b1;
      end
    end
    for (int r = 0; r < WALK_ROWS; r++) begin
      walk_killed[r] = walk_held_q[r] &&
                       ((walk_w1_kill && walk_held_set_q[r] == walk_w1_set) ||
                        (walk_w2_cancel && walk_held_set_q[r] == walk_w2_set));
      if (walk_held_q[r] && !walk_killed[r] && walk_held_set_q[r] == lookup_rd_set) begin
        lookup_rd_held = 1'b1;
      end
      if (walk_held_q[r] && walk_held_set_q[r] == walk_rd_set) begin
        walk_rd_held = 1'b1;
      end
    end
  end

  // a row ends and frees its place before a new read takes the lowest free one
  always_comb begin
    walk_held_next = walk_held_q;
    for (int r = 0; r < WALK_ROWS; r++) begin
      if (walk_held_q[r] && ((walk_wr && walk_held_set_q[r] == walk_wr_set) ||
                             (walk_retire && walk_held_set_q[r] == walk_w2_set) ||
                             walk_killed[r])) begin
        walk_held_next[r] = 1'b0;
      end
    end
    walk_place = '0;
    for (int r = WALK_ROWS - 1; r >= 0; r--) begin
      if (!walk_held_next[r]) begin
        walk_place = 2'(r);
      end
    end
    walk_overflow = walk_rd_valid && walk_held_next == '1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_held_q <= '0;
      walk_held_q   <= '0;
    end else begin
      lookup_held_q     <= {lookup_held_q[LOCK_SLOTS-2:0], lookup_rd};
      lookup_held_set_q <= {lookup_held_set_q[LOCK_SLOTS-2:0], lookup_rd_set};
      walk_held_q       <= walk_held_next;
      if (walk_rd_valid) begin
        walk_held_q[walk_place]     <= 1'b1;
        walk_held_set_q[walk_place] <= walk_rd_set;
      end
    end
  end

  a_lookup_read_alone :
  assert property (disable iff (!rst_n) lookup_rd |-> !lookup_rd_held && !(walk_rd_valid && walk_rd_set == lookup_rd_set))
  else $error("lookup read set %h while another operation held it", lookup_rd_set);

  a_walk_read_alone :
  assert property (disable iff (!rst_n) walk_rd_valid |-> !walk_rd_held)
  else $error("walk read set %h while another operation held it", walk_rd_set);

  a_walk_rows_known :
  assert property (disable iff (!rst_n) !walk_overflow)
  else $error("more walk rows in flight than the checker keeps");

  a_walk_w2_free :
  assert property (disable iff (!rst_n) walk_w1_valid |-> !walk_w2_valid || walk_w2_advance)
  else $error("walk row reached W2 while W2 was held");

  a_walk_write_alone :
  assert property (disable iff (!rst_n) (walk_wr_entry_en || walk_wr_plru_en) |-> !(f3_bank_write && f3_bank == walk_wr_bank))
  else $error("walk write and F3 write in one bank");

  a_one_walk_write :
  assert property (disable iff (!rst_n) walk_wr && wait_banks[walk_wr_bank] &&
                   !(w2_behind_write && (walk_w2_pass || walk_w2_claim)) |=>
                   !(walk_w3_valid && bank_of(walk_w3_set) == $past(walk_wr_bank)))
  else $error("lookup of bank %0d waited for two walk writes in a row", $past(walk_wr_bank));

  a_walk_write_no_lookup :
  assert property (disable iff (!rst_n) (walk_wr_entry_en || walk_wr_plru_en) |-> !f0_banks[walk_wr_bank])
  else $error("walk write beside a lookup read of its bank");

  a_reclaim_alone :
  assert property (disable iff (!rst_n) !(reclaim_open && victim_open))
  else $error("reclaim and victim opened in one cycle");

  a_inject_armed :
  assert property (disable iff (!rst_n) $past(rst_n) && $past(rst_n, 2) && filt_done |->
                   $past(filt_arm, 2))
  else $error("injection written without an arm");

  a_scrub_events_known :
  assert property (disable iff (!rst_n) !$isunknown({scrub_ce, scrub_ue, scrub_plru_err, filt_done}))
  else $error("walk event has unknown bits");

  // INITIALIZATION
  a_init_length :
  assert property (disable iff (!rst_n) $rose(rst_n) |-> !init_done [* ROWS] ##1 init_done)
  else $error("initialization did not take %0d cycles", ROWS);

  a_init_all_banks :
  assert property (init_busy |-> &bank_entry_wr_en && &bank_plru_wr_en)
  else $error("initialization skipped a bank");

  a_init_done_holds :
  assert property (disable iff (!rst_n) init_done |=> init_done)
  else $error("init_done fell without reset");

  // F2
  a_lookup_known :
  assert property (disable iff (!rst_n) f2_valid |-> !$isunknown(lk))
  else $error("F2 lookup has unknown bits");

  a_decision_known :
  assert property (disable iff (!rst_n) f2_valid |-> !$isunknown({outcome, wr_valid, plru_valid}))
  else $error("engine decision has unknown bits");

  a_unique_tag :
  assert property (disable iff (!rst_n) f2_valid |-> $onehot0(match))
  else $error("tag held by more than one valid way");

  a_hit_not_err :
  assert property (disable iff (!rst_n) f2_valid && lk.hit |-> !lk.err_ways[lk.hit_way])
  else $error("hit on an ERR way");

  a_victim_legal :
  assert property (disable iff (!rst_n) f2_valid && lk.victim_valid |->
                   !busy_ways[lk.victim_way] && !lk.err_ways[lk.victim_way])
  else $error("victim way is busy or ERR");

  a_free_not_err :
  assert property (disable iff (!rst_n) f2_valid && lk.free_valid |-> !lk.err_ways[lk.free_way])
  else $error("free way is ERR");

  // ERROR EVENTS
  a_events_known :
  assert property (disable iff (!rst_n) !$isunknown({filt_ce, filt_ue, plru_err}))
  else $error("error event has unknown bits");

  // COVERAGE
  c_alloc_beside_reissue :
  cover property (alloc_fire && reissue_valid);
  c_interlock_stall :
  cover property (alloc_valid && !reissue_valid && init_done && !alloc_ready);
  c_bank_stall :
  cover property (f0_fire ##1 1'b1 ##1 1'b1 ##1 (alloc_valid && !alloc_ready));
  c_no_victim :
  cover property (f2_valid && !lk.hit && !lk.free_valid && !lk.victim_valid);
  c_ce :
  cover property (filt_ce);
  c_ue :
  cover property (filt_ue);
  c_plru_err :
  cover property (plru_err);
  c_walk_beside_lookup :
  cover property (walk_rd_valid && f0_fire);
  c_walk_write_held :
  cover property (walk_hold_banks[f3_bank] && f3_bank_write);
  c_scrub_ce :
  cover property (scrub_ce);
  c_scrub_cancel_w1 :
  cover property (walk_w1_kill && f0_fire && f0_set == walk_w1_set);
  c_scrub_cancel_w2 :
  cover property (walk_w2_cancel);
  c_scrub_yield_w2 :
  cover property (walk_w2_cancel && !(f0_fire && f0_set == walk_w2_set));
  c_scrub_cancel_w2_set :
  cover property (walk_w2_cancel && f0_fire && f0_set == walk_w2_set);

endmodule

bind eh_filter_pipe eh_filter_pipe_sva #(
    .LOCK_SLOTS(LOCK_SLOTS)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .init_busy       (init_busy),
    .init_done       (init_done),
    .alloc_valid     (alloc.valid),
    .alloc_ready     (alloc.f0_ready),
    .alloc_fire      (alloc.fire),
    .alloc_trk       (alloc.trk),
    .alloc_req       (alloc.req),
    .reissue_valid   (reissue.valid),
    .reissue_ready   (reissue.ready),
    .reissue_trk     (reissue.trk),
    .reissue_req     (reissue.req),
    .f0_fire         (f0_fire),
    .f0_set          (f0_set),
    .lock_valid      (lock_valid),
    .lock_set        (lock_set),
    .bank_entry_wr_en(bank_entry_wr_en),
    .bank_plru_wr_en (bank_plru_wr_en),
    .bank_rd_en      (bank_rd_en),
    .f1_valid        (f1_valid),
    .f1_trk          (f1_trk),
    .f1_req          (f1_req),
    .f2_valid        (f2.valid),
    .lk              (f2.lk),
    .match           (u_lookup.match),
    .busy_ways       (busy.f2_busy_ways),
    .outcome         (f2.outcome),
    .wr_valid        (f2.wr_valid),
    .plru_valid      (f2.plru_valid),
    .filt_ce         (err.filt_ce),
    .filt_ue         (err.filt_ue),
    .plru_err        (err.plru_err),
    .f0_banks        (f0_banks),
    .walk_rd_valid   (walk_rd_valid),
    .walk_rd_bank    (walk_rd_bank),
    .walk_rd_row     (walk_rd_row),
    .walk_lock_valid (walk_lock_valid),
    .walk_lock_set   (walk_lock_set),
    .walk_hold_banks (walk_hold_banks),
    .walk_row_valid  (u_walk.u_rows.row_valid),
    .walk_w1_valid   (u_walk.u_rows.w1_valid),
    .walk_w1_set     (u_walk.u_rows.w1_set),
    .walk_w1_scrub   (u_walk.u_rows.w1_scrub),
    .walk_w1_pass    (u_walk.u_rows.w1_pass),
    .walk_w1_claim   (u_walk.u_rows.w1_claim),
    .walk_w1_kill    (u_walk.u_rows.w1_kill),
    .walk_w2_valid   (u_walk.u_rows.w2_valid),
    .walk_w2_pass    (u_walk.u_rows.w2_pass),
    .walk_w2_claim   (u_walk.u_rows.w2_claim),
    .walk_w2_cancel  (u_walk.u_rows.w2_cancel),
    .walk_w2_advance (u_walk.u_rows.w2_advance),
    .walk_w3_valid   (u_walk.u_rows.w3_valid),
    .walk_w3_set     (u_walk.u_rows.w3_set),
    .walk_lead       (u_walk.u_sched.lead_q),
    .walk_wr_entry_en(walk_wr_entry_en),
    .walk_wr_plru_en (walk_wr_plru_en),
    .walk_wr_bank    (walk_wr_bank),
    .walk_wr_row     (walk_wr_row),
    .walk_w2_write   (u_walk.u_rows.w2_write),
    .walk_w2_set     (u_walk.u_rows.w2_set),
    .f3_bank_write   (f3_bank_write),
    .f3_bank         (bank_of(f3_set)),
    .reclaim_open    (walk_trk.open),
    .victim_open     (walk_trk.victim_open),
    .filt_arm        (inject.filt_arm),
    .filt_done       (inject.filt_done),
    .scrub_ce        (err.scrub_ce),
    .scrub_ue        (err.scrub_ue),
    .scrub_plru_err  (err.scrub_plru_err)
);
