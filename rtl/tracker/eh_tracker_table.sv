// Tracker table with the line CAM, same-line chains, busy ways and parked lookups.
module eh_tracker_table
  import eh_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          eh_alloc_if.tracker   alloc,
          eh_reissue_if.tracker reissue,
          eh_busy_if.tracker    busy,
          eh_trk_ctl_if.tracker ctl
);

  localparam int unsigned SLOT_W = TRK_W + 1;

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
  // LINE CAM
  // ---------------------------------------------------------------------------
  logic [LINE_ADDR_W-1:0] alloc_line;
  logic [    NUM_TRK-1:0] alloc_tail;
  logic [    NUM_TRK-1:0] victim_head;
  logic                   alloc_behind_victim;
  logic                   alloc_wait;

  assign alloc_line = line_of(alloc.req.addr);

  for (genvar i = 0; i < NUM_TRK; i++) begin : g_cam
    assign alloc_tail[i]  = live[i] && !succ_valid_q[i] && (entry_line[i] == alloc_line);
    assign victim_head[i] = ctl.victim_valid && head_next[i] && (entry_line[i] == ctl.victim_line);
  end

  assign alloc_behind_victim = ctl.victim_valid && (alloc_line == ctl.victim_line);
  assign alloc_wait          = (|alloc_tail) || alloc_behind_victim;

  // ---------------------------------------------------------------------------
  // OPENS
  // ---------------------------------------------------------------------------
  logic     [NUM_TRK-1:0] alloc_open;
  logic     [NUM_TRK-1:0] victim_open;
  logic                   victim_succ_valid;
  logic     [  TRK_W-1:0] victim_succ;
  trk_req_t               victim_req;

  always_comb begin
    alloc_open                    = '0;
    victim_open                   = '0;
    alloc_open[alloc.trk]         = alloc.fire;
    victim_open[ctl.int_free_trk] = ctl.victim_valid;
  end

  // The victim goes ahead of an existing chain of its line, else ahead of a same-cycle allocation.
  always_comb begin
    victim_succ_valid = 1'b0;
    victim_succ       = alloc.trk;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (victim_head[i]) begin
        victim_succ_valid = 1'b1;
        victim_succ       = TRK_W'(i);
      end
    end
    if (!victim_succ_valid && alloc.fire && alloc_behind_victim) begin
      victim_succ_valid = 1'b1;
    end
  end

  always_comb begin
    victim_req      = '0;
    victim_req.op   = TOP_VICTIM;
    victim_req.addr = {ctl.victim_line, OFFSET_W'(0)};
  end

  // ---------------------------------------------------------------------------
  // PARKING
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0] park_sel;
  logic [NUM_TRK-1:0] decided_sel;
  logic [NUM_TRK-1:0] holders_q;  // entries holding a busy way of the set now in F2
  logic [NUM_TRK-1:0] watch_all;
  logic               release_parked;

  always_comb begin
    park_sel                     = '0;
    decided_sel                  = '0;
    park_sel[ctl.park_trk]       = ctl.park_valid;
    decided_sel[ctl.decided_trk] = ctl.decided_valid;
  end

  // Any close of a watched holder releases every parked lookup. A lookup of another set finds its ways
  // still busy and parks again, which costs an F0 slot but saves a set compare per pair of entries.
  assign watch_all      = watch_q | (ctl.park_valid ? holders_q : '0);
  assign release_parked = |(ctl.close & (watch_all | (internal_q & open_q)));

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

  // LOOKUP IN F1
  // An entry released while its lookup is in F1 reaches F2 with waiting low and proceeds there, so it
  // must not be queued for re-issue as well.
  logic               f1_valid_q;
  logic [  TRK_W-1:0] f1_trk_q;
  logic [NUM_TRK-1:0] in_f1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
      f1_trk_q   <= '0;
    end else begin
      f1_valid_q <= alloc.fire || (reissue.valid && reissue.ready);
      f1_trk_q   <= (reissue.valid && reissue.ready) ? reissue.trk : alloc.trk;
    end
  end

  always_comb begin
    in_f1 = '0;
    in_f1[f1_trk_q] = f1_valid_q;
  end

  // ---------------------------------------------------------------------------
  // ENTRY UPDATE
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q       <= '0;
      waiting_q    <= '0;
      internal_q   <= '0;
      holds_q      <= '0;
      parked_q     <= '0;
      ready_q      <= '0;
      succ_valid_q <= '0;
      watch_q      <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (alloc_open[i]) begin
          open_q[i]       <= 1'b1;
          waiting_q[i]    <= alloc_wait;
          internal_q[i]   <= 1'b0;
          holds_q[i]      <= 1'b0;
          parked_q[i]     <= 1'b0;
          ready_q[i]      <= 1'b0;
          succ_valid_q[i] <= 1'b0;
          watch_q[i]      <= 1'b0;
        end else if (victim_open[i]) begin
          open_q[i]       <= 1'b1;
          waiting_q[i]    <= 1'b0;
          internal_q[i]   <= 1'b1;
          holds_q[i]      <= 1'b0;
          parked_q[i]     <= 1'b0;
          ready_q[i]      <= 1'b0;
          succ_valid_q[i] <= victim_succ_valid;
          watch_q[i]      <= 1'b0;
        end else if (ctl.close[i]) begin
          open_q[i]       <= 1'b0;
          waiting_q[i]    <= 1'b0;
          internal_q[i]   <= 1'b0;
          holds_q[i]      <= 1'b0;
          parked_q[i]     <= 1'b0;
          ready_q[i]      <= 1'b0;
          succ_valid_q[i] <= 1'b0;
          watch_q[i]      <= 1'b0;
        end else begin
          if (alloc.fire && alloc_tail[i]) begin
            succ_valid_q[i] <= 1'b1;
          end

          if (decided_sel[i]) begin
            holds_q[i] <= 1'b1;
          end

          if (release_parked) begin
            watch_q[i] <= 1'b0;
          end else if (ctl.park_valid && holders_q[i]) begin
            watch_q[i] <= 1'b1;
          end

          // a victim of this line puts the chain head back to waiting, even one released just now
          if (victim_head[i]) begin
            waiting_q[i] <= 1'b1;
            parked_q[i]  <= 1'b0;
            ready_q[i]   <= 1'b0;
          end else if (released[i]) begin
            waiting_q[i] <= 1'b0;
            ready_q[i]   <= !in_f1[i];
          end else if ((parked_q[i] || park_sel[i]) && release_parked) begin
            parked_q[i] <= 1'b0;
            ready_q[i]  <= 1'b1;
          end else if (park_sel[i]) begin
            parked_q[i] <= 1'b1;
          end else if (reissue_take[i]) begin
            ready_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // ENTRY PAYLOAD
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (alloc_open[i]) begin
        entry_q[i] <= alloc.req;
      end else if (victim_open[i]) begin
        entry_q[i] <= victim_req;
        succ_q[i]  <= victim_succ;
      end else if (alloc.fire && alloc_tail[i]) begin
        succ_q[i] <= alloc.trk;
      end
      if (decided_sel[i]) begin
        way_q[i] <= ctl.decided_way;
      end
    end
  end

  assign ctl.open    = open_q;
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

  // ---------------------------------------------------------------------------
  // FREE ENTRIES
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0] open_next;
  logic [NUM_TRK-1:0] internal_next;
  logic [NUM_TRK-1:0] free_next;
  logic [  TRK_W-1:0] lowest_free;
  logic [  TRK_W-1:0] highest_free;
  logic [ SLOT_W-1:0] agent_held;
  logic [ SLOT_W-1:0] internal_held;
  logic [ SLOT_W-1:0] agent_slots_next;

  assign open_next     = live | alloc_open | victim_open;
  assign internal_next = (internal_q & live) | victim_open;
  assign free_next     = ~open_next;

  always_comb begin
    lowest_free   = '0;
    highest_free  = '0;
    agent_held    = '0;
    internal_held = '0;
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (free_next[i]) begin
        lowest_free = TRK_W'(i);
      end
    end
    for (int i = 0; i < NUM_TRK; i++) begin
      if (free_next[i]) begin
        highest_free = TRK_W'(i);
      end
      agent_held    = agent_held + SLOT_W'(open_next[i] && !internal_next[i]);
      internal_held = internal_held + SLOT_W'(internal_next[i]);
    end
  end

  // With fewer than INTERNAL_TRK internal entries open, an agent slot leaves at least two entries free,
  // so the highest free entry never meets the lowest one offered to the ingress.
  assign agent_slots_next = SLOT_W'(AGENT_TRK) - agent_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc.trk          <= '0;
      alloc.agent_slots  <= SLOT_W'(AGENT_TRK);
      ctl.int_free_trk   <= TRK_W'(NUM_TRK - 1);
      ctl.int_free_valid <= 1'b1;
    end else begin
      alloc.trk          <= lowest_free;
      alloc.agent_slots  <= agent_slots_next;
      ctl.int_free_trk   <= highest_free;
      ctl.int_free_valid <= (internal_held < SLOT_W'(INTERNAL_TRK)) && (|free_next);
    end
  end

endmodule
