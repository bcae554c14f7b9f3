// Filter walker beside the lookups: scrub grid, ERR way clear and sweep passes, with its own decoder.
module eh_filter_walk
  import eh_pkg::*;
  import eh_filter_pkg::*;
#(
    parameter int unsigned LOOKUP_SLOTS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

          eh_walk_if.filter     walk,
          eh_walk_trk_if.walker trk,
          eh_err_if.filter      err,

    // LOOKUPS
    input logic [LOOKUP_SLOTS-1:0]            lookup_valid,  // F1 to F3
    input logic [LOOKUP_SLOTS-1:0][SET_W-1:0] lookup_set,
    input logic                               f3_bank_write,
    input logic [      BANK_W-1:0]            f3_bank,
    input logic [   NUM_BANKS-1:0]            f0_wait_banks,  // banks of the lookups offered to F0, late
    input logic                               reissue_fire,  // late
    input logic [       SET_W-1:0]            reissue_set,
    input logic                               alloc_fire,    // late
    input logic [       SET_W-1:0]            alloc_set,
    input logic                               f2_valid,

    // INJECTION
    input  logic                     inj_open,     // armed and not taken yet
    input  logic                     inj_any_set,
    input  logic [        SET_W-1:0] inj_set,
    input  logic [        WAY_W-1:0] inj_way,
    input  logic [FILTER_WORD_W-1:0] inj_flip,
    output logic                     inj_take,
    output logic                     inj_written,

    // BANKS
    output logic                                  rd_valid,
    output logic [   BANK_W-1:0]                  rd_bank,
    output logic [    ROW_W-1:0]                  rd_row,
    input  logic [NUM_BANKS-1:0][ ROW_BITS-1:0]   bank_entry_rd,
    input  logic [NUM_BANKS-1:0][PLRU_BITS-1:0]   bank_plru_rd,
    output logic                                  wr_entry_en,
    output logic                                  wr_plru_en,
    output logic [   BANK_W-1:0]                  wr_bank,
    output logic [    ROW_W-1:0]                  wr_row,
    output logic [ ROW_BITS-1:0]                  wr_data,
    output logic [ ROW_BITS-1:0]                  wr_mask,

    // INTERLOCK
    output logic [LOOKUP_SLOTS-1:0]            lock_valid,  // W1 to W3, rows that hold lookups
    output logic [LOOKUP_SLOTS-1:0][SET_W-1:0] lock_set,
    output logic [   NUM_BANKS-1:0]            hold_banks   // kept from lookups, registered
);

  localparam int unsigned CANDIDATES = NUM_BANKS + 1;  // a scrub row per bank, then the pass
  localparam int unsigned PASS_SLOT = NUM_BANKS;
  localparam logic [CANDIDATES-1:0] PASS_PICK = CANDIDATES'(1) << PASS_SLOT;
  localparam int unsigned DUE_W = ROW_W + 1;  // up to a whole pass of one bank
  localparam logic [DUE_W-1:0] DUE_MAX = DUE_W'(ROWS);
  localparam int unsigned LEAD_W = DUE_W + 1;
  localparam logic [SCRUB_PERIOD_W-1:0] PERIOD_MIN = SCRUB_PERIOD_W'(8);
  localparam int unsigned STARVE_W = 4;  // wait counter of a walk read before it claims its bank
  localparam int unsigned OUTCOMES = 2;  // of the row in W1: cancelled, or counted
  localparam int unsigned CANCELLED = 0;
  localparam int unsigned COUNTED = 1;

  // ---------------------------------------------------------------------------
  // PIPELINE REGISTERS
  // ---------------------------------------------------------------------------
  logic                               w1_valid;
  logic          [       SET_W-1:0]   w1_set;
  logic                               w1_pass;
  logic                               w1_scrub;
  logic                               w1_claim;  // read after a wait of 16 cycles
  logic                               w1_redo;
  logic                               w2_valid;
  logic          [       SET_W-1:0]   w2_set;
  logic                               w2_pass;
  logic                               w2_claim;
  logic          [    ROW_BITS-1:0]   w2_row;
  plru_word_t                         w2_plru;
  logic          [    NUM_WAYS-1:0]   w2_busy;
  logic                               w3_valid;
  logic          [       SET_W-1:0]   w3_set;
  logic                               w3_entry_write;
  logic                               w3_plru_write;
  logic          [    NUM_WAYS-1:0]   w3_way_write;
  filter_entry_t [    NUM_WAYS-1:0]   w3_way_entry;
  logic                               w3_inject;
  logic          [       WAY_W-1:0]   w3_inj_way;
  logic          [FILTER_WORD_W-1:0]  w3_flip;
  logic                               w3_reclaim;
  logic          [ LINE_ADDR_W-1:0]   w3_line;

  logic                               w3_fire;
  logic                               w3_free;
  logic                               w2_advance;
  logic                               w2_write;
  logic                               issue_room;
  logic          [LOOKUP_SLOTS-1:0]   row_valid;  // every row, for the walker's own interlock
  logic          [LOOKUP_SLOTS-1:0][SET_W-1:0] row_set;
  logic                               w1_cancel;
  logic                               w1_drop;
  logic                               w1_kill;
  logic                               w2_cancel;
  logic                               w2_yield;
  logic                               w2_done;
  logic                               f0_hits_w1;
  logic                               f0_hits_w2;

  // A write waits while F3 writes its bank, and a reclaim also while a victim opens, because the table
  // enters one internal entry in the CAM a cycle.
  assign w3_fire    = w3_valid && !(f3_bank_write && f3_bank == bank_of(w3_set)) &&
                      !(w3_reclaim && trk.victim_open);
  assign w3_free    = !w3_valid || w3_fire;
  assign w2_advance = w2_valid && w3_free;

  // W1 cannot stall, so a read starts only if its row will find W2 free.
  assign issue_room = (!w1_valid && (!w2_valid || w3_free)) || (w1_valid && !w2_valid && !w3_valid);

  assign row_valid = {w3_valid, w2_valid, w1_valid};
  assign row_set   = {w3_set, w2_set, w1_set};

  // SCRUB CANCEL
  // A lookup that leaves F0 for the set of a scrub row in W1 or W2 cancels that row, so a lone read never
  // waits behind the scrubber. A row cancelled in W1 is not counted and stays owed. A row cancelled in W2
  // was counted in W1, so it becomes its bank's redo row, and an unclaimed row of the same bank in W1
  // is dropped with it so that a bank never owes two redo rows. Claimed rows and pass rows are never
  // cancelled and hold lookups of their sets as a W3 write does, which keeps a claim from starving.
  // A lookup held by the W3 write of its bank also cancels an unclaimed scrub row of that bank in W2,
  // whose own write would otherwise hold the lookup for a second cycle.
  // Both offered sets are compared before F0 chooses, and the late fires only enable the matches. At
  // most one of the two fires in a cycle.
  assign f0_hits_w1 = (reissue_fire && reissue_set == w1_set) || (alloc_fire && alloc_set == w1_set);
  assign f0_hits_w2 = (reissue_fire && reissue_set == w2_set) || (alloc_fire && alloc_set == w2_set);

  assign w2_yield  = w3_valid && bank_of(w3_set) == bank_of(w2_set) && f0_wait_banks[bank_of(w2_set)];
  assign w2_cancel = w2_valid && !w2_pass && !w2_claim && (f0_hits_w2 || w2_yield);
  assign w1_cancel = w1_valid && w1_scrub && !w1_claim && f0_hits_w1;
  assign w1_drop   = w2_cancel && w1_valid && w1_scrub && !w1_claim &&
                     bank_of(w1_set) == bank_of(w2_set);
  assign w1_kill   = w1_cancel || w1_drop;
  assign w2_done   = w2_advance && !w2_cancel;

  assign lock_valid = {w3_valid, w2_valid && (w2_pass || w2_claim), w1_valid && (w1_pass || w1_claim)};
  assign lock_set   = row_set;

  // ---------------------------------------------------------------------------
  // SCRUB GRID
  // ---------------------------------------------------------------------------
  logic [SCRUB_PERIOD_W-1:0]              period;
  logic [SCRUB_PERIOD_W-1:0]              timer_q;
  logic                                   tick;
  // grid state, one copy per outcome of the row in W1 (see SCRUB PROGRESS)
  logic [     OUTCOMES-1:0][NUM_BANKS-1:0][DUE_W-1:0] pending_copy_q;
  logic [     OUTCOMES-1:0][NUM_BANKS-1:0][ROW_W-1:0] row_copy_q;
  logic [     OUTCOMES-1:0][NUM_BANKS-1:0][ROW_W-1:0] row_up_copy_q;
  logic                                   counted_q;  // the copy that holds this cycle
  // grid state of the copy that holds
  logic [     NUM_BANKS-1:0][  DUE_W-1:0] pending_q;  // rows due and not read
  logic [     NUM_BANKS-1:0][ LEAD_W-1:0] lead_q;  // rows passed ahead of the slowest bank
  logic [     NUM_BANKS-1:0][  ROW_W-1:0] row_q;
  logic [     NUM_BANKS-1:0][  ROW_W-1:0] row_up_q;  // row_q + 1
  logic [         ROW_W-1:0]              rows_done_q;
  logic                                   scrub_on;

  assign period   = (walk.scrub_period < PERIOD_MIN) ? PERIOD_MIN : walk.scrub_period;
  assign scrub_on = walk.scrub_en && init_done;
  assign tick     = scrub_on && timer_q == '0;

  // The timer takes no reset, because it reloads in every cycle of the initialization that follows one.
  // Synthesis shares the decrement between the reload and the count, which put the reset input in front of
  // its carry chain.
  always_ff @(posedge clk) begin
    if (!scrub_on) begin
      timer_q <= period - 1'b1;
    end else if (tick) begin
      timer_q <= period - 1'b1;
    end else begin
      timer_q <= timer_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // PASSES: ERR WAY CLEAR AND SWEEP
  // ---------------------------------------------------------------------------
  logic                    pass_active_q;
  logic [       SET_W-1:0] pass_set_q;
  logic                    pass_clear_q;
  logic [MAX_CLUSTERS-1:0] pass_mask_q;
  logic                    pass_inflight_q;
  logic                    pass_wait_q;  // re-read only once a reclaim entry is reserved
  logic                    clear_pend_q;
  logic [MAX_CLUSTERS-1:0] swept_q;
  logic [MAX_CLUSTERS-1:0] sweep_pend;
  logic                    pass_start;
  logic                    pass_row_done;
  logic                    pass_row_again;
  logic                    pass_end;

  assign sweep_pend = walk.sweep_req & ~swept_q & ~(pass_active_q ? pass_mask_q : '0);
  assign pass_start = !pass_active_q && init_done && (clear_pend_q || sweep_pend != '0);

  // ---------------------------------------------------------------------------
  // READ CHOICE
  // ---------------------------------------------------------------------------
  // The choice is made from both copies of the grid state, and counted_q selects one at the end with
  // the fires. Selecting the copy first put the fan-out of counted_q in front of the whole choice.
  logic [  OUTCOMES-1:0][CANDIDATES-1:0][SET_W-1:0] copy_set;
  logic [  OUTCOMES-1:0][CANDIDATES-1:0]            copy_want;
  logic [  OUTCOMES-1:0][CANDIDATES-1:0]            copy_first;
  logic [  OUTCOMES-1:0][CANDIDATES-1:0]            copy_ready;
  logic [  OUTCOMES-1:0][ NUM_BANKS-1:0]            copy_in_w1;
  logic [  OUTCOMES-1:0][ NUM_BANKS-1:0]            in_w1_match_q;  // W1 row is the bank's row in the copy
  logic [CANDIDATES-1:0][     SET_W-1:0]            cand_set;  // of the copy that holds
  logic [CANDIDATES-1:0]                            cand_want;
  logic [CANDIDATES-1:0]                            cand_first;
  logic [CANDIDATES-1:0]                            cand_go;
  logic [CANDIDATES-1:0]                            pick;
  logic [CANDIDATES-1:0][  STARVE_W-1:0]            starve_q;
  logic [CANDIDATES-1:0]                            starved;
  logic [CANDIDATES-1:0]                            w1_cand;
  logic [CANDIDATES-1:0]                            w1_first;
  logic [ NUM_BANKS-1:0]                            redo_q;
  logic [ NUM_BANKS-1:0][     ROW_W-1:0]            redo_row_q;
  logic [ NUM_BANKS-1:0]                            in_w1;
  logic                                             pass_want;

  // A bank whose row is in W1 offers its next row, so a bank that owes several rows can read in
  // consecutive cycles. A redo row goes before the rows its bank owes.
  for (genvar k = 0; k < OUTCOMES; k++) begin : g_copy
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_scrub_cand
      assign copy_in_w1[k][b] = w1_valid && w1_cand[b] && !w1_redo && in_w1_match_q[k][b];
      assign copy_set[k][b]   = redo_q[b] ? {redo_row_q[b], BANK_W'(b)} :
                                {copy_in_w1[k][b] ? row_up_copy_q[k][b] : row_copy_q[k][b], BANK_W'(b)};
      assign copy_want[k][b]  = scrub_on && (redo_q[b] ||
                                pending_copy_q[k][b] != (copy_in_w1[k][b] ? DUE_W'(1) : DUE_W'(0)));
      assign copy_first[k][b] = redo_q[b] ||
                                pending_copy_q[k][b] == (copy_in_w1[k][b] ? DUE_W'(2) : DUE_W'(1));
    end
    assign copy_set[k][PASS_SLOT]   = pass_set_q;
    assign copy_want[k][PASS_SLOT]  = pass_want;
    assign copy_first[k][PASS_SLOT] = 1'b0;
  end

  assign pass_want  = pass_active_q && !pass_inflight_q && !(pass_wait_q && !trk.free_valid);
  assign in_w1      = counted_q ? copy_in_w1[COUNTED] : copy_in_w1[CANCELLED];
  assign cand_set   = counted_q ? copy_set[COUNTED] : copy_set[CANCELLED];
  assign cand_want  = counted_q ? copy_want[COUNTED] : copy_want[CANCELLED];
  assign cand_first = counted_q ? copy_first[COUNTED] : copy_first[CANCELLED];

  always_comb begin
    for (int k = 0; k < OUTCOMES; k++) begin
      for (int c = 0; c < CANDIDATES; c++) begin
        copy_ready[k][c] = copy_want[k][c] && issue_room;
        for (int s = 0; s < LOOKUP_SLOTS; s++) begin
          if (lookup_valid[s] && lookup_set[s] == copy_set[k][c]) begin
            copy_ready[k][c] = 1'b0;
          end
          if (row_valid[s] && row_set[s] == copy_set[k][c]) begin
            copy_ready[k][c] = 1'b0;
          end
        end
        if (f3_bank_write && f3_bank == bank_of(copy_set[k][c])) begin
          copy_ready[k][c] = 1'b0;
        end
        if (w3_valid && bank_of(w3_set) == bank_of(copy_set[k][c])) begin
          copy_ready[k][c] = 1'b0;
        end
      end
    end
  end

  // Rows on time go first, in bank order. Rows owed from earlier periods and the pass row then take
  // turns, so a bank that fell behind catches up without moving the others off their grid and without
  // stopping a pass. Lookups keep their banks.
  // F0 settles late in the cycle, so the choice is made in advance for each bank F0 may read and for no
  // F0 read, and the fires only select one of these at the end.
  logic                                                pass_turn_q;
  logic [OUTCOMES-1:0][NUM_BANKS-1:0][CANDIDATES-1:0] beside_pick;  // F0 reads bank k
  logic [OUTCOMES-1:0][NUM_BANKS-1:0]                 beside_valid;
  logic [OUTCOMES-1:0][NUM_BANKS-1:0][     SET_W-1:0] beside_set;
  logic [OUTCOMES-1:0][CANDIDATES-1:0]                alone_pick;  // F0 reads nothing
  logic [OUTCOMES-1:0]                                alone_valid;
  logic [OUTCOMES-1:0][     SET_W-1:0]                alone_set;
  logic [     SET_W-1:0]                              rd_set;

  function automatic logic [CANDIDATES-1:0] lowest_bit(input logic [CANDIDATES-1:0] bits);
    return bits & (~bits + 1'b1);
  endfunction

  function automatic logic [CANDIDATES-1:0] choose(input logic [CANDIDATES-1:0] go,
                                                   input logic [CANDIDATES-1:0] starve,
                                                   input logic [CANDIDATES-1:0] first,
                                                   input logic                  pass_turn);
    logic [CANDIDATES-1:0] go_starved;
    logic [CANDIDATES-1:0] go_first;
    logic [CANDIDATES-1:0] go_late;
    logic [CANDIDATES-1:0] choice;

    go_starved = go & starve;
    go_first   = go & first & ~starve;
    go_late    = go & ~first & ~starve;
    choice     = '0;
    if (go_starved != '0) begin
      choice = lowest_bit(go_starved);
    end else if (go_first != '0) begin
      choice = lowest_bit(go_first);
    end else if (go_late[PASS_SLOT] && pass_turn) begin
      choice = PASS_PICK;
    end else if (go_late != '0) begin
      choice = lowest_bit(go_late);
    end
    return choice;
  endfunction

  function automatic logic [SET_W-1:0] picked_set(input logic [CANDIDATES-1:0]            choice,
                                                  input logic [CANDIDATES-1:0][SET_W-1:0] sets);
    logic [SET_W-1:0] set;

    set = '0;
    for (int c = 0; c < CANDIDATES; c++) begin
      if (choice[c]) begin
        set = set | sets[c];
      end
    end
    return set;
  endfunction

  always_comb begin
    for (int k = 0; k < OUTCOMES; k++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int c = 0; c < CANDIDATES; c++) begin
          cand_go[c] = copy_ready[k][c] && bank_of(copy_set[k][c]) != BANK_W'(b);
        end
        beside_pick[k][b]  = choose(cand_go, starved, copy_first[k], pass_turn_q);
        beside_valid[k][b] = beside_pick[k][b] != '0;
        beside_set[k][b]   = picked_set(beside_pick[k][b], copy_set[k]);
      end
      alone_pick[k]  = choose(copy_ready[k], starved, copy_first[k], pass_turn_q);
      alone_valid[k] = alone_pick[k] != '0;
      alone_set[k]   = picked_set(alone_pick[k], copy_set[k]);
    end
  end

  // F0 reads the re-issue's bank or the allocation's, never both.
  logic [OUTCOMES-1:0][CANDIDATES-1:0] fired_pick;
  logic [OUTCOMES-1:0]                 fired_valid;
  logic [OUTCOMES-1:0][     SET_W-1:0] fired_set;

  always_comb begin
    for (int k = 0; k < OUTCOMES; k++) begin
      if (reissue_fire) begin
        fired_pick[k]  = beside_pick[k][bank_of(reissue_set)];
        fired_valid[k] = beside_valid[k][bank_of(reissue_set)];
        fired_set[k]   = beside_set[k][bank_of(reissue_set)];
      end else if (alloc_fire) begin
        fired_pick[k]  = beside_pick[k][bank_of(alloc_set)];
        fired_valid[k] = beside_valid[k][bank_of(alloc_set)];
        fired_set[k]   = beside_set[k][bank_of(alloc_set)];
      end else begin
        fired_pick[k]  = alone_pick[k];
        fired_valid[k] = alone_valid[k];
        fired_set[k]   = alone_set[k];
      end
    end
  end

  assign pick     = counted_q ? fired_pick[COUNTED] : fired_pick[CANCELLED];
  assign rd_valid = counted_q ? fired_valid[COUNTED] : fired_valid[CANCELLED];
  assign rd_set   = counted_q ? fired_set[COUNTED] : fired_set[CANCELLED];

  assign rd_row  = row_of(rd_set);
  assign rd_bank = bank_of(rd_set);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_turn_q <= 1'b0;
    end else if (w1_valid && (w1_cand & ~w1_first) != '0) begin
      pass_turn_q <= w1_cand[PASS_SLOT] ? 1'b0 : 1'b1;
    end
  end

  // The late fires reach only the read enable, the address and W1. Counters move from W1, and the
  // interlock keeps the row in W1 from being chosen again meanwhile. A row that the grid moved past
  // while its read was in W1 stays owed, so that read counts for nothing.

  // BANK CLAIM
  // Lookups of one set every four cycles, or of one bank every cycle, would starve a walk read that
  // yields to them. A read that has waited 16 cycles keeps lookups out of its bank until it goes, and so
  // does a write waiting for its bank. Each candidate keeps its own wait, because reads of other banks
  // do not help the one that waits. A cancelled read or a redo read leaves the wait running, because
  // neither moves its bank on.
  logic                                claim_q;
  logic [    BANK_W-1:0]               claim_bank_q;
  logic [    BANK_W-1:0]               starved_bank;

  always_comb begin
    starved_bank = '0;
    for (int c = CANDIDATES - 1; c >= 0; c--) begin
      starved[c] = starve_q[c] == '1;
      if (starved[c]) begin
        starved_bank = bank_of(cand_set[c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < CANDIDATES; c++) begin
      if (!rst_n || !cand_want[c] || (w1_cand[c] && !w1_kill && !w1_redo)) begin
        starve_q[c] <= '0;
      end else if (!starved[c]) begin
        starve_q[c] <= starve_q[c] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= 1'b0;
    end else begin
      claim_q <= |starved;
    end
  end

  always_ff @(posedge clk) begin
    claim_bank_q <= starved_bank;
  end

  always_comb begin
    hold_banks = '0;
    if (w3_valid) begin
      hold_banks[bank_of(w3_set)] = 1'b1;
    end
    if (claim_q) begin
      hold_banks[claim_bank_q] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // SCRUB PROGRESS
  // ---------------------------------------------------------------------------
  // A bank that owes a whole pass keeps its place on the grid. When its next row falls due, the oldest
  // row it owes becomes the newest, so no row is owed twice, and the move counts as a row passed.
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0][LEAD_W-1:0] lead_copy_q;
  logic [ OUTCOMES-1:0][    ROW_W-1:0]             rows_done_copy_q;
  logic [NUM_BANKS-1:0]                            lead_zero;
  logic [NUM_BANKS-1:0]                            pending_full;
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0]             reads;
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0]             advance;
  logic [ OUTCOMES-1:0]                            row_all;
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0][LEAD_W-1:0] lead_next;
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0][ DUE_W-1:0] pending_next;
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0][ ROW_W-1:0] row_next;
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0][ ROW_W-1:0] row_up_next;
  logic [ OUTCOMES-1:0][    ROW_W-1:0]             rows_done_next;
  logic [ OUTCOMES-1:0][NUM_BANKS-1:0]             in_w1_match;
  logic                                            counted;

  // The cancel settles late in the cycle, after the ingress pick, the allocation and the F0 fire. The
  // counters therefore register their next values for both outcomes of the row in W1, and the cancel
  // only sets counted_q, which picks the copy in the next cycle. A select at the counter inputs was
  // folded into the adders by synthesis and put the cancel before their carry chains. Every bank has
  // passed one more row when each has a lead or a row this cycle, which needs a lead that never wraps
  // (checked in the bound checker).
  assign pending_q   = counted_q ? pending_copy_q[COUNTED] : pending_copy_q[CANCELLED];
  assign lead_q      = counted_q ? lead_copy_q[COUNTED] : lead_copy_q[CANCELLED];
  assign row_q       = counted_q ? row_copy_q[COUNTED] : row_copy_q[CANCELLED];
  assign row_up_q    = counted_q ? row_up_copy_q[COUNTED] : row_up_copy_q[CANCELLED];
  assign rows_done_q = counted_q ? rows_done_copy_q[COUNTED] : rows_done_copy_q[CANCELLED];

  assign reads[CANCELLED] = '0;
  assign reads[COUNTED]   = in_w1;
  assign counted          = !w1_kill;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      lead_zero[b]    = lead_q[b] == '0;
      pending_full[b] = pending_q[b] == DUE_MAX;
    end

    for (int k = 0; k < OUTCOMES; k++) begin
      row_all[k] = 1'b1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        advance[k][b] = reads[k][b] || (tick && pending_full[b]);
        if (lead_zero[b] && !advance[k][b]) begin
          row_all[k] = 1'b0;
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (advance[k][b] && !row_all[k]) begin
          lead_next[k][b] = lead_q[b] + 1'b1;
        end else if (!advance[k][b] && row_all[k]) begin
          lead_next[k][b] = lead_q[b] - 1'b1;
        end else begin
          lead_next[k][b] = lead_q[b];
        end

        if (!scrub_on) begin
          pending_next[k][b] = '0;
        end else if (tick && !reads[k][b] && !pending_full[b]) begin
          pending_next[k][b] = pending_q[b] + 1'b1;
        end else if (!tick && reads[k][b]) begin
          pending_next[k][b] = pending_q[b] - 1'b1;
        end else begin
          pending_next[k][b] = pending_q[b];
        end

        row_next[k][b]    = advance[k][b] ? row_up_q[b] : row_q[b];
        row_up_next[k][b] = advance[k][b] ? row_up_q[b] + 1'b1 : row_up_q[b];

        // A row read now is row_up_q if the bank's row is in W1 and row_q if not, and it is the row of
        // the copy in the next cycle exactly when the copy moves on in the same case.
        in_w1_match[k][b] = in_w1[b] == advance[k][b];
      end
      rows_done_next[k] = row_all[k] ? rows_done_q + 1'b1 : rows_done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_copy_q   <= '0;
      lead_copy_q      <= '0;
      row_copy_q       <= '0;
      row_up_copy_q    <= {(OUTCOMES * NUM_BANKS){ROW_W'(1)}};
      rows_done_copy_q <= '0;
      in_w1_match_q    <= '0;
      counted_q        <= 1'b1;
      walk.scrub_row   <= 1'b0;
      walk.scrub_pass  <= 1'b0;
    end else begin
      pending_copy_q   <= pending_next;
      lead_copy_q      <= lead_next;
      row_copy_q       <= row_next;
      row_up_copy_q    <= row_up_next;
      rows_done_copy_q <= rows_done_next;
      in_w1_match_q    <= in_w1_match;
      counted_q        <= counted;
      walk.scrub_row   <= counted ? row_all[COUNTED] : row_all[CANCELLED];
      walk.scrub_pass  <= (counted ? row_all[COUNTED] : row_all[CANCELLED]) &&
                          rows_done_q == ROW_W'(ROWS - 1);
    end
  end

  // ---------------------------------------------------------------------------
  // W1: SRAM READ
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
    end else begin
      w1_valid <= rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_valid) begin
      w1_set <= {rd_row, rd_bank};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_cand  <= '0;
      w1_first <= '0;
      w1_claim <= 1'b0;
      w1_redo  <= 1'b0;
    end else begin
      w1_cand  <= pick;
      w1_first <= cand_first;
      w1_claim <= (pick & starved) != '0;
      w1_redo  <= (pick[NUM_BANKS-1:0] & redo_q) != '0;
    end
  end

  // REDO ROWS
  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!rst_n || !scrub_on) begin
        redo_q[b] <= 1'b0;
      end else if (w2_cancel && bank_of(w2_set) == BANK_W'(b)) begin
        redo_q[b] <= 1'b1;
      end else if (w1_valid && w1_redo && !w1_kill && bank_of(w1_set) == BANK_W'(b)) begin
        redo_q[b] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (w2_cancel && bank_of(w2_set) == BANK_W'(b)) begin
        redo_row_q[b] <= row_of(w2_set);
      end
    end
  end

  assign w1_pass  = w1_cand[PASS_SLOT];
  assign w1_scrub = w1_cand[NUM_BANKS-1:0] != '0;

  assign trk.set_valid = w1_valid;
  assign trk.set       = w1_set;

  // ---------------------------------------------------------------------------
  // W2: DECODE AND DECISION
  // ---------------------------------------------------------------------------
  // macro outputs registered before the decoder, as in F2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w2_valid <= 1'b0;
    end else if (w1_valid && !w1_kill) begin
      w2_valid <= 1'b1;
    end else if (w2_advance || w2_cancel) begin
      w2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w1_valid) begin
      w2_set   <= w1_set;
      w2_pass  <= w1_pass;
      w2_claim <= w1_claim;
      w2_row   <= bank_entry_rd[bank_of(w1_set)];
      w2_plru  <= bank_plru_rd[bank_of(w1_set)];
      w2_busy  <= trk.busy_ways;
    end
  end

  filter_entry_t [    NUM_WAYS-1:0] w2_entry;
  logic          [    NUM_WAYS-1:0] w2_ce;
  logic          [    NUM_WAYS-1:0] w2_ue;
  logic                             w2_plru_bad;
  logic                             w2_clear;
  logic          [MAX_CLUSTERS-1:0] w2_mask;
  logic          [    NUM_WAYS-1:0] way_write;
  filter_entry_t [    NUM_WAYS-1:0] way_entry;
  logic          [    NUM_WAYS-1:0] held_u;  // U lines of swept clusters
  logic          [       WAY_W-1:0] reclaim_way;
  logic                             reclaim_go;
  logic                             inj_hit;

  eh_filter_decode u_decode (
      .row  (w2_row),
      .entry(w2_entry),
      .ce   (w2_ce),
      .ue   (w2_ue)
  );

  assign w2_plru_bad = ^w2_plru;
  assign w2_clear    = w2_pass && pass_clear_q;
  assign w2_mask     = w2_pass ? pass_mask_q : '0;

  // WAY ACTIONS
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      filter_entry_t e;
      logic          valid;
      logic          swept;

      e        = w2_entry[w];
      valid    = !w2_ue[w] && (e.state == FST_S || e.state == FST_U);
      swept    = valid && (e.presence & w2_mask) != '0;
      held_u[w] = swept && e.state == FST_U;

      way_write[w] = w2_ce[w] || w2_ue[w];
      way_entry[w] = w2_ue[w] ? ERR_ENTRY : e;
      if (w2_clear && (w2_ue[w] || e.state == FST_ERR)) begin
        way_write[w] = 1'b1;
        way_entry[w] = '0;
      end else if (swept && e.state == FST_S) begin
        way_write[w]          = 1'b1;
        way_entry[w].presence = e.presence & ~w2_mask;
        if ((e.presence & ~w2_mask) == '0) begin
          way_entry[w] = '0;
        end
      end
    end
  end

  // RECLAIM
  // One reclaim per read. A set with more U lines of swept clusters, a busy one or no reserved entry is
  // read again later. A reclaim still waiting in W3 holds the reservation.
  assign reclaim_way = lowest_way(held_u);
  assign reclaim_go = held_u != '0 && !w2_busy[reclaim_way] && trk.free_valid &&
                      !(w3_valid && w3_reclaim);
  assign pass_row_again = held_u != '0 && !(reclaim_go && $onehot(held_u));

  // INJECTION
  // A lookup in F2 goes first for an injection into any set.
  logic [NUM_WAYS-1:0] write_mask;

  always_comb begin
    write_mask = way_write;
    if (reclaim_go) begin
      write_mask[reclaim_way] = 1'b1;
    end
  end

  assign inj_hit  = inj_open && write_mask != '0 &&
                    (inj_any_set ? !f2_valid : inj_set == w2_set);
  assign inj_take = w2_done && inj_hit;
  assign w2_write = write_mask != '0 || w2_plru_bad;

  // ---------------------------------------------------------------------------
  // W3: WRITE-BACK
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w3_valid <= 1'b0;
    end else if (w2_done) begin
      w3_valid <= w2_write;
    end else if (w3_fire) begin
      w3_valid <= 1'b0;
    end
  end

  // The stage loads on w2_advance, which is early, and only w3_valid waits for the cancel. The contents
  // of an empty W3 are never used.
  always_ff @(posedge clk) begin
    if (w2_advance) begin
      w3_set         <= w2_set;
      w3_entry_write <= write_mask != '0;
      w3_plru_write  <= w2_plru_bad;
      w3_way_write   <= write_mask;
      w3_inject      <= inj_hit;
      w3_inj_way     <= inj_way;
      w3_flip        <= inj_flip;
      w3_reclaim     <= reclaim_go;
      w3_line        <= {w2_entry[reclaim_way].tag, w2_set};
      for (int w = 0; w < NUM_WAYS; w++) begin
        w3_way_entry[w] <= (reclaim_go && reclaim_way == WAY_W'(w)) ? '0 : way_entry[w];
      end
      if (inj_hit) begin
        w3_way_write[inj_way] <= 1'b1;
      end
    end
  end

  // check bits in W3, as in F3
  eh_filter_row_enc u_row_enc (
      .entry    (w3_way_entry),
      .way_write(w3_way_write),
      .inject   (w3_inject),
      .inj_way  (w3_inj_way),
      .flip     (w3_flip),
      .data     (wr_data),
      .mask     (wr_mask)
  );

  assign wr_entry_en = w3_fire && w3_entry_write;
  assign wr_plru_en  = w3_fire && w3_plru_write;
  assign wr_bank     = bank_of(w3_set);
  assign wr_row      = row_of(w3_set);
  assign inj_written = w3_fire && w3_inject;

  assign trk.open    = w3_fire && w3_reclaim;
  assign trk.line    = w3_line;

  // ---------------------------------------------------------------------------
  // PASS PROGRESS
  // ---------------------------------------------------------------------------
  assign pass_row_done = w2_advance && w2_pass && !pass_row_again;
  assign pass_end      = pass_row_done && pass_set_q == SET_W'(NUM_SETS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_active_q   <= 1'b0;
      pass_set_q      <= '0;
      pass_clear_q    <= 1'b0;
      pass_mask_q     <= '0;
      pass_inflight_q <= 1'b0;
      pass_wait_q     <= 1'b0;
      clear_pend_q    <= 1'b0;
      swept_q         <= '0;
      walk.sweep_done <= '0;
      trk.clear_end   <= 1'b0;
    end else begin
      if (walk.clear_start) begin
        clear_pend_q <= 1'b1;
      end else if (pass_start) begin
        clear_pend_q <= 1'b0;
      end

      if (pass_start) begin
        pass_active_q   <= 1'b1;
        pass_set_q      <= '0;
        pass_clear_q    <= clear_pend_q;
        pass_mask_q     <= sweep_pend;
        pass_inflight_q <= 1'b0;
        pass_wait_q     <= 1'b0;
      end else begin
        if (w1_valid && w1_pass) begin
          pass_inflight_q <= 1'b1;
        end else if (w2_advance && w2_pass) begin
          pass_inflight_q <= 1'b0;
        end

        if (w2_advance && w2_pass) begin
          pass_wait_q <= pass_row_again && (reclaim_go || !trk.free_valid || (w3_valid && w3_reclaim));
        end

        if (pass_end) begin
          pass_active_q <= 1'b0;
          pass_clear_q  <= 1'b0;
          pass_mask_q   <= '0;
        end else if (pass_row_done) begin
          pass_set_q <= pass_set_q + 1'b1;
        end
      end

      swept_q         <= (swept_q | (pass_end ? pass_mask_q : '0)) & walk.sweep_req;
      walk.sweep_done <= pass_end ? pass_mask_q : '0;
      trk.clear_end   <= pass_end && pass_clear_q;
    end
  end

  assign trk.sweeping    = (pass_active_q && pass_mask_q != '0) || (w3_valid && w3_reclaim);
  assign walk.sweep_busy = (pass_active_q && pass_mask_q != '0) || sweep_pend != '0;
  assign walk.clear_busy = clear_pend_q || (pass_active_q && pass_clear_q);
  assign walk.clear_pass = pass_active_q && pass_clear_q;
  assign walk.err_parked = trk.err_parked;

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  eh_filter_err_report u_err_report (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (w2_done),
      .set       (w2_set),
      .ce        (w2_ce),
      .ue        (w2_ue),
      .plru_bad  (w2_plru_bad),
      .ce_event  (err.scrub_ce),
      .ce_set    (err.scrub_ce_set),
      .ce_way    (err.scrub_ce_way),
      .ue_event  (err.scrub_ue),
      .ue_set    (err.scrub_ue_set),
      .ue_way    (err.scrub_ue_way),
      .plru_event(err.scrub_plru_err),
      .plru_set  (err.scrub_plru_err_set)
  );

endmodule
