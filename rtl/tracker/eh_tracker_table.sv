// Tracker table with the line CAM, same-line chains, busy ways, parked lookups and reclaims.
module eh_tracker_table
  import eh_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          eh_alloc_if.tracker   alloc,
          eh_reissue_if.tracker reissue,
          eh_busy_if.tracker    busy,
          eh_trk_ctl_if.tracker ctl,
          eh_walk_trk_if.tracker walk
);

  localparam int unsigned SLOT_W = TRK_W + 1;
  localparam int unsigned RECLAIM_TRK = 2;  // most internal entries reclaims may hold

  // ---------------------------------------------------------------------------
  // ENTRY STATE
  // ---------------------------------------------------------------------------
  trk_req_t [NUM_TRK-1:0] entry_q;
  logic [NUM_TRK-1:0] open_q;
  logic [NUM_TRK-1:0] waiting_q;  // behind another entry of its line
  logic [NUM_TRK-1:0] internal_q;  // victim or reclaim
  logic [NUM_TRK-1:0] holds_q;  // holds way_q of its set busy
  logic [NUM_TRK-1:0][WAY_W-1:0] way_q;
  logic [NUM_TRK-1:0] parked_q;
  logic [NUM_TRK-1:0] ready_q;  // queued for re-issue
  logic [NUM_TRK-1:0] succ_valid_q;
  logic [NUM_TRK-1:0][TRK_W-1:0] succ_q;
  logic [NUM_TRK-1:0] watch_q;  // a parked lookup waits for this entry to close
  logic [NUM_TRK-1:0] reclaim_q;
  logic [NUM_TRK-1:0] err_park_q;  // parked on a set whose free ways are all ERR

  logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] entry_line;

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_line
    assign entry_line[i] = line_of(entry_q[i].addr);
  end

  // ---------------------------------------------------------------------------
  // CLOSES AND CHAIN RELEASE
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0] live;  // open and not closing this cycle
  logic [NUM_TRK-1:0] released;  // predecessor closes this cycle
  logic [NUM_TRK-1:0] head_next;  // first of its chain after this cycle

  assign live = open_q & ~ctl.close;

  always_comb begin
    released = '0;
    for (int j = 0; j < NUM_TRK; j++) begin
      if (ctl.close[j] && succ_valid_q[j]) begin
        released[succ_q[j]] = 1'b1;
      end
    end
  end

  assign head_next = live & (~waiting_q | released);

  // ---------------------------------------------------------------------------
  // VICTIM REGISTER
  // ---------------------------------------------------------------------------
  // A victim decided in F2 is opened and entered in the CAM one cycle later, in F3, to keep the F2
  // decision off the CAM, the free search and the counters. The set interlock keeps every lookup and
  // allocation of the victim's set out of F0 in both cycles.
  logic                   victim_valid_q;
  logic [      TRK_W-1:0] victim_trk_q;
  logic [LINE_ADDR_W-1:0] victim_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_valid_q <= 1'b0;
      victim_trk_q   <= '0;
      victim_line_q  <= '0;
    end else begin
      victim_valid_q <= ctl.victim_valid;
      victim_trk_q   <= ctl.int_free_trk;
      victim_line_q  <= ctl.victim_line;
    end
  end

  assign walk.victim_open = victim_valid_q;

  // ---------------------------------------------------------------------------
  // RECLAIM RESERVATION
  // ---------------------------------------------------------------------------
  // While a sweep runs, one internal entry is kept reserved for its next reclaim. It is taken like a
  // victim's entry, in a cycle without a victim, and counted as internal from then on. The walker opens
  // it in the cycle it writes the reclaimed set, so the set interlock keeps allocations of the line out.
  logic               rsv_valid_q;
  logic [  TRK_W-1:0] rsv_trk_q;
  logic               rsv_take;
  logic               rsv_drop;
  logic [SLOT_W-1:0]  reclaim_count_q;  // open reclaims and the reservation
  logic [SLOT_W-1:0]  reclaim_closes;

  assign rsv_take = walk.sweeping && !rsv_valid_q && !ctl.victim_valid && ctl.int_free_valid &&
                    reclaim_count_q < SLOT_W'(RECLAIM_TRK);
  assign rsv_drop = rsv_valid_q && !walk.sweeping && !walk.open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_valid_q <= 1'b0;
      rsv_trk_q   <= '0;
    end else if (rsv_take) begin
      rsv_valid_q <= 1'b1;
      rsv_trk_q   <= ctl.int_free_trk;
    end else if (walk.open || rsv_drop) begin
      rsv_valid_q <= 1'b0;
    end
  end

  assign walk.free_valid = rsv_valid_q;

  // INTERNAL OPEN
  // A victim and a reclaim never open in one cycle, because the walker holds a reclaim back meanwhile.
  logic                   int_valid;
  logic [      TRK_W-1:0] int_trk;
  logic [LINE_ADDR_W-1:0] int_line;

  assign int_valid = victim_valid_q || walk.open;
  assign int_trk   = victim_valid_q ? victim_trk_q : rsv_trk_q;
  assign int_line  = victim_valid_q ? victim_line_q : walk.line;

  assign ctl.reclaim_valid = walk.open;
  assign ctl.reclaim_trk   = rsv_trk_q;
  assign ctl.reclaim_line  = walk.line;

  // ---------------------------------------------------------------------------
  // LINE CAM
  // ---------------------------------------------------------------------------
  logic [LINE_ADDR_W-1:0] alloc_line;
  logic [    NUM_TRK-1:0] alloc_tail;
  logic [    NUM_TRK-1:0] victim_head;
  logic                   alloc_wait;

  assign alloc_line = line_of(alloc.req.addr);

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_cam
    assign alloc_tail[i]  = live[i] && !succ_valid_q[i] && (entry_line[i] == alloc_line);
    assign victim_head[i] = int_valid && head_next[i] && (entry_line[i] == int_line);
  end

  assign alloc_wait = |alloc_tail;

  // ---------------------------------------------------------------------------
  // OPENS
  // ---------------------------------------------------------------------------
  logic     [NUM_TRK-1:0] alloc_open;
  logic     [NUM_TRK-1:0] victim_open;  // victim or reclaim
  logic                   victim_succ_valid;
  logic     [  TRK_W-1:0] victim_succ;
  trk_req_t               victim_req;

  always_comb begin
    alloc_open            = '0;
    victim_open           = '0;
    alloc_open[alloc.trk] = alloc.fire;
    victim_open[int_trk]  = int_valid;
  end

  // the victim goes ahead of an existing chain of its line
  always_comb begin
    victim_succ_valid = 1'b0;
    victim_succ       = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (victim_head[i]) begin
        victim_succ_valid = 1'b1;
        victim_succ       = TRK_W'(i);
      end
    end
  end

  always_comb begin
    victim_req      = '0;
    victim_req.op   = victim_valid_q ? TOP_VICTIM : TOP_RECLAIM;
    victim_req.addr = {int_line, OFFSET_W'(0)};
  end

  // ---------------------------------------------------------------------------
  // PARKING
  // ---------------------------------------------------------------------------
  // A lookup parked while int_free_valid was low waits for an internal entry, any other parked lookup
  // waits for a busy way of its set.
  logic [NUM_TRK-1:0] park_sel;
  logic [NUM_TRK-1:0] decided_sel;
  logic [NUM_TRK-1:0] holders_q;  // entries holding a busy way of the set now in F2
  logic               close_watched;
  logic               close_holder;
  logic               way_park;
  logic               release_parked;

  always_comb begin
    park_sel                     = '0;
    decided_sel                  = '0;
    park_sel[ctl.park_trk]       = ctl.park_valid;
    decided_sel[ctl.decided_trk] = ctl.decided_valid;
  end

  // A lookup parked on an all-ERR set waits for a busy way or the end of an ERR clear pass, never for an
  // internal entry.
  assign way_park = ctl.park_valid && (ctl.int_free_valid || ctl.park_err);

  // Any close of a watched holder releases every lookup parked on busy ways. A lookup of another set
  // finds its ways still busy and parks again, which costs an F0 slot but saves a set compare per pair
  // of entries. Both closes are reduced before the late park decision selects them.
  assign close_watched = |(ctl.close & watch_q);
  assign close_holder  = |(ctl.close & holders_q);
  assign release_parked = close_watched || (way_park && close_holder);

  // WAKE FOR AN INTERNAL ENTRY
  // One lookup is woken for each internal close. A woken lookup that reaches F2 and takes no internal
  // entry hands the wake on, else a free internal entry could be left with lookups still parked for it.
  logic [NUM_TRK-1:0] park_int_q;  // parked for want of an internal entry
  logic [NUM_TRK-1:0] woken_q;  // woken for an internal entry, not looked up yet
  logic               f2_valid_q;
  logic [  TRK_W-1:0] f2_trk_q;
  logic               int_used;
  logic               wake_passed;
  logic               wake_event_q;
  logic [  TRK_W-1:0] wake_last_q;
  logic [  TRK_W-1:0] wake_trk;
  logic               wake_valid;
  logic [NUM_TRK-1:0] wake_sel;

  assign int_used = ctl.victim_valid || (ctl.park_valid && !ctl.park_err && !ctl.int_free_valid);
  assign wake_passed = (f2_valid_q && woken_q[f2_trk_q] && !int_used) ||
      |(victim_head & (woken_q | wake_sel));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_event_q <= 1'b0;
    end else begin
      wake_event_q <= |(ctl.close & open_q & internal_q) || wake_passed || rsv_drop;
    end
  end

  // round robin over the lookups parked for an internal entry
  always_comb begin
    logic [TRK_W-1:0] lowest;
    logic             above_valid;

    lowest      = '0;
    wake_trk    = '0;
    above_valid = 1'b0;
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (park_int_q[i]) begin
        lowest = TRK_W'(i);
      end
      if (park_int_q[i] && (TRK_W'(i) > wake_last_q)) begin
        wake_trk    = TRK_W'(i);
        above_valid = 1'b1;
      end
    end
    if (!above_valid) begin
      wake_trk = lowest;
    end
  end

  assign wake_valid = wake_event_q && |park_int_q;

  always_comb begin
    wake_sel           = '0;
    wake_sel[wake_trk] = wake_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_last_q <= TRK_W'(NUM_TRK - 1);
    end else if (wake_valid) begin
      wake_last_q <= wake_trk;
    end
  end

  // ---------------------------------------------------------------------------
  // RE-ISSUE
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0] reissue_take;

  eh_trk_reissue_arb u_reissue_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .ready(ready_q),
      .take (reissue.ready),
      .valid(reissue.valid),
      .trk  (reissue.trk)
  );

  assign reissue.req = entry_q[reissue.trk];

  always_comb begin
    reissue_take = '0;
    reissue_take[reissue.trk] = reissue.valid && reissue.ready;
  end

  // LOOKUP IN F1 AND F2
  // An entry released while its lookup is in F1 reaches F2 with waiting low and proceeds there, so it
  // must not be queued for re-issue as well.
  logic               f1_valid_q;
  logic [  TRK_W-1:0] f1_trk_q;
  logic [NUM_TRK-1:0] in_f1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_trk_q   <= '0;
      f2_valid_q <= 1'b0;
      f2_trk_q   <= '0;
    end else begin
      f1_valid_q <= alloc.fire || (reissue.valid && reissue.ready);
      f1_trk_q   <= (reissue.valid && reissue.ready) ? reissue.trk : alloc.trk;
      f2_valid_q <= f1_valid_q;
      f2_trk_q   <= f1_trk_q;
    end
  end

  always_comb begin
    in_f1 = '0;
    in_f1[f1_trk_q] = f1_valid_q;
  end

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  // The flags of an entry that neither opens nor closes are formed first, and the late fire and close
  // select between them and the open values last.
  typedef struct packed {
    logic waiting;
    logic parked;
    logic park_int;
    logic woken;
    logic ready;
    logic err_park;
    logic watch;
  } entry_bits_t;

  entry_bits_t [NUM_TRK-1:0] step;
  logic        [NUM_TRK-1:0] entry_event;  // opens or closes this cycle

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      step[i] = '{waiting_q[i], parked_q[i], park_int_q[i], woken_q[i], ready_q[i], err_park_q[i],
                  watch_q[i]};

      if (release_parked) begin
        step[i].watch = 1'b0;
      end else if (way_park && holders_q[i]) begin
        step[i].watch = 1'b1;
      end

      if (f2_valid_q && f2_trk_q == TRK_W'(i)) begin
        step[i].woken = 1'b0;
      end

      // a victim of this line puts the chain head back to waiting, even one released just now
      if (victim_head[i]) begin
        step[i].waiting  = 1'b1;
        step[i].parked   = 1'b0;
        step[i].park_int = 1'b0;
        step[i].woken    = 1'b0;
        step[i].ready    = 1'b0;
        step[i].err_park = 1'b0;
      end else if (released[i]) begin
        step[i].waiting = 1'b0;
        step[i].ready   = !in_f1[i];
      end else if (ctl.relook[i]) begin
        step[i].ready = 1'b1;
      end else if ((parked_q[i] || (park_sel[i] && way_park)) &&
                   (release_parked || (walk.clear_end && (err_park_q[i] || (park_sel[i] && ctl.park_err))))) begin
        step[i].parked   = 1'b0;
        step[i].ready    = 1'b1;
        step[i].err_park = 1'b0;
      end else if (park_sel[i]) begin
        step[i].parked   = way_park;
        step[i].park_int = !way_park;
        step[i].err_park = ctl.park_err;
      end else if (wake_sel[i]) begin
        step[i].park_int = 1'b0;
        step[i].woken    = 1'b1;
        step[i].ready    = 1'b1;
      end else if (reissue_take[i]) begin
        step[i].ready = 1'b0;
      end
    end
  end

  assign entry_event = alloc_open | victim_open | ctl.close;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= '0;
      waiting_q    <= '0;
      internal_q   <= '0;
      holds_q      <= '0;
      parked_q     <= '0;
      park_int_q   <= '0;
      woken_q      <= '0;
      ready_q      <= '0;
      succ_valid_q <= '0;
      watch_q      <= '0;
      reclaim_q    <= '0;
      err_park_q   <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (entry_event[i]) begin
          open_q[i]       <= !ctl.close[i];
          waiting_q[i]    <= alloc_open[i] && alloc_wait;
          internal_q[i]   <= victim_open[i];
          holds_q[i]      <= 1'b0;
          parked_q[i]     <= 1'b0;
          park_int_q[i]   <= 1'b0;
          woken_q[i]      <= 1'b0;
          ready_q[i]      <= 1'b0;
          succ_valid_q[i] <= victim_open[i] && victim_succ_valid;
          watch_q[i]      <= 1'b0;
          reclaim_q[i]    <= victim_open[i] && !victim_valid_q;
          err_park_q[i]   <= 1'b0;
        end else begin
          succ_valid_q[i] <= succ_valid_q[i] || (alloc.fire && alloc_tail[i]);
          holds_q[i]      <= holds_q[i] || decided_sel[i];
          waiting_q[i]    <= step[i].waiting;
          parked_q[i]     <= step[i].parked;
          park_int_q[i]   <= step[i].park_int;
          woken_q[i]      <= step[i].woken;
          ready_q[i]      <= step[i].ready;
          err_park_q[i]   <= step[i].err_park;
          watch_q[i]      <= step[i].watch;
        end
      end
    end
  end

  // ENTRY PAYLOAD
  // The offer is written into the free entry at alloc.trk on alloc.valid, not on alloc.fire, and a tail
  // takes alloc.trk as its successor whether or not the offer fires. Both entries are unused until the
  // open or the successor bit, so only the state bits above wait for the late fire.
  logic [NUM_TRK-1:0] offer_write;

  always_comb begin
    offer_write            = '0;
    offer_write[alloc.trk] = alloc.valid;
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (offer_write[i]) begin
        entry_q[i] <= alloc.req;
      end else if (victim_open[i]) begin
        entry_q[i] <= victim_req;
      end
      if (victim_open[i]) begin
        succ_q[i] <= victim_succ;
      end else if (alloc_tail[i]) begin
        succ_q[i] <= alloc.trk;
      end
      if (decided_sel[i]) begin
        way_q[i] <= ctl.decided_way;
      end
    end
  end

  assign ctl.open    = open_q;
  assign walk.err_parked = |err_park_q;
  assign ctl.waiting = waiting_q;
  assign ctl.entry   = entry_q;

  // ---------------------------------------------------------------------------
  // BUSY WAYS
  // ---------------------------------------------------------------------------
  // A decision made in the F1 cycle is left out. The set interlock keeps same-set lookups out of F2
  // while this one is in F1, so every decision of this set is already in holds_q.
  logic [ NUM_TRK-1:0] busy_match;
  logic [NUM_WAYS-1:0] busy_ways;

  always_comb begin
    busy_ways = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      busy_match[i] = busy.f1_valid && live[i] && holds_q[i] &&
          (set_of(entry_line[i]) == busy.f1_set);
      if (busy_match[i]) begin
        busy_ways[way_q[i]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy.f2_busy_ways <= '0;
      holders_q         <= '0;
    end else begin
      busy.f2_busy_ways <= busy_ways;
      holders_q         <= busy_match;
    end
  end

  // walked set in W1, registered by the walker
  always_comb begin
    walk.busy_ways = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (walk.set_valid && live[i] && holds_q[i] && set_of(entry_line[i]) == walk.set) begin
        walk.busy_ways[way_q[i]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FREE ENTRIES
  // ---------------------------------------------------------------------------
  // Both searches run with and without the entry a victim takes this cycle, and only the final choice
  // waits for ctl.victim_valid. A victim in two cycles in a row therefore gets two distinct entries.
  // They also run with and without the offered entry, because alloc.fire arrives late through F0.
  function automatic logic [TRK_W-1:0] lowest_of(input logic [NUM_TRK-1:0] free);
    logic [TRK_W-1:0] index;
    index = '0;
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (free[i]) begin
        index = TRK_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [TRK_W-1:0] highest_of(input logic [NUM_TRK-1:0] free);
    logic [TRK_W-1:0] index;
    index = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (free[i]) begin
        index = TRK_W'(i);
      end
    end
    return index;
  endfunction

  logic [NUM_TRK-1:0] free_kept;
  logic [NUM_TRK-1:0] free_fired;
  logic [NUM_TRK-1:0] kept_after_victim;
  logic [NUM_TRK-1:0] fired_after_victim;
  logic [NUM_TRK-1:0] alloc_sel;
  logic [NUM_TRK-1:0] int_free_sel;
  logic [  TRK_W-1:0] lowest_free;
  logic [  TRK_W-1:0] highest_free;
  logic [  TRK_W-1:0] lowest_after_victim;
  logic [  TRK_W-1:0] highest_after_victim;

  always_comb begin
    alloc_sel                      = '0;
    alloc_sel[alloc.trk]           = 1'b1;
    int_free_sel                   = '0;
    int_free_sel[ctl.int_free_trk] = 1'b1;
  end

  logic [NUM_TRK-1:0] rsv_sel;

  always_comb begin
    rsv_sel            = '0;
    rsv_sel[rsv_trk_q] = rsv_valid_q && !rsv_drop;
  end

  assign free_kept = ~(live | victim_open | rsv_sel);
  assign free_fired = free_kept & ~alloc_sel;
  assign kept_after_victim = free_kept & ~int_free_sel;
  assign fired_after_victim = free_fired & ~int_free_sel;

  always_comb begin
    if (alloc.fire) begin
      lowest_free          = lowest_of(free_fired);
      highest_free         = highest_of(free_fired);
      lowest_after_victim  = lowest_of(fired_after_victim);
      highest_after_victim = highest_of(fired_after_victim);
    end else begin
      lowest_free          = lowest_of(free_kept);
      highest_free         = highest_of(free_kept);
      lowest_after_victim  = lowest_of(kept_after_victim);
      highest_after_victim = highest_of(kept_after_victim);
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRY COUNTS
  // ---------------------------------------------------------------------------
  // The counts include a victim from its F2 cycle on. With fewer than INTERNAL_TRK internal entries
  // counted and at most AGENT_TRK agent entries, at least one entry is free for the victim.
  logic [SLOT_W-1:0] agent_closes;
  logic [SLOT_W-1:0] internal_closes;
  logic [SLOT_W-1:0] agent_slots_q;
  logic [SLOT_W-1:0] agent_slots_closed;
  logic [SLOT_W-1:0] internal_count_q;
  logic [SLOT_W-1:0] internal_left;

  always_comb begin
    agent_closes    = '0;
    internal_closes = '0;
    reclaim_closes  = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      agent_closes    = agent_closes + SLOT_W'(ctl.close[i] && open_q[i] && !internal_q[i]);
      internal_closes = internal_closes + SLOT_W'(ctl.close[i] && open_q[i] && internal_q[i]);
      reclaim_closes  = reclaim_closes + SLOT_W'(ctl.close[i] && open_q[i] && reclaim_q[i]);
    end
  end

  // The reservation counts as an internal entry until it is opened or dropped.
  assign internal_left = internal_count_q - internal_closes - SLOT_W'(rsv_drop);

  // The allocation arrives late, so it selects between two finished sums.
  assign agent_slots_closed = agent_slots_q + agent_closes;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      agent_slots_q      <= SLOT_W'(AGENT_TRK);
      internal_count_q   <= '0;
      reclaim_count_q    <= '0;
      alloc.trk          <= '0;
      ctl.int_free_trk   <= TRK_W'(NUM_TRK - 1);
      ctl.int_free_valid <= 1'b1;
    end else begin
      agent_slots_q    <= alloc.fire ? agent_slots_closed - 1'b1 : agent_slots_closed;
      internal_count_q <= internal_left + SLOT_W'(ctl.victim_valid) + SLOT_W'(rsv_take);
      reclaim_count_q  <= reclaim_count_q - reclaim_closes - SLOT_W'(rsv_drop) + SLOT_W'(rsv_take);
      if (ctl.victim_valid || rsv_take) begin
        alloc.trk          <= lowest_after_victim;
        ctl.int_free_trk   <= highest_after_victim;
        ctl.int_free_valid <= internal_left < SLOT_W'(INTERNAL_TRK - 1);
      end else begin
        alloc.trk          <= lowest_free;
        ctl.int_free_trk   <= highest_free;
        ctl.int_free_valid <= internal_left < SLOT_W'(INTERNAL_TRK);
      end
    end
  end

  assign alloc.agent_slots = agent_slots_q;

endmodule
