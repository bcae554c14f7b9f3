// Checker bound to the tracker table.
module eh_tracker_table_sva
  import eh_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    alloc_fire,
    input logic [      TRK_W-1:0]                  alloc_trk,
    input logic [     ADDR_W-1:0]                  alloc_addr,
    input logic [        TRK_W:0]                  agent_slots,
    input logic                                    reissue_valid,
    input logic                                    reissue_ready,
    input logic [      TRK_W-1:0]                  reissue_trk,
    input logic                                    decided_valid,
    input logic [      TRK_W-1:0]                  decided_trk,
    input logic                                    park_valid,
    input logic [      TRK_W-1:0]                  park_trk,
    input logic                                    victim_valid,
    input logic [LINE_ADDR_W-1:0]                  victim_line,
    input logic [    NUM_TRK-1:0]                  close,
    input logic                                    int_free_valid,
    input logic [      TRK_W-1:0]                  int_free_trk,
    input logic [    NUM_TRK-1:0]                  open,
    input logic [    NUM_TRK-1:0]                  waiting,
    input logic [    NUM_TRK-1:0]                  internal,
    input logic [    NUM_TRK-1:0]                  ready,
    input logic [    NUM_TRK-1:0]                  park_int,
    input logic [    NUM_TRK-1:0]                  succ_valid,
    input logic [    NUM_TRK-1:0][      TRK_W-1:0] succ,
    input logic [    NUM_TRK-1:0][LINE_ADDR_W-1:0] line,
    input logic                                    f2_valid,
    input logic [      TRK_W-1:0]                  f2_trk,
    input logic                                    reclaim_open,
    input logic [LINE_ADDR_W-1:0]                  reclaim_line,
    input logic                                    rsv_valid,
    input logic [      TRK_W-1:0]                  rsv_trk,
    input logic [    NUM_TRK-1:0]                  reclaim,
    input logic                                    victim_opening,
    input logic [    NUM_TRK-1:0]                  parked,
    input logic                                    f1_valid,
    input logic [      TRK_W-1:0]                  f1_trk,
    input logic [        TRK_W:0]                  internal_total,
    input logic [        TRK_W:0]                  reclaim_total,
    input logic                                    offer_valid,
    input logic [    NUM_TRK-1:0]                  offer_pick,
    input logic [      TRK_W-1:0]                  offer_trk
);

  default clocking cb @(posedge clk);
  endclocking

  // The disable leaves the sampled history of $past in place, so a rule that looks back also needs
  // rst_n high over that depth.
  default disable iff (!rst_n);

  localparam int unsigned WAKE_BOUND = 4000;  // cycles a lookup may wait for a free internal entry

  int unsigned failures = 0;  // read by the testbench for its verdict

  // victim decided in the last cycle, entered in this one
  logic                   victim_entry_q;
  logic [      TRK_W-1:0] victim_entry_trk_q;
  logic [LINE_ADDR_W-1:0] victim_entry_line_q;

  // Signals reach these functions as arguments only, so that the assertions see sampled values.
  function automatic int unsigned predecessors(int unsigned i, logic [NUM_TRK-1:0] links,
                                               logic [NUM_TRK-1:0][TRK_W-1:0] next);
    int unsigned n = 0;
    for (int j = 0; j < NUM_TRK; j++) begin
      if (links[j] && next[j] == TRK_W'(i)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic logic one_head_per_line(logic [NUM_TRK-1:0] heads,
                                             logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] lines);
    for (int i = 0; i < NUM_TRK; i++) begin
      for (int j = i + 1; j < NUM_TRK; j++) begin
        if (heads[i] && heads[j] && lines[i] == lines[j]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic int unsigned count_ones(logic [NUM_TRK-1:0] bits);
    int unsigned n = 0;
    for (int i = 0; i < NUM_TRK; i++) begin
      n += int'(bits[i]);
    end
    return n;
  endfunction

  function automatic int unsigned on_line(logic [NUM_TRK-1:0] member,
                                          logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] lines,
                                          logic [LINE_ADDR_W-1:0] target);
    int unsigned n = 0;
    for (int j = 0; j < NUM_TRK; j++) begin
      n += int'(member[j] && lines[j] == target);
    end
    return n;
  endfunction

  // every line with an open entry has a head and a tail
  function automatic logic ends_on_every_line(logic [NUM_TRK-1:0] opened, logic [NUM_TRK-1:0] heads,
                                              logic [NUM_TRK-1:0] tails,
                                              logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] lines);
    for (int i = 0; i < NUM_TRK; i++) begin
      if (opened[i] && (on_line(heads, lines, lines[i]) == 0 || on_line(tails, lines, lines[i]) == 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // ALLOCATION
  alloc_to_free_entry :
  assert property (alloc_fire |-> !open[alloc_trk] && agent_slots != '0)
  else begin
    failures++;
    $error("alloc_to_free_entry");
  end

  victim_to_free_entry :
  assert property (victim_valid |-> int_free_valid && !open[int_free_trk])
  else begin
    failures++;
    $error("victim_to_free_entry");
  end

  // a victim is opened one cycle after its decision, so the next victim and allocation must avoid it
  victim_pair_apart :
  assert property ($past(rst_n) && $past(victim_valid) && victim_valid |->
                   int_free_trk != $past(int_free_trk))
  else begin
    failures++;
    $error("victim_pair_apart");
  end

  alloc_apart_from_victim :
  assert property ($past(rst_n) && $past(victim_valid) && alloc_fire |-> alloc_trk != $past(int_free_trk))
  else begin
    failures++;
    $error("alloc_apart_from_victim");
  end

  victim_opened :
  assert property ($past(rst_n) && $past(rst_n, 2) && $past(
      victim_valid, 2
  ) |-> open[$past(
      int_free_trk, 2
  )] && internal[$past(
      int_free_trk, 2
  )] && line[$past(
      int_free_trk, 2
  )] == $past(
      victim_line, 2
  ))
  else begin
    failures++;
    $error("victim_opened");
  end

  // The table does not chain an allocation of the victim's line in the cycle the victim is entered,
  // because the set interlock holds every allocation of that set until then.
  no_alloc_at_victim_entry :
  assert property ($past(rst_n) && $past(victim_valid) && alloc_fire |->
                   line_of(alloc_addr) != $past(victim_line))
  else begin
    failures++;
    $error("no_alloc_at_victim_entry");
  end

  internal_apart_from_agent :
  assert property (int_free_valid && agent_slots != '0 |-> int_free_trk != alloc_trk)
  else begin
    failures++;
    $error("internal_apart_from_agent");
  end

  agent_slot_count :
  assert property (int'(agent_slots) + count_ones(open & ~internal) == AGENT_TRK)
  else begin
    failures++;
    $error("agent_slot_count");
  end

  internal_count :
  assert property ($past(rst_n) |->
                   count_ones(open & internal) + int'($past(victim_valid)) + int'(rsv_valid) <= INTERNAL_TRK)
  else begin
    failures++;
    $error("internal_count");
  end

  int_free_count :
  assert property ($past(rst_n) |-> int_free_valid == (count_ones(
      open & internal
  ) + int'($past(
      victim_valid
  )) + int'(rsv_valid) < INTERNAL_TRK))
  else begin
    failures++;
    $error("int_free_count");
  end

  internal_count_exact :
  assert property (int'(internal_total) ==
                   count_ones(open & internal) + int'(victim_opening) + int'(rsv_valid))
  else begin
    failures++;
    $error("internal_count_exact");
  end

  reclaim_count_exact :
  assert property (int'(reclaim_total) == count_ones(open & reclaim) + int'(rsv_valid) &&
                   (open & reclaim & ~internal) == '0)
  else begin
    failures++;
    $error("reclaim_count_exact");
  end

  // The next allocation, victim and reclaim each have an entry of their own, apart from the victim
  // being entered.
  alloc_trk_free :
  assert property (agent_slots != '0 |-> !open[alloc_trk] &&
                   !(victim_opening && alloc_trk == victim_entry_trk_q) && !(rsv_valid && alloc_trk == rsv_trk))
  else begin
    failures++;
    $error("alloc_trk_free");
  end

  int_free_trk_free :
  assert property (int_free_valid |-> !(victim_opening && int_free_trk == victim_entry_trk_q) &&
                   !(rsv_valid && int_free_trk == rsv_trk))
  else begin
    failures++;
    $error("int_free_trk_free");
  end

  // PARKED FOR AN INTERNAL ENTRY
  one_wake :
  assert property ($past(rst_n) |-> count_ones($past(park_int) & ~park_int & ready) <= 1)
  else begin
    failures++;
    $error("one_wake");
  end

  // CHAINS
  one_head :
  assert property (one_head_per_line(open & ~waiting, line))
  else begin
    failures++;
    $error("one_head");
  end

  one_tail :
  assert property (one_head_per_line(open & ~succ_valid, line))
  else begin
    failures++;
    $error("one_tail");
  end

  ends_exist :
  assert property (ends_on_every_line(open, open & ~waiting, open & ~succ_valid, line))
  else begin
    failures++;
    $error("ends_exist");
  end

  reissue_offer_exact :
  assert property (offer_pick == (offer_valid ? NUM_TRK'(1) << offer_trk : '0))
  else begin
    failures++;
    $error("reissue_offer_exact");
  end

  // PLACE IN THE CHAIN
  // An allocation takes the number of live entries of its line, a victim or reclaim takes 0 and moves the
  // rest of its line down, and a closing head moves the rest up.
  logic [    NUM_TRK-1:0][TRK_W:0] depth;
  logic                            int_entry;
  logic [      TRK_W-1:0]          int_entry_trk;
  logic [LINE_ADDR_W-1:0]          int_entry_line;

  assign int_entry      = victim_entry_q || reclaim_open;
  assign int_entry_trk  = victim_entry_q ? victim_entry_trk_q : rsv_trk;
  assign int_entry_line = victim_entry_q ? victim_entry_line_q : reclaim_line;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (alloc_fire && alloc_trk == TRK_W'(i)) begin
        depth[i] <= (TRK_W + 1)'(on_line(open & ~close, line, line_of(alloc_addr)));
      end else if (int_entry && int_entry_trk == TRK_W'(i)) begin
        depth[i] <= '0;
      end else begin
        depth[i] <= depth[i] - (TRK_W + 1)'(on_line(open & close, line, line[i])) +
                    (TRK_W + 1)'(int_entry && int_entry_line == line[i]);
      end
    end
  end

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_entry
    logic queued;

    assign queued = ready[i] || parked[i] || park_int[i];

    depth_waiting :
    assert property (open[i] |-> waiting[i] == (depth[i] != '0) &&
                                 int'(depth[i]) < on_line(open, line, line[i]))
    else begin
      failures++;
      $error("depth_waiting");
    end

    tail_depth :
    assert property (open[i] && !succ_valid[i] |-> int'(depth[i]) + 1 == on_line(open, line, line[i]))
    else begin
      failures++;
      $error("tail_depth");
    end

    successor_deeper :
    assert property (open[i] && succ_valid[i] |-> depth[succ[i]] == depth[i] + 1'b1)
    else begin
      failures++;
      $error("successor_deeper");
    end

    closed_idle :
    assert property (!open[i] |-> !(waiting[i] || succ_valid[i] || queued))
    else begin
      failures++;
      $error("closed_idle");
    end

    queued_once :
    assert property (queued |-> open[i] && !waiting[i] && $countones({ready[i], parked[i], park_int[i]}) == 1)
    else begin
      failures++;
      $error("queued_once");
    end

    one_predecessor :
    assert property (predecessors(i, open & succ_valid, succ) <= 1)
    else begin
      failures++;
      $error("one_predecessor");
    end

    waiter_has_predecessor :
    assert property (waiting[i] |-> open[i] && predecessors(i, open & succ_valid, succ) == 1)
    else begin
      failures++;
      $error("waiter_has_predecessor");
    end

    successor_same_line :
    assert property (open[i] && succ_valid[i] |-> open[succ[i]] && line[succ[i]] == line[i])
    else begin
      failures++;
      $error("successor_same_line");
    end

    close_open_head :
    assert property (close[i] |-> open[i] && !waiting[i])
    else begin
      failures++;
      $error("close_open_head");
    end

    ready_not_waiting :
    assert property (ready[i] |-> open[i] && !waiting[i])
    else begin
      failures++;
      $error("ready_not_waiting");
    end

    int unsigned parked_with_free;  // cycles parked for an internal entry while one is free

    always_ff @(posedge clk) begin
      if (!rst_n || !(park_int[i] && int_free_valid)) begin
        parked_with_free <= 0;
      end else begin
        parked_with_free <= parked_with_free + 1;
      end
    end

    wake_in_time :
    assert property (parked_with_free < WAKE_BOUND)
    else begin
      failures++;
      $error("wake_in_time");
    end
  end

  // a lookup in F1 or F2 is not queued for another one
  f1_in_flight :
  assert property (f1_valid |-> open[f1_trk] && !ready[f1_trk] && !parked[f1_trk] && !park_int[f1_trk])
  else begin
    failures++;
    $error("f1_in_flight");
  end

  f2_in_flight :
  assert property (f2_valid |-> open[f2_trk] && !ready[f2_trk] && !parked[f2_trk] && !park_int[f2_trk])
  else begin
    failures++;
    $error("f2_in_flight");
  end

  // RE-ISSUE
  reissue_entry :
  assert property (reissue_valid |-> open[reissue_trk] && !waiting[reissue_trk])
  else begin
    failures++;
    $error("reissue_entry");
  end

  reissue_held :
  assert property (reissue_valid && !reissue_ready |=> !ready[$past(
      reissue_trk
  )] || (reissue_valid && reissue_trk == $past(
      reissue_trk
  )))
  else begin
    failures++;
    $error("reissue_held");
  end

  // ENGINE
  decided_entry :
  assert property (decided_valid |-> open[decided_trk] && !waiting[decided_trk])
  else begin
    failures++;
    $error("decided_entry");
  end

  park_entry :
  assert property (park_valid |-> open[park_trk] && !waiting[park_trk])
  else begin
    failures++;
    $error("park_entry");
  end

  // ---------------------------------------------------------------------------
  // SAME-LINE ORDER
  // ---------------------------------------------------------------------------
  // Each entry gets a rank when it opens. Allocations take increasing ranks, and a victim takes one below
  // the lowest open entry of its line, because it goes ahead of the chain.
  localparam int unsigned REISSUE_BOUND = 512;  // released to re-issued, with the filter's own stalls

  longint rank[NUM_TRK];
  longint next_rank;

  function automatic longint lowest_rank(
      logic [NUM_TRK-1:0] opened, logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] lines,
      logic [LINE_ADDR_W-1:0] target, longint ranks[NUM_TRK], longint fallback);
    longint lowest = fallback;
    for (int j = 0; j < NUM_TRK; j++) begin
      if (opened[j] && lines[j] == target && ranks[j] <= lowest) begin
        lowest = ranks[j];
      end
    end
    return (lowest == fallback) ? fallback : lowest - 1;
  endfunction

  // an entry with an open entry of its line ranked below it
  function automatic logic behind(int unsigned i, logic [NUM_TRK-1:0] opened,
                                  logic [NUM_TRK-1:0][LINE_ADDR_W-1:0] lines,
                                  longint ranks[NUM_TRK]);
    for (int j = 0; j < NUM_TRK; j++) begin
      if (j != i && opened[j] && lines[j] == lines[i] && ranks[j] < ranks[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      victim_entry_q <= 1'b0;
      next_rank      <= 0;
    end else begin
      victim_entry_q      <= victim_valid;
      victim_entry_trk_q  <= int_free_trk;
      victim_entry_line_q <= victim_line;
      if (alloc_fire) begin
        rank[alloc_trk] <= next_rank;
        next_rank       <= next_rank + 1;
      end
      if (victim_entry_q) begin
        rank[victim_entry_trk_q] <= lowest_rank(
            open & ~close, line, victim_entry_line_q, rank, next_rank
        );
        if (!alloc_fire) begin
          next_rank <= next_rank + 1;
        end
      end
      if (reclaim_open) begin
        rank[rsv_trk] <= lowest_rank(open & ~close, line, reclaim_line, rank, next_rank);
        if (!alloc_fire) begin
          next_rank <= next_rank + 1;
        end
      end
    end
  end

  victim_entry_free :
  assert property (victim_entry_q |-> !open[victim_entry_trk_q])
  else begin
    failures++;
    $error("victim_entry_free");
  end

  // RECLAIMS
  reclaim_limit :
  assert property (count_ones(open & reclaim) + int'(rsv_valid) <= 2)
  else begin
    failures++;
    $error("reclaim_limit");
  end

  reclaim_reserved :
  assert property (reclaim_open |-> rsv_valid && !open[rsv_trk] && !victim_opening)
  else begin
    failures++;
    $error("reclaim_reserved");
  end

  reservation_kept :
  assert property (rsv_valid |-> !open[rsv_trk] && !(alloc_fire && alloc_trk == rsv_trk) &&
                                 !(victim_entry_q && victim_entry_trk_q == rsv_trk))
  else begin
    failures++;
    $error("reservation_kept");
  end

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_order
    logic reissue_taken;
    logic released_idle;
    logic was_waiting_q;

    always_ff @(posedge clk) begin
      was_waiting_q <= rst_n && waiting[i];
    end

    assign reissue_taken = reissue_valid && reissue_ready && reissue_trk == TRK_W'(i);

    // waiting fell outside F2, so the entry needs a re-issue
    assign released_idle = was_waiting_q && !waiting[i] && open[i] && !(f2_valid && f2_trk == TRK_W'(i));

    waits_in_rank :
    assert property (open[i] && behind(i, open, line, rank) |-> waiting[i])
    else begin
      failures++;
      $error("waits_in_rank");
    end

    reissue_in_rank :
    assert property (reissue_valid && reissue_trk == TRK_W'(i) |-> !behind(i, open, line, rank))
    else begin
      failures++;
      $error("reissue_in_rank");
    end

    reissue_progress :
    assert property (released_idle |-> ##[0:REISSUE_BOUND] (reissue_taken || !open[i] || waiting[i]))
    else begin
      failures++;
      $error("reissue_progress");
    end
  end

endmodule

bind eh_tracker_table eh_tracker_table_sva u_tracker_table_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .alloc_fire    (alloc.fire),
    .alloc_trk     (alloc.trk),
    .alloc_addr    (alloc.req.addr),
    .agent_slots   (alloc.agent_slots),
    .reissue_valid (reissue.valid),
    .reissue_ready (reissue.ready),
    .reissue_trk   (reissue.trk),
    .decided_valid (ctl.decided_valid),
    .decided_trk   (ctl.decided_trk),
    .park_valid    (ctl.park_valid),
    .park_trk      (ctl.park_trk),
    .victim_valid  (ctl.victim_valid),
    .victim_line   (ctl.victim_line),
    .close         (ctl.close),
    .int_free_valid(ctl.int_free_valid),
    .int_free_trk  (ctl.int_free_trk),
    .open          (open_q),
    .waiting       (waiting_q),
    .internal      (internal_q),
    .ready         (ready_q),
    .park_int      (park_int_q),
    .succ_valid    (succ_valid_q),
    .succ          (succ_q),
    .line          (entry_line),
    .f2_valid      (f2_valid_q),
    .f2_trk        (f2_trk_q),
    .reclaim_open  (walk.open),
    .reclaim_line  (walk.line),
    .rsv_valid     (rsv_valid_q),
    .rsv_trk       (rsv_trk_q),
    .reclaim       (reclaim_q),
    .victim_opening(victim_valid_q),
    .parked        (parked_q),
    .f1_valid      (f1_valid_q),
    .f1_trk        (f1_trk_q),
    .internal_total(internal_count_q),
    .reclaim_total (reclaim_count_q),
    .offer_valid   (u_reissue_arb.offer_q),
    .offer_pick    (u_reissue_arb.offer_pick_q),
    .offer_trk     (u_reissue_arb.offer_trk_q)
);
