// Unit testbench of the tracker table against a reference model kept in allocation ranks.
module tb_tracker_table;
  import eh_pkg::*;

  localparam int unsigned NUM_SETS_USED = 3;
  localparam int unsigned MAX_TAGS = 12;
  localparam int unsigned CLOSE_TIMEOUT = 20000;

  typedef enum int {
    PH_WIDE,
    PH_HOT_SET,
    PH_ONE_LINE,
    PH_FILL,
    PH_DRAIN
  } phase_e;

  logic clk;
  logic rst_n;

  eh_alloc_if alloc_if ();
  eh_reissue_if reissue_if ();
  eh_busy_if busy_if ();
  eh_trk_ctl_if ctl_if ();
  eh_walk_trk_if walk_if ();

  eh_tracker_table u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .alloc  (alloc_if.tracker),
      .reissue(reissue_if.tracker),
      .busy   (busy_if.tracker),
      .ctl    (ctl_if.tracker),
      .walk   (walk_if.tracker)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Same-line order is kept as a rank per entry. An entry waits while an open entry of its line has a
  // smaller rank. Allocations take increasing ranks and a victim takes one below the smallest of its line.
  // A victim decided in F2 is opened one cycle later and counts as taken from its F2 cycle on.
  bit m_open[NUM_TRK];
  trk_req_t m_req[NUM_TRK];
  bit m_internal[NUM_TRK];
  longint m_rank[NUM_TRK];
  bit m_holds[NUM_TRK];
  int m_way[NUM_TRK];
  bit m_parked[NUM_TRK];
  bit m_ready[NUM_TRK];
  bit m_watch[NUM_TRK];
  bit m_holders[NUM_TRK];
  bit m_done[NUM_TRK];  // looked up and went on, the engine may close it
  bit m_park_int[NUM_TRK];  // parked for want of an internal entry
  bit m_woken[NUM_TRK];  // woken for an internal entry, not looked up yet
  bit m_wake_event;
  bit m_wake_passed;  // the wake event comes from a hand-on only
  int m_wake_last;
  bit m_pend;  // victim decided last cycle, opened this cycle
  int m_pend_trk;
  logic [LINE_ADDR_W-1:0] m_pend_line;
  logic [NUM_WAYS-1:0] m_busy;
  longint m_next_rank;
  int m_rr_last;
  bit m_offer;  // re-issue choice registered last cycle
  int m_offer_trk;
  bit m_reclaim[NUM_TRK];
  bit m_err_park[NUM_TRK];  // parked on an all-ERR set
  bit m_rsv;  // an entry is reserved for the next reclaim
  int m_rsv_trk;

  function automatic logic [LINE_ADDR_W-1:0] m_line(int i);
    return line_of(m_req[i].addr);
  endfunction

  function automatic bit m_waiting(int i);
    if (!m_open[i]) return 1'b0;
    for (int j = 0; j < NUM_TRK; j++) begin
      if (j != i && m_open[j] && m_line(j) == m_line(i) && m_rank[j] < m_rank[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int m_agent_held();
    int n = 0;
    for (int i = 0; i < NUM_TRK; i++) if (m_open[i] && !m_internal[i]) n++;
    return n;
  endfunction

  function automatic int m_internal_held();
    int n = 0;
    for (int i = 0; i < NUM_TRK; i++) if (m_open[i] && m_internal[i]) n++;
    return n;
  endfunction

  function automatic bit m_free(int i);
    return !m_open[i] && !(m_pend && m_pend_trk == i) && !(m_rsv && m_rsv_trk == i);
  endfunction

  function automatic int m_reclaims();
    int n = int'(m_rsv);
    for (int i = 0; i < NUM_TRK; i++) if (m_open[i] && m_reclaim[i]) n++;
    return n;
  endfunction

  function automatic bit m_any_err_park();
    for (int i = 0; i < NUM_TRK; i++) if (m_err_park[i]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int m_lowest_free();
    for (int i = 0; i < NUM_TRK; i++) if (m_free(i)) return i;
    return -1;
  endfunction

  function automatic int m_highest_free();
    for (int i = NUM_TRK - 1; i >= 0; i--) if (m_free(i)) return i;
    return -1;
  endfunction

  function automatic int m_agent_slots();
    return AGENT_TRK - m_agent_held();
  endfunction

  function automatic bit m_int_free_valid();
    return m_internal_held() + int'(m_pend) + int'(m_rsv) < INTERNAL_TRK;
  endfunction

  // the offer made last cycle, valid while its entry is still ready
  function automatic int m_reissue_trk();
    if (m_offer && m_ready[m_offer_trk]) return m_offer_trk;
    return -1;
  endfunction

  // next offer: the first ready entry after the last one taken, other than the one on offer
  function automatic int m_reissue_choice();
    for (int k = 1; k <= NUM_TRK; k++) begin
      int i = (m_rr_last + k) % NUM_TRK;
      if (m_ready[i] && !(m_offer && i == m_offer_trk)) return i;
    end
    return -1;
  endfunction

  function automatic void m_reset();
    for (int i = 0; i < NUM_TRK; i++) begin
      m_open[i]     = 0;
      m_internal[i] = 0;
      m_holds[i]    = 0;
      m_parked[i]   = 0;
      m_ready[i]    = 0;
      m_watch[i]    = 0;
      m_holders[i]  = 0;
      m_done[i]     = 0;
      m_park_int[i] = 0;
      m_woken[i]    = 0;
      m_rank[i]     = 0;
      m_req[i]      = '0;
      m_reclaim[i]  = 0;
      m_err_park[i] = 0;
    end
    m_rsv         = 0;
    m_rsv_trk     = 0;
    m_wake_event  = 0;
    m_wake_passed = 0;
    m_wake_last   = NUM_TRK - 1;
    m_pend        = 0;
    m_pend_trk    = 0;
    m_pend_line   = '0;
    m_busy        = '0;
    m_next_rank   = 1;
    m_rr_last     = NUM_TRK - 1;
    m_offer       = 0;
    m_offer_trk   = 0;
  endfunction

  // ---------------------------------------------------------------------------
  // STIMULUS STATE
  // ---------------------------------------------------------------------------
  phase_e phase;
  int cycle;
  int errors;
  int checks;
  bit allocs_on;
  int p_close;  // per mille, per closable entry and cycle
  int p_int_close;  // per mille, per internal entry and cycle
  int p_alloc;  // percent
  int p_take;  // percent, F0 takes an offered re-issue
  int p_no_way;  // percent of lookups that go on without holding a way
  int p_relook;  // per mille per cycle
  int p_park_err;  // percent of parks on an all-ERR set
  int p_reclaim;  // percent of cycles with a reserved entry that open a reclaim
  int p_clear_end;  // per mille per cycle
  bit sweeping;

  // filter pipeline stand-in
  bit p_f1_valid;
  int p_f1_trk;
  bit p_f2_valid;
  int p_f2_trk;
  bit p_f3_valid;
  logic [SET_W-1:0] p_f3_set;

  // this cycle's inputs
  bit in_fire;
  int in_alloc_trk;
  trk_req_t in_req;
  bit in_take;
  int in_take_trk;
  bit in_reissue_valid;
  int in_reissue_trk;
  int in_reissue_next;
  bit in_close[NUM_TRK];
  bit in_decided;
  int in_decided_trk;
  int in_decided_way;
  bit in_park;
  int in_park_trk;
  bit in_victim;
  int in_victim_trk;
  logic [LINE_ADDR_W-1:0] in_victim_line;
  bit in_int_free;  // int_free_valid as the engine saw it in this F2 cycle
  bit in_f1_valid;
  logic [SET_W-1:0] in_f1_set;
  bit in_relook[NUM_TRK];
  bit in_park_err;
  bit in_open;  // reclaim opens on the reserved entry
  logic [LINE_ADDR_W-1:0] in_open_line;
  bit in_clear_end;
  bit in_walk_valid;
  logic [SET_W-1:0] in_walk_set;

  // scenario counters, each must be reached
  int c_release;
  int c_release_in_f1;
  int c_chain3;
  int c_cancel;
  int c_victim;
  int c_victim_chain;
  int c_victim_ready_head;
  int c_victim_on_release;
  int c_victim_pair;
  int c_alloc_at_victim_open;
  int c_park;
  int c_park_release;
  int c_park_no_internal;
  int c_int_wake;
  int c_wake_passed;
  int c_wake_after_pass;
  int c_multi_close;
  int c_slots_zero;
  int c_int_full;
  int c_reissue_stall;
  int c_all_busy;
  int c_resets;
  int c_relook;
  int c_err_park;
  int c_err_wake;
  int c_reclaim;
  int c_reclaim_chain;
  int c_reclaim_limit;  // sweeping, reservation free, but two reclaims open
  int c_rsv_drop;
  int c_walk_busy;

  function automatic logic [SET_W-1:0] pool_set(int k);
    case (k)
      0:       return 12'h005;
      1:       return 12'h6a9;
      default: return 12'hf30;
    endcase
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] make_line(logic [SET_W-1:0] set, int tag);
    return {TAG_W'(tag + 1), set};
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] pick_line();
    case (phase)
      PH_HOT_SET:  return make_line(pool_set(0), $urandom_range(MAX_TAGS - 1));
      PH_ONE_LINE: return make_line(pool_set(1), $urandom_range(1));
      default:     return make_line(pool_set($urandom_range(NUM_SETS_USED - 1)), $urandom_range(5));
    endcase
  endfunction

  function automatic trk_req_t random_req(logic [LINE_ADDR_W-1:0] line);
    trk_req_t r;
    r.op          = trk_op_e'($urandom_range(7));
    r.agent       = AGENT_W'($urandom_range(NUM_AGENTS - 1));
    r.txn_id      = TXN_W'($urandom);
    r.addr        = {line, OFFSET_W'($urandom)};
    r.allow_retry = 1'($urandom);
    r.atomic_op   = atomic_op_e'($urandom_range(6));
    r.atomic_size = 1'($urandom);
    r.io_full     = 1'($urandom);
    return r;
  endfunction

  function automatic bit set_locked(logic [SET_W-1:0] set);
    if (p_f1_valid && set_of(m_line(p_f1_trk)) == set) return 1'b1;
    if (p_f2_valid && set_of(m_line(p_f2_trk)) == set) return 1'b1;
    if (p_f3_valid && p_f3_set == set) return 1'b1;
    return 1'b0;
  endfunction

  // A victim line has no entry that holds a way or is itself a victim. An entry that went on without a
  // way is let through and closed in the next cycle, when the victim is entered, so that a victim also
  // meets a chain head released in its entry cycle.
  function automatic bit victim_ok(logic [LINE_ADDR_W-1:0] line);
    for (int j = 0; j < NUM_TRK; j++) begin
      if (m_open[j] && !in_close[j] && m_line(j) == line && (m_holds[j] || m_internal[j])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit line_has_open(logic [LINE_ADDR_W-1:0] line);
    for (int j = 0; j < NUM_TRK; j++) if (m_open[j] && m_line(j) == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int random_free_way(logic [NUM_WAYS-1:0] busy_ways);
    int w;
    do w = $urandom_range(NUM_WAYS - 1); while (busy_ways[w]);
    return w;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS
  // ---------------------------------------------------------------------------
  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic check_outputs();
    int exp_trk;
    checks++;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (ctl_if.open[i] !== m_open[i])
        fail($sformatf("open[%0d] is %b, model %b", i, ctl_if.open[i], m_open[i]));
      if (ctl_if.waiting[i] !== m_waiting(i)) begin
        fail($sformatf("waiting[%0d] is %b, model %b", i, ctl_if.waiting[i], m_waiting(i)));
      end
      if (m_open[i] && ctl_if.entry[i] !== m_req[i])
        fail($sformatf("entry[%0d] differs from the model", i));
    end
    if (alloc_if.agent_slots !== (TRK_W + 1)'(m_agent_slots())) begin
      fail($sformatf("agent_slots %0d, model %0d", alloc_if.agent_slots, m_agent_slots()));
    end
    if (m_agent_slots() > 0 && alloc_if.trk !== TRK_W'(m_lowest_free())) begin
      fail($sformatf("alloc trk %0d, model %0d", alloc_if.trk, m_lowest_free()));
    end
    if (ctl_if.int_free_valid !== m_int_free_valid()) begin
      fail($sformatf("int_free_valid %b, model %b", ctl_if.int_free_valid, m_int_free_valid()));
    end
    if (m_int_free_valid() && ctl_if.int_free_trk !== TRK_W'(m_highest_free())) begin
      fail($sformatf("int_free_trk %0d, model %0d", ctl_if.int_free_trk, m_highest_free()));
    end
    exp_trk = m_reissue_trk();
    if (reissue_if.valid !== (exp_trk >= 0))
      fail($sformatf("reissue valid %b, model %0d", reissue_if.valid, exp_trk));
    if (exp_trk >= 0) begin
      if (reissue_if.trk !== TRK_W'(exp_trk))
        fail($sformatf("reissue trk %0d, model %0d", reissue_if.trk, exp_trk));
      if (reissue_if.req !== m_req[exp_trk]) fail("reissue req differs from the model");
    end
    if (busy_if.f2_busy_ways !== m_busy)
      fail($sformatf("busy ways %b, model %b", busy_if.f2_busy_ways, m_busy));
    if (walk_if.free_valid !== m_rsv) fail($sformatf("free_valid %b, model %b", walk_if.free_valid, m_rsv));
    if (walk_if.victim_open !== m_pend)
      fail($sformatf("victim_open %b, model %b", walk_if.victim_open, m_pend));
    if (walk_if.err_parked !== m_any_err_park())
      fail($sformatf("err_parked %b, model %b", walk_if.err_parked, m_any_err_park()));
    if (m_reclaims() > 2) fail("more than two reclaim entries");
  endtask

  // outputs that follow this cycle's inputs
  task automatic check_same_cycle();
    logic [NUM_WAYS-1:0] want;
    want = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (in_walk_valid && m_open[i] && !in_close[i] && m_holds[i] && set_of(m_line(i)) == in_walk_set)
        want[m_way[i]] = 1;
    end
    if (want != '0) c_walk_busy++;
    if (walk_if.busy_ways !== want) fail($sformatf("walk busy ways %b, model %b", walk_if.busy_ways, want));
    if (ctl_if.reclaim_valid !== in_open ||
        (in_open && (ctl_if.reclaim_trk !== TRK_W'(m_rsv_trk) || ctl_if.reclaim_line !== in_open_line)))
      fail($sformatf("reclaim %b trk %0d line %h, model %b %0d %h", ctl_if.reclaim_valid,
                     ctl_if.reclaim_trk, ctl_if.reclaim_line, in_open, m_rsv_trk, in_open_line));
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic generate_inputs();
    int n_close;

    in_fire          = 0;
    in_take          = 0;
    in_decided       = 0;
    in_park          = 0;
    in_victim        = 0;
    in_park_err      = 0;
    in_open          = 0;
    in_clear_end     = sweeping ? 0 : ($urandom_range(999) < p_clear_end);
    in_walk_valid    = $urandom_range(1) == 1;
    in_walk_set      = pool_set($urandom_range(NUM_SETS_USED - 1));
    in_int_free      = m_int_free_valid();
    in_reissue_trk   = m_reissue_trk();
    in_reissue_valid = in_reissue_trk >= 0;
    in_reissue_next  = m_reissue_choice();

    // ENGINE CLOSES
    // An entry on offer for re-issue still waits for its lookup, so the engine does not close it. Closing it
    // in the cycle F0 takes it would send a closed tracker down the pipeline.
    n_close          = 0;
    for (int i = 0; i < NUM_TRK; i++) begin
      bit in_pipe;
      in_pipe = (p_f1_valid && p_f1_trk == i) || (p_f2_valid && p_f2_trk == i) ||
          (in_reissue_valid && in_reissue_trk == i);
      in_close[i] = m_open[i] && (m_done[i] || m_internal[i]) && !m_waiting(i) && !in_pipe &&
          ($urandom_range(999) < (m_internal[i] ? p_int_close : p_close));
      if (m_pend && m_open[i] && m_done[i] && !m_internal[i] && m_line(
              i
          ) == m_pend_line && !m_waiting(
              i
          ) && !in_pipe) begin
        in_close[i] = 1;
      end
      if (in_close[i]) n_close++;
    end
    if (n_close > 1) c_multi_close++;

    // F1 BUSY REQUEST
    in_f1_valid = p_f1_valid;
    in_f1_set   = p_f1_valid ? set_of(m_line(p_f1_trk)) : '0;

    // F2 DECISION
    if (p_f2_valid) begin
      int t;
      int r;
      t = p_f2_trk;
      r = $urandom_range(99);
      if (m_waiting(t)) begin
        c_cancel++;
      end else if (r < p_no_way) begin
        m_done[t] = 1;
      end else if (m_busy == '1) begin
        c_all_busy++;
        in_park     = 1;
        in_park_trk = t;
        in_park_err = $urandom_range(99) < p_park_err;
      end else if (r < 50) begin
        in_decided     = 1;
        in_decided_trk = t;
        in_decided_way = random_free_way(m_busy);
        m_done[t]      = 1;
      end else if (!m_int_free_valid() || $urandom_range(99) < p_park_err / 4) begin
        in_park     = 1;
        in_park_trk = t;
        in_park_err = m_int_free_valid() || $urandom_range(99) < p_park_err;
        if (!in_park_err) c_park_no_internal++;
      end else begin
        logic [LINE_ADDR_W-1:0] cand[$];
        logic [LINE_ADDR_W-1:0] busy_cand[$];
        in_decided     = 1;
        in_decided_trk = t;
        in_decided_way = random_free_way(m_busy);
        m_done[t]      = 1;
        for (int k = 0; k < MAX_TAGS; k++) begin
          logic [LINE_ADDR_W-1:0] l;
          l = make_line(set_of(m_line(t)), k);
          if (l != m_line(t) && victim_ok(l)) begin
            cand.push_back(l);
            if (line_has_open(l)) busy_cand.push_back(l);
          end
        end
        if (busy_cand.size() > 0 && $urandom_range(1) == 1) begin
          in_victim      = 1;
          in_victim_line = busy_cand[$urandom_range(busy_cand.size()-1)];
        end else if (cand.size() > 0) begin
          in_victim      = 1;
          in_victim_line = cand[$urandom_range(cand.size()-1)];
        end
        if (in_victim) begin
          in_victim_trk = m_highest_free();
          if (m_pend) c_victim_pair++;
        end
      end
    end

    // RECLAIM
    // The walker opens the reserved entry for a line that no entry holds, while it holds the set.
    if (m_rsv && !m_pend && !in_victim_pending_line() && $urandom_range(99) < p_reclaim) begin
      logic [LINE_ADDR_W-1:0] l;
      l = make_line(pool_set($urandom_range(NUM_SETS_USED - 1)), $urandom_range(MAX_TAGS - 1));
      if (victim_ok(l) && !set_locked(set_of(l)) && !(in_victim && set_of(in_victim_line) == set_of(l))) begin
        in_open      = 1;
        in_open_line = l;
      end
    end

    // RELOOK
    for (int i = 0; i < NUM_TRK; i++) begin
      bit in_pipe;
      in_pipe = (p_f1_valid && p_f1_trk == i) || (p_f2_valid && p_f2_trk == i);
      in_relook[i] = m_open[i] && m_done[i] && !m_internal[i] && !in_close[i] && !in_pipe &&
          !m_waiting(i) && !m_ready[i] && !m_parked[i] && !m_park_int[i] &&
          !(in_reissue_valid && in_reissue_trk == i) && $urandom_range(999) < p_relook;
      if (in_relook[i]) begin
        c_relook++;
        m_done[i] = 0;
      end
    end

    // F0 RE-ISSUE BEFORE ALLOCATION
    if (in_reissue_valid) begin
      in_take = !set_locked(set_of(m_line(in_reissue_trk))) && $urandom_range(99) < p_take;
      if (!in_take) c_reissue_stall++;
      in_take_trk = in_reissue_trk;
    end

    alloc_if.valid = 0;
    if (allocs_on && m_agent_slots() > 0 && $urandom_range(99) < p_alloc) begin
      alloc_if.valid = 1;
    end
    in_req = random_req(pick_line());
    alloc_if.f0_ready = !in_take && !set_locked(set_of(line_of(in_req.addr))) &&
        !(in_open && set_of(in_open_line) == set_of(line_of(in_req.addr))) && $urandom_range(9) != 0;

    alloc_if.req = in_req;
    in_fire = alloc_if.valid && alloc_if.f0_ready;
    in_alloc_trk = m_lowest_free();
    if (in_fire && m_pend) c_alloc_at_victim_open++;

    // DRIVE
    reissue_if.ready     = in_take;
    busy_if.f1_valid     = in_f1_valid;
    busy_if.f1_set       = in_f1_set;
    ctl_if.decided_valid = in_decided;
    ctl_if.decided_trk   = TRK_W'(in_decided_trk);
    ctl_if.decided_way   = WAY_W'(in_decided_way);
    ctl_if.park_valid    = in_park;
    ctl_if.park_trk      = TRK_W'(in_park_trk);
    ctl_if.victim_valid  = in_victim;
    ctl_if.victim_line   = in_victim_line;
    ctl_if.victim_way    = WAY_W'(in_decided_way);
    ctl_if.park_err      = in_park_err;
    for (int i = 0; i < NUM_TRK; i++) ctl_if.close[i] = in_close[i];
    for (int i = 0; i < NUM_TRK; i++) ctl_if.relook[i] = in_relook[i];
    walk_if.set_valid    = in_walk_valid;
    walk_if.set          = in_walk_set;
    walk_if.sweeping     = sweeping;
    walk_if.open         = in_open;
    walk_if.line         = in_open ? in_open_line : LINE_ADDR_W'($urandom);
    walk_if.clear_end    = in_clear_end;
    #1;
    check_same_cycle();
  endtask

  // a reclaim never opens in the cycle a victim opens
  function automatic bit in_victim_pending_line();
    return m_pend;
  endfunction

  task automatic drive_idle();
    alloc_if.valid       = 0;
    alloc_if.req         = '0;
    alloc_if.f0_ready    = 0;
    reissue_if.ready     = 0;
    busy_if.f1_valid     = 0;
    busy_if.f1_set       = '0;
    ctl_if.decided_valid = 0;
    ctl_if.decided_trk   = '0;
    ctl_if.decided_way   = '0;
    ctl_if.park_valid    = 0;
    ctl_if.park_trk      = '0;
    ctl_if.victim_valid  = 0;
    ctl_if.victim_line   = '0;
    ctl_if.victim_way    = '0;
    ctl_if.close         = '0;
    ctl_if.relook        = '0;
    ctl_if.park_err      = 0;
    walk_if.set_valid    = 0;
    walk_if.set          = '0;
    walk_if.sweeping     = 0;
    walk_if.open         = 0;
    walk_if.line         = '0;
    walk_if.clear_end    = 0;
    in_open              = 0;
    in_walk_valid        = 0;
  endtask

  // ---------------------------------------------------------------------------
  // MODEL STEP
  // ---------------------------------------------------------------------------
  task automatic model_step();
    bit                  prev_waiting    [NUM_TRK];
    bit                  closed_waiting  [NUM_TRK];
    bit                  release_all;
    bit                  way_park;
    bit                  wake_next;
    bit                  opened;
    bit                  internal_closed;
    int                  opened_trk;
    bit                  holders_next    [NUM_TRK];
    logic [NUM_WAYS-1:0] busy_next;
    bit                  rsv_take;
    bit                  rsv_drop;
    int                  rsv_new_trk;

    // reclaim reservation, from the state at the start of the cycle
    rsv_take    = sweeping && !m_rsv && !in_victim && m_int_free_valid() && m_reclaims() < 2;
    rsv_drop    = m_rsv && !sweeping && !in_open;
    rsv_new_trk = m_highest_free();
    if (sweeping && !m_rsv && !in_victim && m_int_free_valid() && m_reclaims() >= 2) c_reclaim_limit++;
    if (rsv_drop) c_rsv_drop++;

    // busy ways of the F1 set, closing entries excluded
    busy_next = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      holders_next[i] = in_f1_valid && m_open[i] && !in_close[i] && m_holds[i] &&
          set_of(m_line(i)) == in_f1_set;
      if (holders_next[i]) busy_next[m_way[i]] = 1;
    end

    // only a lookup parked while int_free_valid was high waits on busy ways
    way_park        = in_park && (in_int_free || in_park_err);
    release_all     = 0;
    wake_next       = 0;
    internal_closed = 0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (in_close[i] && (m_watch[i] || (way_park && m_holders[i]))) release_all = 1;
      if (in_close[i] && m_internal[i]) begin
        wake_next       = 1;
        internal_closed = 1;
      end
      if (rsv_drop) begin
        wake_next       = 1;
        internal_closed = 1;
      end
      prev_waiting[i] = m_waiting(i);
    end

    // A woken lookup that takes no internal entry in F2 hands its wake on.
    if (p_f2_valid && m_woken[p_f2_trk]) begin
      if (!in_victim && !(in_park && !in_park_err && !in_int_free)) begin
        wake_next = 1;
        c_wake_passed++;
      end
      m_woken[p_f2_trk] = 0;
    end

    // one lookup parked for an internal entry is woken, round robin
    if (m_wake_event) begin
      for (int k = 1; k <= NUM_TRK; k++) begin
        int i = (m_wake_last + k) % NUM_TRK;
        if (m_park_int[i]) begin
          m_park_int[i] = 0;
          m_woken[i]    = 1;
          m_ready[i]    = 1;
          m_wake_last   = i;
          c_int_wake++;
          if (m_wake_passed) c_wake_after_pass++;
          break;
        end
      end
    end

    // closes
    for (int i = 0; i < NUM_TRK; i++) begin
      if (in_close[i]) begin
        m_open[i]     = 0;
        m_internal[i] = 0;
        m_holds[i]    = 0;
        m_parked[i]   = 0;
        m_ready[i]    = 0;
        m_watch[i]    = 0;
        m_done[i]     = 0;
        m_park_int[i] = 0;
        m_woken[i]    = 0;
        m_reclaim[i]  = 0;
        m_err_park[i] = 0;
      end
    end

    for (int i = 0; i < NUM_TRK; i++) closed_waiting[i] = m_waiting(i);

    // victim of the last cycle goes in front of its line
    if (m_pend) begin
      longint rank;
      bit     found;
      found = 0;
      rank  = 0;
      for (int j = 0; j < NUM_TRK; j++) begin
        if (m_open[j] && m_line(j) == m_pend_line && (!found || m_rank[j] < rank)) begin
          rank  = m_rank[j];
          found = 1;
        end
      end
      if (found) begin
        rank = rank - 1;
        c_victim_chain++;
      end else begin
        rank = m_next_rank++;
      end
      c_victim++;
      m_open[m_pend_trk]     = 1;
      m_internal[m_pend_trk] = 1;
      m_req[m_pend_trk]      = '0;
      m_req[m_pend_trk].op   = TOP_VICTIM;
      m_req[m_pend_trk].addr = {m_pend_line, OFFSET_W'(0)};
      m_rank[m_pend_trk]     = rank;
      m_done[m_pend_trk]     = 1;
    end
    opened      = m_pend;
    opened_trk  = m_pend_trk;

    // reclaim opened on the reserved entry, in front of its line like a victim
    if (in_open) begin
      longint rank;
      bit     found;
      found = 0;
      rank  = 0;
      for (int j = 0; j < NUM_TRK; j++) begin
        if (m_open[j] && m_line(j) == in_open_line && (!found || m_rank[j] < rank)) begin
          rank  = m_rank[j];
          found = 1;
        end
      end
      if (found) begin
        rank = rank - 1;
        c_reclaim_chain++;
      end else begin
        rank = m_next_rank++;
      end
      c_reclaim++;
      m_open[m_rsv_trk]     = 1;
      m_internal[m_rsv_trk] = 1;
      m_reclaim[m_rsv_trk]  = 1;
      m_req[m_rsv_trk]      = '0;
      m_req[m_rsv_trk].op   = TOP_RECLAIM;
      m_req[m_rsv_trk].addr = {in_open_line, OFFSET_W'(0)};
      m_rank[m_rsv_trk]     = rank;
      m_done[m_rsv_trk]     = 1;
      m_holds[m_rsv_trk]    = 0;
      m_parked[m_rsv_trk]   = 0;
      m_ready[m_rsv_trk]    = 0;
      m_watch[m_rsv_trk]    = 0;
      m_park_int[m_rsv_trk] = 0;
      m_woken[m_rsv_trk]    = 0;
      m_err_park[m_rsv_trk] = 0;
      opened                = 1;
      opened_trk            = m_rsv_trk;
      m_rsv                 = 0;
    end
    if (rsv_take) begin
      m_rsv     = 1;
      m_rsv_trk = rsv_new_trk;
    end else if (rsv_drop) begin
      m_rsv = 0;
    end

    m_pend      = in_victim;
    m_pend_trk  = in_victim_trk;
    m_pend_line = in_victim_line;

    if (in_fire) begin
      m_open[in_alloc_trk]     = 1;
      m_req[in_alloc_trk]      = in_req;
      m_rank[in_alloc_trk]     = m_next_rank++;
      m_internal[in_alloc_trk] = 0;
      m_holds[in_alloc_trk]    = 0;
      m_parked[in_alloc_trk]   = 0;
      m_ready[in_alloc_trk]    = 0;
      m_watch[in_alloc_trk]    = 0;
      m_done[in_alloc_trk]     = 0;
      m_park_int[in_alloc_trk] = 0;
      m_woken[in_alloc_trk]    = 0;
    end

    if (in_decided) begin
      m_holds[in_decided_trk] = 1;
      m_way[in_decided_trk]   = in_decided_way;
    end

    // parking and its release
    if (in_park) begin
      if (way_park) begin
        m_parked[in_park_trk]   = 1;
        m_err_park[in_park_trk] = in_park_err;
        if (in_park_err) c_err_park++;
      end else begin
        m_park_int[in_park_trk] = 1;
      end
      c_park++;
    end
    for (int i = 0; i < NUM_TRK; i++) begin
      if (release_all) begin
        if (m_parked[i]) begin
          m_parked[i]   = 0;
          m_ready[i]    = 1;
          m_err_park[i] = 0;
          c_park_release++;
        end
        m_watch[i] = 0;
      end else begin
        if (in_clear_end && m_parked[i] && m_err_park[i]) begin
          m_parked[i]   = 0;
          m_ready[i]    = 1;
          m_err_park[i] = 0;
          c_err_wake++;
        end
        if (way_park && m_holders[i] && m_open[i]) m_watch[i] = 1;
      end
    end

    for (int i = 0; i < NUM_TRK; i++) if (in_relook[i]) m_ready[i] = 1;
    if (in_take) m_ready[in_take_trk] = 0;

    // chain changes
    for (int i = 0; i < NUM_TRK; i++) begin
      bit now_waiting;
      bit is_new;
      now_waiting = m_waiting(i);
      is_new      = (in_fire && i == in_alloc_trk) || (opened && i == opened_trk);
      if (!m_open[i] || is_new) continue;
      if (prev_waiting[i] && !closed_waiting[i] && now_waiting) c_victim_on_release++;
      if (prev_waiting[i] && !now_waiting) begin
        c_release++;
        if (p_f1_valid && p_f1_trk == i) c_release_in_f1++;
        else m_ready[i] = 1;
      end else if (!prev_waiting[i] && now_waiting) begin
        if (m_ready[i]) c_victim_ready_head++;
        if (m_woken[i]) begin
          wake_next = 1;
          c_wake_passed++;
        end
        m_ready[i]    = 0;
        m_parked[i]   = 0;
        m_park_int[i] = 0;
        m_woken[i]    = 0;
        m_err_park[i] = 0;
      end
    end
    m_wake_passed = wake_next && !internal_closed;
    m_wake_event  = wake_next;
    if (in_fire) begin
      int len = 0;
      for (int j = 0; j < NUM_TRK; j++) if (m_open[j] && m_line(j) == line_of(in_req.addr)) len++;
      if (len >= 3) c_chain3++;
    end

    // round robin
    if (in_take) m_rr_last = in_take_trk;
    if (!in_reissue_valid || in_take) begin
      m_offer     = in_reissue_next >= 0;
      m_offer_trk = m_offer ? in_reissue_next : 0;
    end

    m_busy = busy_next;
    for (int i = 0; i < NUM_TRK; i++) m_holders[i] = holders_next[i];

    // filter pipeline stand-in
    p_f3_valid = p_f2_valid;
    p_f3_set   = p_f2_valid ? set_of(m_line(p_f2_trk)) : '0;
    p_f2_valid = p_f1_valid;
    p_f2_trk   = p_f1_trk;
    p_f1_valid = in_take || in_fire;
    p_f1_trk   = in_take ? in_take_trk : in_alloc_trk;

    if (m_agent_slots() == 0) c_slots_zero++;
    if (m_internal_held() == INTERNAL_TRK) c_int_full++;
  endtask

  task automatic pipeline_reset();
    p_f1_valid = 0;
    p_f2_valid = 0;
    p_f3_valid = 0;
    p_f1_trk   = 0;
    p_f2_trk   = 0;
    p_f3_set   = '0;
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic run_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      rst_n = 1;
      generate_inputs();
      model_step();
    end
  endtask

  task automatic apply_reset(int n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      check_outputs();
      rst_n = 0;
      drive_idle();
      m_reset();
      pipeline_reset();
    end
  endtask

  // request offered in the first cycle out of reset
  task automatic first_cycle_alloc();
    @(negedge clk);
    cycle++;
    check_outputs();
    rst_n = 1;
    generate_inputs();
    alloc_if.valid    = 1;
    alloc_if.f0_ready = 1;
    in_fire           = 1;
    in_req            = alloc_if.req;
    in_alloc_trk      = m_lowest_free();
    model_step();
  endtask

  task automatic set_phase(phase_e p, int alloc_pct, int close_pm, int take_pct);
    phase       = p;
    p_alloc     = alloc_pct;
    p_close     = close_pm;
    p_int_close = 4 * close_pm;
    p_take      = take_pct;
    allocs_on   = (p != PH_DRAIN);
    p_no_way    = (p == PH_HOT_SET) ? 5 : 20;
    p_relook    = 3;
    p_park_err  = 20;
    p_reclaim   = 30;
    p_clear_end = 4;
  endtask

  task automatic drain();
    int n = 0;
    set_phase(PH_DRAIN, 0, 60, 90);
    while (n < CLOSE_TIMEOUT) begin
      bit any;
      any = 0;
      for (int i = 0; i < NUM_TRK; i++) any |= m_open[i];
      if (!any) break;
      run_cycles(1);
      n++;
    end
    if (n >= CLOSE_TIMEOUT) fail("entries still open after the drain, lost release");
  endtask

  task automatic require(int count, string what);
    if (count == 0) fail($sformatf("scenario never reached: %s", what));
  endtask

  initial begin
    errors = 0;
    checks = 0;
    cycle  = 0;
    rst_n  = 0;
    drive_idle();
    m_reset();
    pipeline_reset();
    alloc_if.init_done = 1;
    sweeping = 0;
    set_phase(PH_WIDE, 60, 40, 80);

    apply_reset(4);
    first_cycle_alloc();

    // RANDOM, WIDE POOL
    set_phase(PH_WIDE, 60, 40, 80);
    run_cycles(3000);

    // BUSY WAYS AND PARKING IN ONE SET
    set_phase(PH_HOT_SET, 70, 15, 70);
    run_cycles(3000);

    // LONG CHAINS ON TWO LINES
    set_phase(PH_ONE_LINE, 80, 60, 80);
    run_cycles(2000);

    // FILL AGENT AND INTERNAL ENTRIES
    set_phase(PH_FILL, 90, 0, 80);
    run_cycles(300);
    set_phase(PH_WIDE, 60, 40, 80);
    run_cycles(500);

    // FEW INTERNAL CLOSES, MANY LOOKUPS PARKED FOR ONE
    set_phase(PH_WIDE, 70, 40, 80);
    p_int_close = 8;
    run_cycles(3000);

    // SWEEP RECLAIMS BESIDE VICTIMS
    // The sweep starts and stops, so the reservation is taken, used and dropped.
    for (int k = 0; k < 6; k++) begin
      set_phase(k % 2 == 0 ? PH_WIDE : PH_HOT_SET, 60, 40, 80);
      sweeping = 1;
      p_reclaim = (k < 3) ? 60 : 10;
      run_cycles(600);
      sweeping = 0;
      run_cycles(200);
    end
    sweeping = 1;
    set_phase(PH_WIDE, 60, 40, 80);
    run_cycles(2000);
    sweeping = 0;

    // RESET IN MID-TRAFFIC
    set_phase(PH_HOT_SET, 70, 30, 70);
    run_cycles(400);
    apply_reset(3);
    c_resets++;
    first_cycle_alloc();
    run_cycles(2000);

    set_phase(PH_ONE_LINE, 70, 30, 60);
    run_cycles(1500);
    set_phase(PH_WIDE, 60, 40, 80);
    run_cycles(2000);
    drain();
    run_cycles(2);

    require(c_release, "chain successor released");
    require(c_release_in_f1, "successor released while its lookup is in F1");
    require(c_chain3, "chain of three");
    require(c_cancel, "lookup cancelled at F2");
    require(c_victim, "victim opened");
    require(c_victim_chain, "victim in front of a waiting chain");
    require(c_victim_ready_head, "victim in front of a released head");
    require(c_victim_on_release, "victim in front of a head released in the same cycle");
    require(c_victim_pair, "victims in two cycles in a row");
    require(c_alloc_at_victim_open, "allocation in the cycle a victim opens");
    require(c_park, "parked lookup");
    require(c_park_release, "parked lookup released");
    require(c_all_busy, "all ways busy");
    require(c_park_no_internal, "parked for want of an internal entry");
    require(c_int_wake, "lookup woken for an internal entry");
    require(c_wake_passed, "wake handed on");
    require(c_wake_after_pass, "lookup woken by a wake handed on");
    require(c_multi_close, "several closes in one cycle");
    require(c_slots_zero, "agent slots exhausted");
    require(c_int_full, "internal entries exhausted");
    require(c_reissue_stall, "re-issue held by F0");
    require(c_resets, "reset in mid-traffic");
    require(c_relook, "tracker queued for a second lookup");
    require(c_err_park, "lookup parked on an all-ERR set");
    require(c_err_wake, "all-ERR lookup woken by the end of a clear pass");
    require(c_reclaim, "reclaim opened");
    require(c_reclaim_chain, "reclaim in front of a waiting chain");
    require(c_reclaim_limit, "reservation held back by two open reclaims");
    require(c_rsv_drop, "reservation dropped when the sweep ends");
    require(c_walk_busy, "busy ways of a walked set");

    if (u_dut.u_tracker_table_sva.failures != 0) begin
      fail($sformatf(
           "%0d assertion failures in the bound checker", u_dut.u_tracker_table_sva.failures));
    end

    $display(
        "tb_tracker_table: %0d cycles, %0d checks, releases %0d, victims %0d (%0d on chains), parks %0d (%0d all busy)",
        cycle, checks, c_release, c_victim, c_victim_chain, c_park, c_all_busy);
    $display(
        "tb_tracker_table: %0d relooks, %0d ERR parks (%0d woken by a clear), %0d reclaims (%0d on chains), %0d held at two, %0d drops",
        c_relook, c_err_park, c_err_wake, c_reclaim, c_reclaim_chain, c_reclaim_limit, c_rsv_drop);
    if (errors == 0) begin
      $display("tb_tracker_table: PASS");
    end else begin
      $display("tb_tracker_table: FAIL (%0d errors)", errors);
      $fatal(1, "tb_tracker_table failed");
    end
    $finish;
  end

endmodule
