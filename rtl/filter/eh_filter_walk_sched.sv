// Scrub scheduling of the filter walker: grid, owed and redo rows, wait counters and the read choice.
module eh_filter_walk_sched
  import eh_pkg::*;
  import eh_filter_pkg::*;
#(
    parameter int unsigned LOOKUP_SLOTS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

          eh_walk_if.filter       walk,
          eh_walk_pick_if.sched   pick_if,

    // LOOKUPS
    input logic [LOOKUP_SLOTS-1:0]            lookup_valid,  // F1 to F3
    input logic [LOOKUP_SLOTS-1:0][SET_W-1:0] lookup_set,
    input logic                               f3_bank_write,
    input logic [      BANK_W-1:0]            f3_bank,
    input logic                               reissue_fire,  // late
    input logic [       SET_W-1:0]            reissue_set,
    input logic                               alloc_fire,    // late
    input logic [       SET_W-1:0]            alloc_set,

    output logic [NUM_BANKS-1:0] hold_banks  // kept from lookups, from registered state
);

  localparam int unsigned CANDIDATES = NUM_BANKS + 1;  // a scrub row per bank, then the pass
  localparam int unsigned PASS_SLOT = NUM_BANKS;
  localparam logic [CANDIDATES-1:0] PASS_PICK = CANDIDATES'(1) << PASS_SLOT;
  localparam int unsigned DUE_W = ROW_W + 1;  // up to a whole pass of one bank
  localparam logic [DUE_W-1:0] DUE_MAX = DUE_W'(ROWS);
  localparam int unsigned LEAD_W = DUE_W + 1;
  localparam logic [SCRUB_PERIOD_W-1:0] PERIOD_MIN = SCRUB_PERIOD_W'(8);
  localparam int unsigned STARVE_W = 4;  // wait of a clear or sweep row before it is forced
  localparam logic [DUE_W-1:0] LATE_ROWS = DUE_W'(32);  // owed after a scrub row before it is forced
  localparam int unsigned OUTCOMES = 2;  // of the row in W1: cancelled, or counted
  localparam int unsigned CANCELLED = 0;
  localparam int unsigned COUNTED = 1;

  // ---------------------------------------------------------------------------
  // ROW PIPELINE
  // ---------------------------------------------------------------------------
  logic                               w1_valid;
  logic          [       SET_W-1:0]   w1_set;
  logic                               w1_kill;
  logic                               w1_claim;  // forced read
  logic                               w1_redo;
  logic                               w2_cancel;
  logic          [       SET_W-1:0]   w2_set;
  logic                               w3_valid;
  logic          [       SET_W-1:0]   w3_set;
  logic                               issue_room;
  logic          [LOOKUP_SLOTS-1:0]   row_valid;
  logic          [LOOKUP_SLOTS-1:0][SET_W-1:0] row_set;
  logic                               pass_want;
  logic          [       SET_W-1:0]   pass_set_q;

  assign w1_valid   = pick_if.w1_valid;
  assign w1_set     = pick_if.w1_set;
  assign w1_kill    = pick_if.w1_kill;
  assign w2_cancel  = pick_if.w2_cancel;
  assign w2_set     = pick_if.w2_set;
  assign w3_valid   = pick_if.w3_valid;
  assign w3_set     = pick_if.w3_set;
  assign issue_room = pick_if.issue_room;
  assign row_valid  = pick_if.row_valid;
  assign row_set    = pick_if.row_set;
  assign pass_want  = pick_if.pass_want;
  assign pass_set_q = pick_if.pass_set;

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
  logic [CANDIDATES-1:0]                            cand_want;
  logic [CANDIDATES-1:0]                            cand_first;
  logic [CANDIDATES-1:0]                            cand_go;
  logic [CANDIDATES-1:0]                            pick;
  logic [  OUTCOMES-1:0][CANDIDATES-1:0]            copy_forced;
  logic [CANDIDATES-1:0]                            w1_cand;
  logic [CANDIDATES-1:0]                            w1_first;
  logic [ NUM_BANKS-1:0]                            redo_q;
  logic [ NUM_BANKS-1:0][     ROW_W-1:0]            redo_row_q;
  logic [ NUM_BANKS-1:0]                            in_w1;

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

  assign in_w1      = counted_q ? copy_in_w1[COUNTED] : copy_in_w1[CANCELLED];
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
  logic                                               rd_valid;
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
        beside_pick[k][b]  = choose(cand_go, copy_forced[k], copy_first[k], pass_turn_q);
        beside_valid[k][b] = beside_pick[k][b] != '0;
        beside_set[k][b]   = picked_set(beside_pick[k][b], copy_set[k]);
      end
      alone_pick[k]  = choose(copy_ready[k], copy_forced[k], copy_first[k], pass_turn_q);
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

  // FORCED ROWS
  // A scrub row that yields to lookups could wait for ever under lookups of its bank in every cycle. It
  // is forced once its bank owes LATE_ROWS more rows that fell due after it, so at most LATE_ROWS + 1
  // periods late, and a clear or sweep row once it has waited 16 cycles. A forced row keeps lookups out
  // of its bank only in the cycle in which it is read, so each costs one lookup slot.
  // The claim is taken from registered state alone, the same checks that make the row ready, so F0 never
  // loses its bank to a read that then cannot go.
  logic [  STARVE_W-1:0] pass_starve_q;
  logic [OUTCOMES-1:0][CANDIDATES-1:0] claim_pick;
  logic [CANDIDATES-1:0] claim;
  logic                  claim_valid;

  for (genvar k = 0; k < OUTCOMES; k++) begin : g_forced
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_scrub_forced
      assign copy_forced[k][b] = copy_want[k][b] &&
                                 pending_copy_q[k][b] > LATE_ROWS + DUE_W'(copy_in_w1[k][b]);
    end
    assign copy_forced[k][PASS_SLOT] = copy_want[k][PASS_SLOT] && pass_starve_q == '1;
    assign claim_pick[k]             = lowest_bit(copy_ready[k] & copy_forced[k]);
  end

  assign claim       = counted_q ? claim_pick[COUNTED] : claim_pick[CANCELLED];
  assign claim_valid = claim != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !cand_want[PASS_SLOT] || (w1_cand[PASS_SLOT] && !w1_kill)) begin
      pass_starve_q <= '0;
    end else if (pass_starve_q != '1) begin
      pass_starve_q <= pass_starve_q + 1'b1;
    end
  end

  // A write waiting for its bank holds it too, so that F3 drains from it. A scrub candidate's bank is
  // its index, which keeps the set multiplexer off this path into F0.
  always_comb begin
    hold_banks = claim[NUM_BANKS-1:0];
    if (claim[PASS_SLOT]) begin
      hold_banks[bank_of(pass_set_q)] = 1'b1;
    end
    if (w3_valid) begin
      hold_banks[bank_of(w3_set)] = 1'b1;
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
  // W1: CHOSEN ROW
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_cand  <= '0;
      w1_first <= '0;
      w1_claim <= 1'b0;
      w1_redo  <= 1'b0;
    end else begin
      w1_cand  <= pick;
      w1_first <= cand_first;
      w1_claim <= claim_valid;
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

  assign pick_if.rd_valid = rd_valid;
  assign pick_if.rd_set   = rd_set;
  assign pick_if.w1_pass  = w1_cand[PASS_SLOT];
  assign pick_if.w1_scrub = w1_cand[NUM_BANKS-1:0] != '0;
  assign pick_if.w1_claim = w1_claim;

endmodule
