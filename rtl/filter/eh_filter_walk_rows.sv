// Walk row pipeline: clear and sweep passes, and the read, decode and write-back of every walk row.
module eh_filter_walk_rows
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
          eh_walk_pick_if.rows  pick_if,

    // LOOKUPS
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
    output logic [LOOKUP_SLOTS-1:0][SET_W-1:0] lock_set
);

  // ---------------------------------------------------------------------------
  // PIPELINE REGISTERS
  // ---------------------------------------------------------------------------
  logic                               w1_valid;
  logic          [       SET_W-1:0]   w1_set;
  logic                               w1_pass;
  logic                               w1_scrub;
  logic                               w1_claim;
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
  // was counted in W1, so it becomes its bank's redo row, and a row of the same bank in W1 that was not
  // forced is dropped with it so that a bank never owes two redo rows. Forced rows and pass rows are
  // never cancelled and hold lookups of their sets as a W3 write does, which keeps a forced row from
  // starving. A lookup held by the W3 write of its bank also cancels a scrub row of that bank in W2 that
  // was not forced, whose own write would otherwise hold the lookup for a second cycle.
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

  assign w1_pass  = pick_if.w1_pass;
  assign w1_scrub = pick_if.w1_scrub;
  assign w1_claim = pick_if.w1_claim;

  assign lock_valid = {w3_valid, w2_valid && (w2_pass || w2_claim), w1_valid && (w1_pass || w1_claim)};
  assign lock_set   = row_set;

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
  logic                    pass_want;

  assign sweep_pend = walk.sweep_req & ~swept_q & ~(pass_active_q ? pass_mask_q : '0);
  assign pass_start = !pass_active_q && init_done && (clear_pend_q || sweep_pend != '0);

  // A pass row waits for init_done, as a scrub row does. Until the synchronous reset has taken effect the
  // pass flags hold their power-up values, and a read then would meet the initialization writes.
  assign pass_want = init_done && pass_active_q && !pass_inflight_q && !(pass_wait_q && !trk.free_valid);

  // ---------------------------------------------------------------------------
  // W1: SRAM READ
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_valid <= 1'b0;
    end else begin
      w1_valid <= pick_if.rd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_if.rd_valid) begin
      w1_set <= pick_if.rd_set;
    end
  end

  // ---------------------------------------------------------------------------
  // TO THE SCHEDULER
  // ---------------------------------------------------------------------------
  assign pick_if.w1_valid   = w1_valid;
  assign pick_if.w1_set     = w1_set;
  assign pick_if.w1_kill    = w1_kill;
  assign pick_if.w2_cancel  = w2_cancel;
  assign pick_if.w2_set     = w2_set;
  assign pick_if.w3_valid   = w3_valid;
  assign pick_if.w3_set     = w3_set;
  assign pick_if.issue_room = issue_room;
  assign pick_if.row_valid  = row_valid;
  assign pick_if.row_set    = row_set;
  assign pick_if.pass_want  = pass_want;
  assign pick_if.pass_set   = pass_set_q;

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
