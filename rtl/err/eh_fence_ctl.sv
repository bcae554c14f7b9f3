// Fence control: takes agent timeouts, fences one cluster a cycle, starts its sweep and re-admits it.
module eh_fence_ctl
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input logic                 clk,
    input logic                 rst_n,
          eh_fence_if.ctl       fence,
          eh_walk_if.fence      walk,
          eh_err_if.fencing     err,
          eh_trk_ctl_if.monitor trk
);

  localparam int unsigned QUARTER_W = TIMEOUT_W - 1;
  localparam logic [TIMEOUT_W-1:0] LIMIT_MIN = TIMEOUT_W'(16);
  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);

  typedef enum logic [FENCE_CAUSE_W-1:0] {
    CAUSE_SNOOP    = 3'd0,
    CAUSE_TRACKER  = 3'd1,
    CAUSE_LINK     = 3'd2,
    CAUSE_REGISTER = 3'd3,
    CAUSE_PEER     = 3'd4
  } cause_e;

  // ---------------------------------------------------------------------------
  // SHARED TICK
  // ---------------------------------------------------------------------------
  logic [QUARTER_W-1:0] quarter;
  logic [QUARTER_W-1:0] since_tick_q;  // cycles since the last tick
  logic                 due;

  // a quarter of the limit, rounded up, so five ticks never come short of it
  always_comb begin
    if (fence.limit < LIMIT_MIN) begin
      quarter = QUARTER_W'(LIMIT_MIN >> 2);
    end else begin
      quarter = QUARTER_W'(({1'b0, fence.limit} + (TIMEOUT_W + 1)'(3)) >> 2);
    end
  end

  // Count up from the last tick and compare with the quarter of the current limit. A TIMEOUT write
  // then sets the period from the last tick on, and two ticks are never closer than the new quarter.
  assign due = since_tick_q >= quarter - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_tick_q <= '0;
      fence.tick   <= 1'b0;
    end else begin
      fence.tick   <= due;
      since_tick_q <= due ? '0 : since_tick_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // FENCE REQUESTS
  // ---------------------------------------------------------------------------
  logic [MAX_CLUSTERS-1:0]                fenced_q;
  logic [MAX_CLUSTERS-1:0]                asked_q;     // waiting for its fence cycle
  cause_e [MAX_CLUSTERS-1:0]              cause_q;
  logic [MAX_CLUSTERS-1:0][TRK_W-1:0]     trk_q;
  logic [MAX_CLUSTERS-1:0]                has_line_q;
  logic [MAX_CLUSTERS-1:0]                ask;
  cause_e [MAX_CLUSTERS-1:0]              ask_cause;
  logic [MAX_CLUSTERS-1:0][TRK_W-1:0]     ask_trk;
  logic [MAX_CLUSTERS-1:0]                ask_line;

  // sources in cause order, the first one names the cause
  always_comb begin
    for (int c = 0; c < MAX_CLUSTERS; c++) begin
      ask_cause[c] = CAUSE_PEER;
      ask_trk[c]   = '0;
      ask_line[c]  = 1'b0;
      if (fence.snp_timeout[c]) begin
        ask_cause[c] = CAUSE_SNOOP;
        ask_trk[c]   = fence.snp_timeout_trk;
        ask_line[c]  = 1'b1;
      end else if (fence.trk_timeout[c]) begin
        ask_cause[c] = CAUSE_TRACKER;
        ask_trk[c]   = fence.trk_timeout_trk;
        ask_line[c]  = 1'b1;
      end else if (fence.link_timeout[c]) begin
        ask_cause[c] = CAUSE_LINK;
        ask_trk[c]   = fence.link_timeout_trk;
        ask_line[c]  = 1'b1;
      end else if (fence.snp_credit_timeout[c]) begin
        ask_cause[c] = CAUSE_LINK;
        ask_trk[c]   = fence.snp_credit_timeout_trk;
        ask_line[c]  = 1'b1;
      end else if (fence.resv_timeout[c]) begin
        ask_cause[c] = CAUSE_TRACKER;
      end else if (fence.force_fence[c]) begin
        ask_cause[c] = CAUSE_REGISTER;
      end
    end
  end

  assign ask = (fence.snp_timeout | fence.trk_timeout | fence.link_timeout | fence.snp_credit_timeout |
                fence.resv_timeout | fence.force_fence | fence.peer_fenced) &
               CLUSTER_MASK & ~fenced_q & ~asked_q;

  // ---------------------------------------------------------------------------
  // ONE FENCE A CYCLE
  // ---------------------------------------------------------------------------
  // A cluster asked in this cycle can be fenced at once, so fenced rises the cycle after its timeout.
  logic   [MAX_CLUSTERS-1:0] candidates;
  logic   [MAX_CLUSTERS-1:0] peer_first;
  logic   [MAX_CLUSTERS-1:0] pick_from;
  logic   [MAX_CLUSTERS-1:0] pick;
  logic   [MAX_CLUSTERS-1:0] readmit_ok;
  logic   [MAX_CLUSTERS-1:0] armed_q;     // READMIT taken, waiting for the other slice
  logic   [MAX_CLUSTERS-1:0] rejoin;
  logic   [MAX_CLUSTERS-1:0] swept_q;
  logic   [MAX_CLUSTERS-1:0] own_open_q;  // a tracker of the cluster's own requests is open
  logic   [MAX_CLUSTERS-1:0] sweep_req;

  assign candidates = asked_q | ask;

  // The other slice fences at most one cluster a cycle, and a cluster it fenced goes ahead of every
  // other candidate here, so the peer fence always lands in the cycle after the other slice's.
  assign peer_first = fence.peer_fenced & CLUSTER_MASK & ~fenced_q;
  assign pick_from  = (peer_first != '0) ? peer_first : candidates;

  always_comb begin
    pick = '0;
    for (int c = MAX_CLUSTERS - 1; c >= 0; c--) begin
      if (pick_from[c]) begin
        pick    = '0;
        pick[c] = 1'b1;
      end
    end
  end

  assign sweep_req  = fenced_q & ~swept_q;
  assign readmit_ok = fence.readmit_req & fenced_q & swept_q & ~own_open_q;

  // Both slices decide from the same two armed registers, so they re-admit the cluster in the same cycle
  // and the link split reopens with them. An armed cluster stays fenced here until then.
  assign rejoin = armed_q & fence.peer_armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_q <= '0;
      asked_q  <= '0;
      swept_q  <= '0;
      armed_q  <= '0;
    end else begin
      fenced_q <= (fenced_q | pick) & ~rejoin;
      asked_q  <= candidates & ~pick;
      swept_q  <= (swept_q | (walk.sweep_done & sweep_req)) & fenced_q & ~rejoin;
      armed_q  <= (armed_q | readmit_ok) & ~rejoin;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_CLUSTERS; c++) begin
      if (ask[c]) begin
        cause_q[c]    <= ask_cause[c];
        trk_q[c]      <= ask_trk[c];
        has_line_q[c] <= ask_line[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence.fence_now <= '0;
      fence.readmit   <= '0;
    end else begin
      fence.fence_now <= pick;
      fence.readmit   <= rejoin;
    end
  end

  assign fence.fenced  = fenced_q;
  assign fence.armed   = armed_q;
  assign walk.sweep_req = sweep_req;

  // OWN TRACKERS
  // Victims and reclaims carry agent 0, so only cluster request kinds count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_open_q <= '0;
    end else begin
      for (int c = 0; c < MAX_CLUSTERS; c++) begin
        own_open_q[c] <= 1'b0;
        for (int t = 0; t < NUM_TRK; t++) begin
          if (trk.open[t] && (trk.entry[t].op <= TOP_ATOMIC) && (trk.entry[t].agent == AGENT_W'(c))) begin
            own_open_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FENCE RECORD
  // ---------------------------------------------------------------------------
  // The cause and tracker of the fenced cluster are registered first, and the line is read from the
  // tracker entry a cycle later, so the record follows fence_now by one cycle.
  logic                       last_valid_q;
  logic [CLUSTER_INDEX_W-1:0] last_cluster_q;
  cause_e                     last_cause_q;
  logic [          TRK_W-1:0] last_trk_q;
  logic                       last_has_line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
    end else begin
      last_valid_q <= pick != '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < MAX_CLUSTERS; c++) begin
      if (pick[c]) begin
        last_cluster_q  <= CLUSTER_INDEX_W'(c);
        last_cause_q    <= asked_q[c] ? cause_q[c] : ask_cause[c];
        last_trk_q      <= asked_q[c] ? trk_q[c] : ask_trk[c];
        last_has_line_q <= asked_q[c] ? has_line_q[c] : ask_line[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.fence         <= 1'b0;
      err.fence_cluster <= '0;
      err.fence_cause   <= '0;
      err.fence_line    <= '0;
    end else begin
      err.fence         <= last_valid_q;
      err.fence_cluster <= last_cluster_q;
      err.fence_cause   <= last_cause_q;
      err.fence_line    <= last_has_line_q ? line_of(trk.entry[last_trk_q].addr) : '0;
    end
  end

endmodule
