// Unit testbench of the snoop filter pipeline against a model of the filter contents.
module tb_filter_pipe;
  import eh_pkg::*;

  localparam int unsigned INIT_CYCLES = ROWS;
  localparam int unsigned CODE_BITS = FILTER_ENTRY_W + FILTER_ECC_W;
  localparam int unsigned PLRU_BITS = PLRU_W + 1;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned HOT_SETS = 8;
  localparam int unsigned HOT_TAGS = 12;
  localparam int unsigned GRID_SLACK = 4;
  localparam filter_entry_t ERR_ENTRY_TB = '{tag: '0, state: FST_ERR, presence: '1};

  typedef enum int {
    POLICY_DIRECTED,
    POLICY_RANDOM,
    POLICY_READ     // most lookups proceed and write nothing
  } policy_e;

  // contents of one set as the testbench expects them
  typedef struct {
    filter_entry_t            entry[NUM_WAYS];
    logic [FILTER_WORD_W-1:0] flips[NUM_WAYS];  // bits flipped in the array since the last write
    logic [PLRU_W-1:0]        tree;
    logic [PLRU_W:0]          tree_flips;
  } set_model_t;

  // a lookup between F0 and F3
  typedef struct packed {
    logic             valid;
    logic [SET_W-1:0] set;
    logic [TRK_W-1:0] trk;
    trk_req_t         req;
  } stage_t;

  // what F3 must do in the next cycle
  typedef struct packed {
    logic              bank_write;
    logic [BANK_W-1:0] bank;
    logic              ce;
    logic [WAY_W-1:0]  ce_way;
    logic              ue;
    logic [WAY_W-1:0]  ue_way;
    logic              plru_err;
    logic [SET_W-1:0]  set;
  } f3_expect_t;

  // what the walker must report after a row
  typedef struct packed {
    logic             ce;
    logic [WAY_W-1:0] ce_way;
    logic             ue;
    logic [WAY_W-1:0] ue_way;
    logic             plru_err;
    logic [SET_W-1:0] set;
  } walk_expect_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  eh_alloc_if alloc_if ();
  eh_reissue_if reissue_if ();
  eh_busy_if busy_if ();
  eh_f2_if f2_if ();
  eh_err_if err_if ();
  eh_walk_if walk_if ();
  eh_walk_trk_if walk_trk_if ();
  eh_inject_if inject_if ();

  eh_filter_pipe u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc_if.filter),
      .reissue (reissue_if.filter),
      .busy    (busy_if.filter),
      .f2      (f2_if.filter),
      .err     (err_if.filter),
      .walk    (walk_if.filter),
      .walk_trk(walk_trk_if.walker),
      .inject  (inject_if.filter)
  );

  assign alloc_if.agent_slots  = '0;
  assign err_if.lb_ue          = 1'b0;
  assign err_if.lb_ue_trk      = '0;
  assign err_if.mem_poison     = 1'b0;
  assign err_if.mem_poison_trk = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  set_model_t              model                                                       [int];
  stage_t                  stage                                                       [     1:3];
  f3_expect_t              f3_now;
  f3_expect_t              f3_next;
  policy_e                 policy;
  logic        [SET_W-1:0] hot_set                                                     [HOT_SETS];
  logic        [TAG_W-1:0] hot_tag                                                     [HOT_TAGS];

  int unsigned             cycle;
  int unsigned             init_cycles;
  logic                    checking;
  logic                    last_fire;
  int unsigned             last_fire_cycle;
  int unsigned             errors;
  int unsigned             resets;
  int unsigned             first_cycle_lookups;
  int unsigned             inits_completed;

  // coverage counters, each must be reached
  int unsigned             n_lookups;
  int unsigned             n_hits;
  int unsigned             n_victims;
  int unsigned             n_no_victim;
  int unsigned             n_busy_skips;
  int unsigned             n_reissues;
  int unsigned             n_alloc_past_reissue;  // allocations beside a held re-issue
  int unsigned             n_lock_stalls;
  int unsigned             n_bank_stalls;
  int unsigned             n_ce;
  int unsigned             n_ue;
  int unsigned             n_multi_ce;
  int unsigned             n_plru_err;
  int unsigned             n_cancel;
  int unsigned             n_park;
  int unsigned             n_err_hit_avoided;
  int unsigned             n_audits;

  // walker model
  logic        [ ROW_W-1:0] m_scrub_row[NUM_BANKS];
  logic                     m_pass_active;
  logic        [ SET_W-1:0] m_pass_set;
  logic                     m_pass_clear;
  logic [MAX_CLUSTERS-1:0]  m_pass_mask;
  logic                     m_clear_pend;
  logic [MAX_CLUSTERS-1:0]  m_swept;
  walk_expect_t             walk_now;
  stage_t                   f3_prev;  // lookup in F3 one cycle earlier
  logic [MAX_CLUSTERS-1:0]  done_now;
  logic                     clear_end_now;
  logic [LINE_ADDR_W-1:0]   reclaim_queue[$];
  logic [NUM_WAYS-1:0]      busy_seen[int];  // busy ways driven at each set's W1
  logic [MAX_CLUSTERS-1:0]  done_log[$];  // sweep_done masks in order
  int unsigned              clear_ends;
  logic                     inj_taken;
  int                       inj_expected;  // injections decided and not yet reported done
  logic                     inj_request;  // arm at the next falling edge
  logic                     inj_drop;
  int unsigned              grid_last;  // cycle of the first scrub_row checked
  int unsigned              grid_index;
  logic                     grid_strict;  // no lookups: rows must be exactly one period apart
  int unsigned              grid_rows;
  int unsigned              grid_passes;
  int unsigned              free_hold;  // cycles until the table stand-in reserves again
  int unsigned              p_free_gap;  // longest gap, cycles
  int unsigned              p_victim_open;  // percent
  int unsigned              p_walk_busy;  // percent of ways held busy at W1
  int unsigned              m_scrub_reads[NUM_BANKS];  // scrub rows read since reset
  logic                     m_redo[NUM_BANKS];  // a row cancelled in W2 is owed again
  logic        [ ROW_W-1:0] m_redo_row[NUM_BANKS];

  // scrub catch-up model, bank 0 against the grid of each bank
  logic                     cu_on;
  logic                     cu_exact;  // rows must keep the offset of the first read of their bank
  logic [NUM_BANKS-1:0]     cu_anchored;
  int unsigned              cu_anchor[NUM_BANKS];  // cycle of the first read of the bank
  int unsigned              cu_period;
  int unsigned              cu_due[NUM_BANKS];  // rows fallen due since the anchor
  int unsigned              cu_read[NUM_BANKS];  // rows read since the anchor
  int                       cu_owed;  // bank 0 rows due and not read, saturating at ROWS
  int unsigned              cu_rotated;  // bank 0 rows that fell due on a full count
  int unsigned              cu_last_rotate;
  int unsigned              cu_last_read;
  int unsigned              cu_worst_gap;  // longest wait between two bank 0 reads
  int                       cu_row_skew;  // scrub_row pulses less rows read by every bank
  int                       cu_skew_low;
  int                       cu_skew_high;
  int unsigned              cu_max_owed;
  int                       cu_worst_lag[NUM_BANKS];  // rows behind the grid, banks without lookups
  int unsigned              cu_off_grid;  // reads away from the offset of their bank
  string                    cu_off_note;
  int unsigned              cu_passes;
  int unsigned              cu_pass_cycle[$];
  logic                     clear_pass_last;
  int                       cu_skew_base;
  int unsigned              n_clear_gaps;  // clear_pass low between two clear passes
  int unsigned              n_shared_passes;

  int unsigned             n_walk_rows;
  int unsigned             n_walk_writes;
  int unsigned             n_scrub_ce;
  int unsigned             n_scrub_ue;
  int unsigned             n_scrub_plru;
  int unsigned             n_walk_after_lookup;
  int unsigned             n_lookup_after_walk;
  int unsigned             n_walk_stalls;
  int unsigned             n_reclaims;
  int unsigned             n_reclaim_refused;
  int unsigned             n_reclaim_busy;
  int unsigned             n_sweep_cleared;
  int unsigned             n_err_cleared;
  int unsigned             n_inject_f2;
  int unsigned             n_inject_walk;
  int unsigned             n_grid_checked;
  int unsigned             n_catchup_rows;
  int unsigned             n_clear_pass_cycles;
  int unsigned             n_cancel_w1;
  int unsigned             n_cancel_w2;
  int unsigned             n_dropped;
  int unsigned             n_redo_rows;
  int unsigned             n_claim_holds;
  int unsigned             n_yields;  // W2 rows cancelled for a lookup waiting on a walk write
  int unsigned             n_cancel_last_row;  // W1 cancels of the row that would end a row of every bank
  int unsigned             n_redo_beside;  // cycles with a bank's redo row in W1 and a row of the bank in W2
  int unsigned             n_redo_cancel_w1;  // redo rows cancelled again
  int unsigned             n_redo_cancel_w2;

  task automatic fail(input string msg);
    errors++;
    $error("tb_filter_pipe: cycle %0d: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  function automatic set_model_t empty_set();
    set_model_t m;
    for (int w = 0; w < NUM_WAYS; w++) begin
      m.entry[w] = '0;
      m.flips[w] = '0;
    end
    m.tree       = '0;
    m.tree_flips = '0;
    return m;
  endfunction

  function automatic set_model_t get_set(input logic [SET_W-1:0] set);
    if (model.exists(int'(set))) begin
      return model[int'(set)];
    end
    return empty_set();
  endfunction

  // Extended Hamming code written out from its definition: data bit i sits at the i-th position, counting
  // from 3, that is not a power of two, check bit k covers the positions with bit k set, and the last
  // check bit makes the whole word even.
  function automatic logic [FILTER_ECC_W-1:0] code_bits(input logic [FILTER_ENTRY_W-1:0] data);
    logic [FILTER_ECC_W-1:0] ecc;
    int                      pos;
    ecc = '0;
    pos = 3;
    for (int i = 0; i < FILTER_ENTRY_W; i++) begin
      while ((pos & (pos - 1)) == 0) begin
        pos++;
      end
      for (int k = 0; k < FILTER_ECC_W - 1; k++) begin
        if (pos[k]) begin
          ecc[k] = ecc[k] ^ data[i];
        end
      end
      pos++;
    end
    ecc[FILTER_ECC_W-1] = ^{data, ecc[FILTER_ECC_W-2:0]};
    return ecc;
  endfunction

  function automatic logic [FILTER_WORD_W-1:0] stored_word(input filter_entry_t entry);
    return {2'b00, code_bits(entry), entry};
  endfunction

  function automatic int popcount(input logic [FILTER_WORD_W-1:0] bits);
    int n = 0;
    for (int i = 0; i < CODE_BITS; i++) begin
      n += int'(bits[i]);
    end
    return n;
  endfunction

  // The tree is walked over way ranges: node n covers [low, low+width), its children are 2n+1 (lower
  // half) and 2n+2 (upper half), and a set node bit points at the upper half as the older one.
  function automatic int plru_choose(input logic [PLRU_W-1:0] tree,
                                     input logic [NUM_WAYS-1:0] cand);
    int node = 0;
    int low = 0;
    int width = NUM_WAYS;
    bit lower_has;
    bit upper_has;
    bit upper;
    if (cand == '0) begin
      return -1;
    end
    while (width > 1) begin
      lower_has = 0;
      upper_has = 0;
      for (int w = low; w < low + width / 2; w++) begin
        lower_has |= cand[w];
      end
      for (int w = low + width / 2; w < low + width; w++) begin
        upper_has |= cand[w];
      end
      upper = tree[node] ? upper_has : !lower_has;
      node  = 2 * node + (upper ? 2 : 1);
      if (upper) begin
        low += width / 2;
      end
      width /= 2;
    end
    return low;
  endfunction

  function automatic logic [PLRU_W-1:0] plru_touch(input logic [PLRU_W-1:0] tree, input int way);
    int node = 0;
    int low = 0;
    int width = NUM_WAYS;
    bit upper;
    while (width > 1) begin
      upper      = way >= low + width / 2;
      tree[node] = !upper;
      node       = 2 * node + (upper ? 2 : 1);
      if (upper) begin
        low += width / 2;
      end
      width /= 2;
    end
    return tree;
  endfunction

  // expected F2 lookup of the model, with the error classes of each way
  function automatic f2_lookup_t predict(
      input stage_t st, input logic [NUM_WAYS-1:0] busy_ways, output logic [NUM_WAYS-1:0] ce_ways,
      output logic [NUM_WAYS-1:0] ue_ways, output logic plru_bad);
    f2_lookup_t                lk;
    set_model_t                m;
    logic       [   TAG_W-1:0] tag;
    logic       [NUM_WAYS-1:0] valid_ways;
    int                        hits;
    int                        victim;

    m        = get_set(st.set);
    tag      = tag_of(line_of(st.req.addr));
    lk       = '0;
    lk.trk   = st.trk;
    lk.req   = st.req;
    hits     = 0;
    plru_bad = m.tree_flips != '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      ce_ways[w]    = popcount(m.flips[w]) == 1;
      ue_ways[w]    = popcount(m.flips[w]) == 2;
      valid_ways[w] = !ue_ways[w] && (m.entry[w].state == FST_S || m.entry[w].state == FST_U);
      lk.err_ways[w] = ue_ways[w] || m.entry[w].state == FST_ERR;
      if (!ue_ways[w] && m.entry[w].state == FST_I) begin
        lk.free_valid = 1'b1;
        lk.free_way   = WAY_W'(w);
      end
      if (valid_ways[w] && m.entry[w].tag == tag) begin
        hits++;
        lk.hit       = 1'b1;
        lk.hit_way   = WAY_W'(w);
        lk.hit_entry = m.entry[w];
      end
    end
    if (hits > 1) begin
      errors++;
      $error("tb_filter_pipe: model holds tag %h twice in set %h", tag, st.set);
    end
    victim = plru_choose(plru_bad ? '0 : m.tree, valid_ways & ~busy_ways);
    if (victim >= 0) begin
      lk.victim_valid = 1'b1;
      lk.victim_way   = WAY_W'(victim);
      lk.victim_entry = m.entry[victim];
    end
    return lk;
  endfunction

  // ---------------------------------------------------------------------------
  // ARRAY ACCESS
  // ---------------------------------------------------------------------------
  function automatic logic [NUM_WAYS*FILTER_WORD_W-1:0] read_row(input logic [SET_W-1:0] set);
    case (bank_of(
        set
    ))
      2'd0: return u_dut.g_bank[0].u_bank.u_entries.g_flops.mem[row_of(set)];
      2'd1: return u_dut.g_bank[1].u_bank.u_entries.g_flops.mem[row_of(set)];
      2'd2: return u_dut.g_bank[2].u_bank.u_entries.g_flops.mem[row_of(set)];
      default: return u_dut.g_bank[3].u_bank.u_entries.g_flops.mem[row_of(set)];
    endcase
  endfunction

  function automatic logic [PLRU_W:0] read_plru(input logic [SET_W-1:0] set);
    case (bank_of(
        set
    ))
      2'd0: return u_dut.g_bank[0].u_bank.u_plru.g_flops.mem[row_of(set)];
      2'd1: return u_dut.g_bank[1].u_bank.u_plru.g_flops.mem[row_of(set)];
      2'd2: return u_dut.g_bank[2].u_bank.u_plru.g_flops.mem[row_of(set)];
      default: return u_dut.g_bank[3].u_bank.u_plru.g_flops.mem[row_of(set)];
    endcase
  endfunction

  task automatic write_row(input logic [SET_W-1:0] set,
                           input logic [NUM_WAYS*FILTER_WORD_W-1:0] data);
    case (bank_of(
        set
    ))
      2'd0: u_dut.g_bank[0].u_bank.u_entries.g_flops.mem[row_of(set)] = data;
      2'd1: u_dut.g_bank[1].u_bank.u_entries.g_flops.mem[row_of(set)] = data;
      2'd2: u_dut.g_bank[2].u_bank.u_entries.g_flops.mem[row_of(set)] = data;
      default: u_dut.g_bank[3].u_bank.u_entries.g_flops.mem[row_of(set)] = data;
    endcase
  endtask

  task automatic write_plru(input logic [SET_W-1:0] set, input logic [PLRU_W:0] data);
    case (bank_of(
        set
    ))
      2'd0: u_dut.g_bank[0].u_bank.u_plru.g_flops.mem[row_of(set)] = data;
      2'd1: u_dut.g_bank[1].u_bank.u_plru.g_flops.mem[row_of(set)] = data;
      2'd2: u_dut.g_bank[2].u_bank.u_plru.g_flops.mem[row_of(set)] = data;
      default: u_dut.g_bank[3].u_bank.u_plru.g_flops.mem[row_of(set)] = data;
    endcase
  endtask

  // A walk read in W1 to W3 took the row before a write straight into the array, but the model applies the
  // row as it stands when the row leaves W2. Such a write therefore waits until the walker holds no read
  // of its set.
  task automatic wait_walk_clear(input logic [SET_W-1:0] set);
    while (walk_busy(set)) @(negedge clk);
  endtask

  // flip bits of one way in the array and remember them in the model
  task automatic flip_way(input logic [SET_W-1:0] set, input int way,
                          input logic [FILTER_WORD_W-1:0] bits);
    logic       [NUM_WAYS*FILTER_WORD_W-1:0] row;
    set_model_t                              m;
    wait_walk_clear(set);
    row = read_row(set);
    row[way*FILTER_WORD_W+:FILTER_WORD_W] ^= bits;
    write_row(set, row);
    m                = get_set(set);
    m.flips[way]     = m.flips[way] ^ bits;
    model[int'(set)] = m;
  endtask

  task automatic flip_plru(input logic [SET_W-1:0] set, input int bit_index);
    set_model_t m;
    wait_walk_clear(set);
    write_plru(set, read_plru(set) ^ (PLRU_BITS'(1) << bit_index));
    m = get_set(set);
    m.tree_flips[bit_index] = !m.tree_flips[bit_index];
    model[int'(set)] = m;
  endtask

  // every word of the arrays against the model
  task automatic audit(input string when);
    set_model_t                              m;
    logic       [NUM_WAYS*FILTER_WORD_W-1:0] row;
    logic       [         FILTER_WORD_W-1:0] want;
    int                                      bad;
    bad = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      m   = get_set(SET_W'(s));
      row = read_row(SET_W'(s));
      for (int w = 0; w < NUM_WAYS; w++) begin
        want = stored_word(m.entry[w]) ^ m.flips[w];
        if (row[w*FILTER_WORD_W+:FILTER_WORD_W] !== want && bad < 8) begin
          bad++;
          fail($sformatf(
               "%s: set %h way %0d holds %h, expected %h",
               when,
               s,
               w,
               row[w*FILTER_WORD_W+:FILTER_WORD_W],
               want
               ));
        end
      end
      if (read_plru(SET_W'(s)) !== ({^m.tree, m.tree} ^ m.tree_flips) && bad < 8) begin
        bad++;
        fail($sformatf(
             "%s: set %h PLRU holds %h, expected %h",
             when,
             s,
             read_plru(
                 SET_W'(s)
             ),
             {^m.tree, m.tree} ^ m.tree_flips
             ));
      end
    end
    n_audits++;
  endtask

  // ---------------------------------------------------------------------------
  // TRACKER SIDE: BUSY WAYS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (busy_if.f1_valid) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3, 4: busy_if.f2_busy_ways <= '0;
        5, 6, 7: busy_if.f2_busy_ways <= NUM_WAYS'($urandom) & NUM_WAYS'($urandom);
        default: busy_if.f2_busy_ways <= '1;
      endcase
    end else begin
      busy_if.f2_busy_ways <= NUM_WAYS'($urandom);
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKER SIDE: WALKED SET AND RECLAIM ENTRY
  // ---------------------------------------------------------------------------
  // Busy ways of the walked set are drawn afresh each cycle and remembered per set, because the walker
  // takes them in W1 and uses them in W2.
  always_comb begin
    walk_trk_if.busy_ways = '0;
    if (walk_trk_if.set_valid) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        walk_trk_if.busy_ways[w] = ($urandom_range(0, 99) < p_walk_busy);
      end
    end
  end

  always @(posedge clk) begin
    if (walk_trk_if.set_valid) busy_seen[int'(walk_trk_if.set)] = walk_trk_if.busy_ways;
  end

  // The stand-in keeps one entry reserved, drops it the cycle after an open and takes another after a
  // random gap, like the table.
  always @(negedge clk) begin
    walk_trk_if.victim_open = walk_trk_if.free_valid && $urandom_range(0, 99) < p_victim_open;
    if (!rst_n) begin
      walk_trk_if.free_valid = 1'b0;
      free_hold              = 0;
    end else if (walk_trk_if.free_valid) begin
      if (walk_trk_if.open) begin
        walk_trk_if.free_valid = 1'b0;
        free_hold              = $urandom_range(1, p_free_gap);
      end else if (!walk_trk_if.sweeping) begin
        walk_trk_if.free_valid = 1'b0;
      end
    end else if (!walk_trk_if.sweeping) begin
      free_hold = 0;
    end else if (free_hold > 0) begin
      free_hold--;
    end else begin
      walk_trk_if.free_valid = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // ENGINE SIDE: F2 CHECK AND DECISION
  // ---------------------------------------------------------------------------
  function automatic filter_entry_t new_entry(input logic [TAG_W-1:0] tag);
    filter_entry_t e;
    e.tag      = tag;
    e.state    = $urandom_range(0, 1) ? FST_U : FST_S;
    e.presence = MAX_CLUSTERS'($urandom) | 8'h01;
    return e;
  endfunction

  always @(negedge clk) begin
    f2_lookup_t                   want;
    logic          [NUM_WAYS-1:0] ce_ways;
    logic          [NUM_WAYS-1:0] ue_ways;
    logic                         plru_bad;
    set_model_t                   m;
    int                           pick;
    logic                         write;
    logic                         touch;
    logic          [   WAY_W-1:0] way;
    filter_entry_t                entry;
    logic          [NUM_WAYS-1:0] written;

    // injection arm, written here only so the model below sees what the pipeline sees
    if (inj_drop) begin
      inject_if.filt_arm = 1'b0;
      inj_drop           = 1'b0;
    end else if (inj_request) begin
      inject_if.filt_arm = 1'b1;
      inj_request        = 1'b0;
    end

    // junk while nothing is in F2, the pipeline must ignore it
    case ($urandom_range(
        0, 2
    ))
      0: f2_if.outcome = F2_PROCEED;
      1: f2_if.outcome = F2_CANCEL;
      default: f2_if.outcome = F2_PARK;
    endcase
    f2_if.wr_valid   = 1'($urandom);
    f2_if.wr_way     = WAY_W'($urandom);
    f2_if.wr_entry   = FILTER_ENTRY_W'($urandom);
    f2_if.plru_valid = 1'($urandom);
    f2_if.plru_way   = WAY_W'($urandom);
    f3_next          = '0;

    if (checking && rst_n) begin
      if (busy_if.f1_valid !== stage[1].valid ||
          (stage[1].valid && busy_if.f1_set !== stage[1].set)) begin
        fail("busy.f1_valid or f1_set differs from the lookup in F1");
      end
      if (f2_if.valid !== stage[2].valid) begin
        fail($sformatf("f2.valid is %b, expected %b", f2_if.valid, stage[2].valid));
      end
    end

    if (checking && rst_n && stage[2].valid) begin
      want = predict(stage[2], busy_if.f2_busy_ways, ce_ways, ue_ways, plru_bad);
      n_lookups++;

      // LOOKUP CHECK
      if (f2_if.lk.trk !== want.trk || f2_if.lk.req !== want.req) begin
        fail("f2.lk.trk or req not carried down the pipeline");
      end
      if (f2_if.lk.hit !== want.hit || (want.hit && (f2_if.lk.hit_way !== want.hit_way ||
                                                      f2_if.lk.hit_entry !== want.hit_entry))) begin
        fail($sformatf(
             "set %h: hit %b way %0d entry %h, expected %b %0d %h",
             stage[2].set,
             f2_if.lk.hit,
             f2_if.lk.hit_way,
             f2_if.lk.hit_entry,
             want.hit,
             want.hit_way,
             want.hit_entry
             ));
      end
      if (f2_if.lk.err_ways !== want.err_ways) begin
        fail($sformatf(
             "set %h: err_ways %b, expected %b", stage[2].set, f2_if.lk.err_ways, want.err_ways));
      end
      if (f2_if.lk.free_valid !== want.free_valid ||
          (want.free_valid && f2_if.lk.free_way !== want.free_way)) begin
        fail($sformatf(
             "set %h: free %b way %0d, expected %b %0d",
             stage[2].set,
             f2_if.lk.free_valid,
             f2_if.lk.free_way,
             want.free_valid,
             want.free_way
             ));
      end
      if (f2_if.lk.victim_valid !== want.victim_valid ||
          (want.victim_valid && (f2_if.lk.victim_way !== want.victim_way ||
                                 f2_if.lk.victim_entry !== want.victim_entry))) begin
        fail($sformatf(
             "set %h: victim %b way %0d entry %h, expected %b %0d %h",
             stage[2].set,
             f2_if.lk.victim_valid,
             f2_if.lk.victim_way,
             f2_if.lk.victim_entry,
             want.victim_valid,
             want.victim_way,
             want.victim_entry
             ));
      end
      if (f2_if.lk.victim_valid === 1'b1 &&
          (busy_if.f2_busy_ways[f2_if.lk.victim_way] || f2_if.lk.err_ways[f2_if.lk.victim_way])) begin
        fail("victim is busy or ERR");
      end

      if (want.hit) n_hits++;
      if (want.victim_valid && !want.free_valid) n_victims++;
      if (!want.victim_valid && !want.free_valid && !want.hit) n_no_victim++;
      if ((busy_if.f2_busy_ways & ~want.err_ways) != '0 && want.victim_valid) n_busy_skips++;
      if (|ce_ways) n_ce++;
      if (|ue_ways) n_ue++;
      if (!$onehot0(ce_ways)) n_multi_ce++;
      if (plru_bad) n_plru_err++;

      // DECISION
      m = get_set(stage[2].set);
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (ue_ways[w] && m.entry[w].state inside {FST_S, FST_U} && m.entry[w].tag == tag_of(
                line_of(stage[2].req.addr)
            )) begin
          n_err_hit_avoided++;
        end
      end
      write = 1'b0;
      touch = 1'b0;
      way = '0;
      entry = '0;
      pick = $urandom_range(0, 99);
      f2_if.outcome = F2_PROCEED;
      if (policy == POLICY_RANDOM && pick < 6) begin
        f2_if.outcome = F2_CANCEL;
        n_cancel++;
      end else if (policy == POLICY_RANDOM && pick < 9) begin
        f2_if.outcome = F2_PARK;
        n_park++;
      end else if (policy == POLICY_READ && pick >= 12) begin
        way = want.hit ? want.hit_way : WAY_W'($urandom);
      end else if (want.hit) begin
        way   = want.hit_way;
        touch = policy == POLICY_DIRECTED || $urandom_range(0, 4) != 0;
        pick  = $urandom_range(0, 99);
        if (policy == POLICY_RANDOM && pick < 40) begin
          write = 1'b1;
          entry = new_entry(want.hit_entry.tag);
        end else if (policy == POLICY_RANDOM && pick < 55) begin
          // dropped to I, the stale tag must not hit again
          write          = 1'b1;
          entry          = want.hit_entry;
          entry.state    = FST_I;
          entry.presence = '0;
        end
      end else if (policy == POLICY_RANDOM && pick < 20) begin
        way = WAY_W'($urandom);
      end else if (want.err_ways != '0 && (policy == POLICY_DIRECTED || pick < 40)) begin
        // an ERR way takes the line back
        for (int w = NUM_WAYS - 1; w >= 0; w--) begin
          if (want.err_ways[w]) way = WAY_W'(w);
        end
        write = 1'b1;
        touch = 1'b1;
        entry = new_entry(tag_of(line_of(stage[2].req.addr)));
      end else if (want.free_valid) begin
        way   = want.free_way;
        write = 1'b1;
        touch = 1'b1;
        entry = new_entry(tag_of(line_of(stage[2].req.addr)));
      end else if (want.victim_valid) begin
        way   = want.victim_way;
        write = 1'b1;
        touch = 1'b1;
        entry = new_entry(tag_of(line_of(stage[2].req.addr)));
      end else begin
        f2_if.outcome = F2_PARK;
        n_park++;
      end
      f2_if.wr_valid   = write;
      f2_if.plru_valid = touch;
      if (f2_if.outcome != F2_PROCEED) begin
        // a lookup that does not proceed must leave the set alone whatever else is driven
        f2_if.wr_valid   = 1'($urandom);
        f2_if.plru_valid = 1'($urandom);
      end
      if (write) begin
        f2_if.wr_way   = way;
        f2_if.wr_entry = entry;
      end
      if (touch) begin
        f2_if.plru_way = way;
      end

      // MODEL UPDATE
      written = ce_ways | ue_ways;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (ue_ways[w]) begin
          m.entry[w] = '{tag: '0, state: FST_ERR, presence: '1};
        end
        if (write && way == WAY_W'(w)) begin
          m.entry[w] = entry;
          written[w] = 1'b1;
        end
        if (written[w]) begin
          m.flips[w] = '0;
        end
      end
      if (inject_if.filt_arm && !inj_taken && written != '0 &&
          (inject_if.filt_any_set || inject_if.filt_set == stage[2].set)) begin
        inj_taken = 1'b1;
        inj_expected++;
        n_inject_f2++;
        written[inject_if.filt_way] = 1'b1;
        m.flips[inject_if.filt_way] = inj_mask();
      end
      if (plru_bad) begin
        m.tree       = '0;
        m.tree_flips = '0;
      end
      if (touch) begin
        m.tree = plru_touch(m.tree, int'(way));
      end
      model[int'(stage[2].set)] = m;

      f3_next.bank_write        = written != '0 || touch || plru_bad;
      f3_next.bank              = bank_of(stage[2].set);
      f3_next.set               = stage[2].set;
      f3_next.ce                = |ce_ways;
      f3_next.ue                = |ue_ways;
      f3_next.plru_err          = plru_bad;
      for (int w = NUM_WAYS - 1; w >= 0; w--) begin
        if (ce_ways[w]) f3_next.ce_way = WAY_W'(w);
        if (ue_ways[w]) f3_next.ue_way = WAY_W'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // F0 AND F3 CHECKS
  // ---------------------------------------------------------------------------
  function automatic logic set_locked(input logic [SET_W-1:0] set);
    for (int s = 1; s <= 3; s++) begin
      if (stage[s].valid && stage[s].set == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A pass row or a claimed row holds its set from its read to its write. A scrub row holds it only in
  // W3, because a lookup cancels it in W1 and W2. The bank of a write that waits is held too.
  function automatic logic walk_holds(input logic [SET_W-1:0] set);
    if (u_dut.u_walk.u_rows.w3_valid && u_dut.u_walk.u_rows.w3_set == set) return 1'b1;
    if (u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == set &&
        (u_dut.u_walk.u_rows.w2_pass || u_dut.u_walk.u_rows.w2_claim))
      return 1'b1;
    if (u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == set &&
        (u_dut.u_walk.u_rows.w1_pass || u_dut.u_walk.u_rows.w1_claim))
      return 1'b1;
    return u_dut.walk_hold_banks[bank_of(set)];
  endfunction

  function automatic logic walk_busy(input logic [SET_W-1:0] set);
    return (u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == set) ||
           (u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == set) ||
           (u_dut.u_walk.u_rows.w3_valid && u_dut.u_walk.u_rows.w3_set == set);
  endfunction

  function automatic logic [FILTER_WORD_W-1:0] inj_mask();
    logic [FILTER_WORD_W-1:0] bits;
    bits = FILTER_WORD_W'(1) << inject_if.filt_bit0;
    if (inject_if.filt_two) bits |= FILTER_WORD_W'(1) << inject_if.filt_bit1;
    return bits;
  endfunction

  function automatic logic bank_taken(input logic [SET_W-1:0] set);
    return f3_now.bank_write && f3_now.bank == bank_of(set);
  endfunction

  always @(posedge clk) begin
    logic               open;
    logic               want_reissue;
    logic               want_alloc;
    logic               fired;
    logic   [SET_W-1:0] reissue_set;
    logic   [SET_W-1:0] alloc_set;
    stage_t             fresh;

    reissue_set = set_of(line_of(reissue_if.req.addr));
    alloc_set   = set_of(line_of(alloc_if.req.addr));
    fresh       = '{valid: 1'b0, set: '0, trk: '0, req: '0};
    fired       = 1'b0;

    if (checking) begin
      // initialization
      if (alloc_if.init_done !== (init_cycles >= INIT_CYCLES)) begin
        fail($sformatf("init_done is %b after %0d cycles", alloc_if.init_done, init_cycles));
      end

      // readies, exactly
      open = rst_n && init_cycles >= INIT_CYCLES;
      want_reissue = open && !set_locked(reissue_set) && !bank_taken(reissue_set) &&
          !walk_holds(reissue_set);
      want_alloc = open && !(reissue_if.valid && want_reissue) && !set_locked(alloc_set) &&
          !bank_taken(alloc_set) && !walk_holds(alloc_set);
      if (open && alloc_if.valid && !set_locked(alloc_set) && !bank_taken(alloc_set) &&
          walk_holds(alloc_set)) begin
        n_walk_stalls++;
        if ((u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == alloc_set && u_dut.u_walk.u_rows.w1_claim) ||
            (u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == alloc_set && u_dut.u_walk.u_rows.w2_claim))
          n_claim_holds++;
      end
      if (reissue_if.ready !== want_reissue) begin
        fail($sformatf("reissue.ready is %b, expected %b", reissue_if.ready, want_reissue));
      end
      if (alloc_if.f0_ready !== want_alloc) begin
        fail($sformatf("alloc.f0_ready is %b, expected %b", alloc_if.f0_ready, want_alloc));
      end
      if (open && reissue_if.valid && !want_reissue && !walk_holds(reissue_set)) begin
        if (set_locked(reissue_set)) n_lock_stalls++;
        else n_bank_stalls++;
      end
      if (open && alloc_if.valid && !(reissue_if.valid && want_reissue) && !want_alloc &&
          !walk_holds(alloc_set)) begin
        if (set_locked(alloc_set)) n_lock_stalls++;
        else n_bank_stalls++;
      end

      // error events of the lookup in F3
      begin
        if (err_if.filt_ce !== f3_now.ce || (f3_now.ce && (err_if.filt_ce_set !== f3_now.set ||
                                                           err_if.filt_ce_way !== f3_now.ce_way))) begin
          fail($sformatf(
               "filt_ce %b set %h way %0d, expected %b %h %0d",
               err_if.filt_ce,
               err_if.filt_ce_set,
               err_if.filt_ce_way,
               f3_now.ce,
               f3_now.set,
               f3_now.ce_way
               ));
        end
        if (err_if.filt_ue !== f3_now.ue || (f3_now.ue && (err_if.filt_ue_set !== f3_now.set ||
                                                           err_if.filt_ue_way !== f3_now.ue_way))) begin
          fail($sformatf(
               "filt_ue %b set %h way %0d, expected %b %h %0d",
               err_if.filt_ue,
               err_if.filt_ue_set,
               err_if.filt_ue_way,
               f3_now.ue,
               f3_now.set,
               f3_now.ue_way
               ));
        end
        if (err_if.plru_err !== f3_now.plru_err ||
            (f3_now.plru_err && err_if.plru_err_set !== f3_now.set)) begin
          fail($sformatf(
               "plru_err %b set %h, expected %b %h",
               err_if.plru_err,
               err_if.plru_err_set,
               f3_now.plru_err,
               f3_now.set
               ));
        end
      end

      // what leaves F0
      if (reissue_if.valid && reissue_if.ready) begin
        fired = 1'b1;
        fresh = '{valid: 1'b1, set: reissue_set, trk: reissue_if.trk, req: reissue_if.req};
        n_reissues++;
      end else if (alloc_if.valid && alloc_if.f0_ready) begin
        fired = 1'b1;
        fresh = '{valid: 1'b1, set: alloc_set, trk: alloc_if.trk, req: alloc_if.req};
        if (reissue_if.valid) n_alloc_past_reissue++;
      end
      if (rst_n && init_cycles == INIT_CYCLES) begin
        inits_completed++;
        if (fired) first_cycle_lookups++;
      end
    end

    walk_step(fired, fresh.set);

    // ADVANCE
    if (!rst_n) begin
      checking    = 1'b1;
      init_cycles = 0;
      for (int s = 1; s <= 3; s++) stage[s].valid = 1'b0;
      f3_now = '0;
    end else begin
      init_cycles++;
      stage[3] = stage[2];
      stage[2] = stage[1];
      stage[1] = fresh;
      f3_now   = f3_next;
    end
    last_fire = fired;
    if (fired) last_fire_cycle = cycle;
    cycle++;
  end

  // ---------------------------------------------------------------------------
  // WALKER MODEL
  // ---------------------------------------------------------------------------
  // The walker chooses when a row is read, the model says what it must find and write. A row is applied
  // to the model when it leaves W2, which is safe because the set stays locked until its write.
  task automatic walk_row(input logic [SET_W-1:0] set, input logic pass_row);
    set_model_t          m;
    logic [NUM_WAYS-1:0] ce_ways;
    logic [NUM_WAYS-1:0] ue_ways;
    logic [NUM_WAYS-1:0] written;
    logic [NUM_WAYS-1:0] held_u;
    logic [NUM_WAYS-1:0] busy;
    logic                plru_bad;
    logic                clear;
    logic [MAX_CLUSTERS-1:0] mask;
    int                  reclaim_way;
    logic                reclaim_go;
    logic                again;
    logic                injected;

    m        = get_set(set);
    clear    = pass_row && m_pass_clear;
    mask     = pass_row ? m_pass_mask : '0;
    plru_bad = m.tree_flips != '0;
    busy     = busy_seen.exists(int'(set)) ? busy_seen[int'(set)] : '0;
    written  = '0;
    held_u   = '0;
    n_walk_rows++;

    for (int w = 0; w < NUM_WAYS; w++) begin
      filter_entry_t e;
      logic          valid;
      e          = m.entry[w];
      ce_ways[w] = popcount(m.flips[w]) == 1;
      ue_ways[w] = popcount(m.flips[w]) == 2;
      valid      = !ue_ways[w] && (e.state == FST_S || e.state == FST_U);
      written[w] = ce_ways[w] || ue_ways[w];
      if (ue_ways[w]) m.entry[w] = '{tag: '0, state: FST_ERR, presence: '1};
      if (clear && (ue_ways[w] || e.state == FST_ERR)) begin
        m.entry[w] = '0;
        written[w] = 1'b1;
        n_err_cleared++;
      end else if (valid && (e.presence & mask) != '0) begin
        if (e.state == FST_U) begin
          held_u[w] = 1'b1;
        end else begin
          m.entry[w].presence = e.presence & ~mask;
          if (m.entry[w].presence == '0) m.entry[w] = '0;
          written[w] = 1'b1;
          n_sweep_cleared++;
        end
      end
    end

    // one reclaim, the lowest U line of a swept cluster
    reclaim_way = -1;
    for (int w = NUM_WAYS - 1; w >= 0; w--) if (held_u[w]) reclaim_way = w;
    reclaim_go = reclaim_way >= 0 && !busy[reclaim_way] && walk_trk_if.free_valid &&
                 reclaim_queue.size() == 0;
    again      = held_u != '0 && !(reclaim_go && $onehot(held_u));
    if (reclaim_way >= 0 && !reclaim_go) begin
      if (busy[reclaim_way]) n_reclaim_busy++;
      else n_reclaim_refused++;
    end
    if (reclaim_go) begin
      reclaim_queue.push_back({m.entry[reclaim_way].tag, set});
      m.entry[reclaim_way] = '0;
      written[reclaim_way] = 1'b1;
    end

    // injection, behind a lookup in F2 when any set will do
    injected = 1'b0;
    if (inject_if.filt_arm && !inj_taken && written != '0 &&
        (inject_if.filt_any_set ? !stage[2].valid : inject_if.filt_set == set)) begin
      inj_taken = 1'b1;
      injected  = 1'b1;
      inj_expected++;
      n_inject_walk++;
      written[inject_if.filt_way] = 1'b1;
    end

    for (int w = 0; w < NUM_WAYS; w++) if (written[w]) m.flips[w] = '0;
    if (injected) m.flips[inject_if.filt_way] = inj_mask();
    if (plru_bad) begin
      m.tree       = '0;
      m.tree_flips = '0;
    end
    model[int'(set)] = m;
    if (written != '0 || plru_bad) n_walk_writes++;

    walk_now.set      = set;
    walk_now.ce       = |ce_ways;
    walk_now.ue       = |ue_ways;
    walk_now.plru_err = plru_bad;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (ce_ways[w]) walk_now.ce_way = WAY_W'(w);
      if (ue_ways[w]) walk_now.ue_way = WAY_W'(w);
    end
    if (|ce_ways) n_scrub_ce++;
    if (|ue_ways) n_scrub_ue++;
    if (plru_bad) n_scrub_plru++;

    // order of the rows
    if (!pass_row && m_redo[bank_of(set)] && row_of(set) == m_redo_row[bank_of(set)]) begin
      m_redo[bank_of(set)] = 1'b0;
      n_redo_rows++;
    end else if (pass_row) begin
      if (set !== m_pass_set) fail($sformatf("pass read set %h, expected %h", set, m_pass_set));
      if (!again) begin
        if (m_pass_set == SET_W'(NUM_SETS - 1)) begin
          done_now      = m_pass_mask;
          clear_end_now = m_pass_clear;
          m_swept       = m_swept | m_pass_mask;
          m_pass_active = 1'b0;
          m_pass_clear  = 1'b0;
          m_pass_mask   = '0;
        end else begin
          m_pass_set++;
        end
      end
    end else begin
      count_scrub_row(set);
    end
  endtask

  // A scrub row counted on the grid of its bank, in W2.
  task automatic count_scrub_row(input logic [SET_W-1:0] set);
    if (cu_on && bank_of(set) == '0 && cu_rotated != 0 && cycle - cu_last_rotate <= cu_period &&
        row_of(set) == m_scrub_row[0] - 1'b1) begin
      // The model's due times lead the grid by up to half a period, so its last move of the full count
      // came before this read of the oldest row. It is taken back, and the due row counted instead.
      cu_rotated--;
      cu_owed++;
      catchup_read(0);
    end else begin
      if (row_of(set) !== m_scrub_row[bank_of(set)]) begin
        fail($sformatf("scrub read row %h of bank %0d, expected row %h", row_of(set), bank_of(set),
                       m_scrub_row[bank_of(set)]));
      end
      m_scrub_row[bank_of(set)]++;
      m_scrub_reads[bank_of(set)]++;
      if (cu_on) catchup_read(int'(bank_of(set)));
    end
  endtask

  // A scrub row leaving W2, on the grid of its bank.
  task automatic catchup_read(input int bank);
    if (!cu_anchored[bank]) begin
      cu_anchored[bank] = 1'b1;
      cu_anchor[bank]   = cycle;
      cu_due[bank]      = 0;
      cu_read[bank]     = 0;
      if (bank == 0) cu_last_read = cycle;
      return;
    end
    cu_read[bank]++;
    if (cu_exact && (cycle - cu_anchor[bank]) % cu_period != 0) begin
      if (cu_off_grid == 0)
        cu_off_note = $sformatf("bank %0d in cycle %0d, %0d cycles after its offset", bank, cycle,
                                (cycle - cu_anchor[bank]) % cu_period);
      cu_off_grid++;
    end
    if (bank == 0) begin
      n_catchup_rows++;
      cu_owed--;
      if (cu_owed < -1) fail($sformatf("bank 0 read %0d rows more than fell due", -cu_owed));
      if (cycle - cu_last_read > cu_worst_gap) cu_worst_gap = cycle - cu_last_read;
      cu_last_read = cycle;
    end
  endtask

  // Rows fall due half a period ahead of the reads that nothing holds up, so such a bank is never more
  // than one row behind, and bank 0 never reads a row before it is counted.
  task automatic catchup_tick();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!cu_anchored[b]) continue;
      while (cu_anchor[b] + (cu_due[b] + 1) * cu_period - cu_period / 2 <= cycle) begin
        cu_due[b]++;
        if (b == 0) begin
          if (cu_owed >= int'(ROWS)) begin
            // a full count moves on: the oldest row owed becomes the newest
            cu_rotated++;
            cu_last_rotate = cycle;
            m_scrub_row[0]++;
            m_scrub_reads[0]++;
          end else begin
            cu_owed++;
          end
          if (cu_owed > int'(cu_max_owed)) cu_max_owed = cu_owed;
        end
      end
      if (cu_read[b] > cu_due[b] + 1)
        fail($sformatf("bank %0d has read %0d rows of %0d due", b, cu_read[b], cu_due[b]));
      if (b != 0 && int'(cu_due[b] - cu_read[b]) > cu_worst_lag[b]) cu_worst_lag[b] = cu_due[b] - cu_read[b];
    end
  endtask

  function automatic int row_skew();
    return int'(grid_rows) - int'(every_bank_reads());
  endfunction

  function automatic int unsigned every_bank_reads();
    int unsigned least;
    least = m_scrub_reads[0];
    for (int b = 1; b < NUM_BANKS; b++) if (m_scrub_reads[b] < least) least = m_scrub_reads[b];
    return least;
  endfunction

  task automatic walk_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      m_scrub_row[b]   = '0;
      m_scrub_reads[b] = 0;
      m_redo[b]        = 1'b0;
    end
    m_pass_active = 1'b0;
    m_pass_set    = '0;
    m_pass_clear  = 1'b0;
    m_pass_mask   = '0;
    m_clear_pend  = 1'b0;
    m_swept       = '0;
    walk_now      = '0;
    done_now      = '0;
    clear_end_now = 1'b0;
    inj_taken     = 1'b0;
    inj_expected  = 0;
    reclaim_queue.delete();
    busy_seen.delete();
  endtask

  // A lookup leaving F0 cancels an unclaimed scrub row of its set in W1 or W2, and a lookup offered while
  // a walk write in W3 holds its bank cancels an unclaimed scrub row of that bank in W2. A row cancelled
  // in W2 was counted on the grid, so it is owed again as its bank's redo row, and an unclaimed scrub row
  // of that bank in W1 is dropped and stays owed.
  task automatic scrub_cancel(input logic lookup_fired, input logic [SET_W-1:0] lookup_set,
                              output logic cancel_w2);
    logic                    cancel_w1;
    logic                    drop_w1;
    logic                    w1_scrub_row;
    logic                    w2_scrub_row;
    logic                    waiting;
    logic [SET_W-1:0]        set;
    logic [SET_W-1:0]        redo_set;
    logic [BANK_W-1:0]       bank;

    w1_scrub_row = u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_sched.w1_cand[NUM_BANKS-1:0] != '0 &&
                   !u_dut.u_walk.u_rows.w1_claim;
    w2_scrub_row = u_dut.u_walk.u_rows.w2_valid && !u_dut.u_walk.u_rows.w2_pass && !u_dut.u_walk.u_rows.w2_claim;
    waiting      = (alloc_if.valid && bank_of(set_of(line_of(alloc_if.req.addr))) == bank_of(u_dut.u_walk.u_rows.w2_set)) ||
                   (reissue_if.valid && bank_of(set_of(line_of(reissue_if.req.addr))) == bank_of(u_dut.u_walk.u_rows.w2_set));
    cancel_w1 = lookup_fired && w1_scrub_row && u_dut.u_walk.u_rows.w1_set == lookup_set;
    cancel_w2 = w2_scrub_row && ((lookup_fired && u_dut.u_walk.u_rows.w2_set == lookup_set) ||
                                 (waiting && u_dut.u_walk.u_rows.w3_valid &&
                                  bank_of(u_dut.u_walk.u_rows.w3_set) == bank_of(u_dut.u_walk.u_rows.w2_set)));
    drop_w1   = cancel_w2 && w1_scrub_row && bank_of(u_dut.u_walk.u_rows.w1_set) == bank_of(u_dut.u_walk.u_rows.w2_set);
    if (cancel_w2 && !(lookup_fired && u_dut.u_walk.u_rows.w2_set == lookup_set)) n_yields++;
    if (u_dut.u_walk.u_rows.w2_cancel !== cancel_w2)
      fail($sformatf("W2 cancel is %b, expected %b", u_dut.u_walk.u_rows.w2_cancel, cancel_w2));
    if (u_dut.u_walk.u_rows.w1_kill !== (cancel_w1 || drop_w1))
      fail($sformatf("W1 cancel is %b, expected %b", u_dut.u_walk.u_rows.w1_kill, cancel_w1 || drop_w1));
    if (cancel_w1) n_cancel_w1++;
    if (drop_w1) n_dropped++;
    if (cancel_w1 && u_dut.u_walk.u_sched.w1_redo) n_redo_cancel_w1++;
    if (w1_scrub_row && u_dut.u_walk.u_sched.w1_redo && w2_scrub_row &&
        bank_of(u_dut.u_walk.u_rows.w1_set) == bank_of(u_dut.u_walk.u_rows.w2_set))
      n_redo_beside++;
    if ((cancel_w1 || drop_w1) && u_dut.u_walk.u_sched.row_all[1] && !u_dut.u_walk.u_sched.row_all[0]) n_cancel_last_row++;

    // A row cancelled in W2 was counted in W1 and is owed again. The redo row cancelled again stays owed.
    if (cancel_w2) begin
      n_cancel_w2++;
      set  = u_dut.u_walk.u_rows.w2_set;
      bank = bank_of(set);
      if (m_redo[bank] && m_redo_row[bank] == row_of(set)) n_redo_cancel_w2++;
      if (!(m_redo[bank] && m_redo_row[bank] == row_of(set))) begin
        if (m_redo[bank]) fail($sformatf("bank %0d owes a second redo row", bank));
        count_scrub_row(set);
        m_redo[bank]     = walk_if.scrub_en;
        m_redo_row[bank] = row_of(set);
      end
    end

    // Switching the scrub off drops the redo rows that are not read yet.
    if (!walk_if.scrub_en) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        redo_set = {m_redo_row[b], BANK_W'(b)};
        if (m_redo[b] && !(cancel_w2 && bank_of(u_dut.u_walk.u_rows.w2_set) == BANK_W'(b)) &&
            !(u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == redo_set) &&
            !(u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == redo_set) &&
            !(u_dut.walk_rd_valid && {u_dut.walk_rd_row, u_dut.walk_rd_bank} == redo_set))
          m_redo[b] = 1'b0;
      end
    end
  endtask

  // one clock edge of the walker, called from the F0 checks before the stages advance
  task automatic walk_step(input logic lookup_fired, input logic [SET_W-1:0] lookup_set);
    logic                    cancel_w2;
    logic                    start;
    logic [MAX_CLUSTERS-1:0] pend;
    logic [LINE_ADDR_W-1:0]  line;

    if (!rst_n) begin
      walk_reset();
      return;
    end

    // REPORTS OF THE LAST ROW AND PASS
    if (checking) begin
      if (err_if.scrub_ce !== walk_now.ce || (walk_now.ce && (err_if.scrub_ce_set !== walk_now.set ||
                                                           err_if.scrub_ce_way !== walk_now.ce_way)))
        fail($sformatf("scrub_ce %b set %h way %0d, expected %b %h %0d", err_if.scrub_ce,
                       err_if.scrub_ce_set, err_if.scrub_ce_way, walk_now.ce, walk_now.set,
                       walk_now.ce_way));
      if (err_if.scrub_ue !== walk_now.ue || (walk_now.ue && (err_if.scrub_ue_set !== walk_now.set ||
                                                           err_if.scrub_ue_way !== walk_now.ue_way)))
        fail($sformatf("scrub_ue %b set %h way %0d, expected %b %h %0d", err_if.scrub_ue,
                       err_if.scrub_ue_set, err_if.scrub_ue_way, walk_now.ue, walk_now.set,
                       walk_now.ue_way));
      if (err_if.scrub_plru_err !== walk_now.plru_err ||
          (walk_now.plru_err && err_if.scrub_plru_err_set !== walk_now.set))
        fail($sformatf("scrub_plru_err %b set %h, expected %b %h", err_if.scrub_plru_err,
                       err_if.scrub_plru_err_set, walk_now.plru_err, walk_now.set));
      if (walk_if.sweep_done !== done_now)
        fail($sformatf("sweep_done %b, expected %b", walk_if.sweep_done, done_now));
      if (walk_trk_if.clear_end !== clear_end_now)
        fail($sformatf("clear_end %b, expected %b", walk_trk_if.clear_end, clear_end_now));
      if (walk_if.clear_pass !== (m_pass_active && m_pass_clear))
        fail($sformatf("clear_pass %b, expected %b", walk_if.clear_pass, m_pass_active && m_pass_clear));
      if (walk_if.clear_busy !== (m_clear_pend || (m_pass_active && m_pass_clear)))
        fail($sformatf("clear_busy %b, expected %b", walk_if.clear_busy,
                       m_clear_pend || (m_pass_active && m_pass_clear)));
      pend = walk_if.sweep_req & ~m_swept & ~(m_pass_active ? m_pass_mask : '0);
      if (walk_if.sweep_busy !== ((m_pass_active && m_pass_mask != '0) || pend != '0))
        fail($sformatf("sweep_busy %b, expected %b", walk_if.sweep_busy,
                       (m_pass_active && m_pass_mask != '0) || pend != '0));
    end
    if (done_now != '0) done_log.push_back(done_now);
    if (clear_end_now) clear_ends++;
    walk_now      = '0;
    done_now      = '0;
    clear_end_now = 1'b0;

    // PASS START, FROM THE STATE OF THIS CYCLE
    pend  = walk_if.sweep_req & ~m_swept & ~(m_pass_active ? m_pass_mask : '0);
    start = !m_pass_active && alloc_if.init_done && (m_clear_pend || pend != '0);

    // CLEAR PASS OUTPUT
    if (walk_if.clear_pass === 1'b1) n_clear_pass_cycles++;
    if (clear_pass_last && walk_if.clear_pass !== 1'b1 && m_clear_pend) n_clear_gaps++;
    clear_pass_last = walk_if.clear_pass === 1'b1;

    // ROW LEAVING W2
    if (cu_on) catchup_tick();
    scrub_cancel(lookup_fired, lookup_set, cancel_w2);
    if (u_dut.u_walk.u_rows.w2_advance && !cancel_w2) begin
      walk_row(u_dut.u_walk.u_rows.w2_set, u_dut.u_walk.u_rows.w2_pass);
    end

    // RECLAIM OPEN
    if (walk_trk_if.open) begin
      if (reclaim_queue.size() == 0) begin
        fail($sformatf("reclaim of line %h opened, none expected", walk_trk_if.line));
      end else begin
        line = reclaim_queue.pop_front();
        if (walk_trk_if.line !== line)
          fail($sformatf("reclaim of line %h opened, expected %h", walk_trk_if.line, line));
        n_reclaims++;
      end
    end

    // INJECTION WRITTEN
    if (inject_if.filt_done) begin
      if (inj_expected <= 0) fail("filt_done without an injection decided");
      inj_expected--;
      inj_drop = 1'b1;
    end
    if (!inject_if.filt_arm) inj_taken = 1'b0;

    // PASS STATE FOR THE NEXT CYCLE
    if (start && m_clear_pend && pend != '0) n_shared_passes++;
    if (start) begin
      m_pass_active = 1'b1;
      m_pass_set    = '0;
      m_pass_clear  = m_clear_pend;
      m_pass_mask   = pend;
    end
    if (walk_if.clear_start) m_clear_pend = 1'b1;
    else if (start) m_clear_pend = 1'b0;
    m_swept = m_swept & walk_if.sweep_req;

    // SET INTERLOCK IN BOTH ORDERS
    if (u_dut.walk_rd_valid && f3_prev.valid &&
        f3_prev.set == {u_dut.walk_rd_row, u_dut.walk_rd_bank}) begin
      n_walk_after_lookup++;
    end
    f3_prev = stage[3];
    if (lookup_fired && walk_done_recently(lookup_set)) n_lookup_after_walk++;

    // SCRUB GRID
    // A row held by a write may come a few cycles late, but the grid does not move.
    if (walk_if.scrub_row) begin
      if (grid_strict && grid_last != 0) begin
        grid_index++;
        n_grid_checked++;
        if (cycle > grid_last + grid_index * period_of(walk_if.scrub_period) + GRID_SLACK ||
            cycle + GRID_SLACK < grid_last + grid_index * period_of(walk_if.scrub_period))
          fail($sformatf("scrub row %0d at cycle %0d, grid from %0d at period %0d", grid_index,
                         cycle, grid_last, period_of(walk_if.scrub_period)));
      end else begin
        grid_last  = cycle;
        grid_index = 0;
      end
      grid_rows++;
    end
    if (walk_if.scrub_pass) grid_passes++;

    // PULSES AGAINST THE ROWS OF EVERY BANK
    if (cu_on) begin
      cu_row_skew = row_skew() - cu_skew_base;
      if (cu_row_skew < cu_skew_low) cu_skew_low = cu_row_skew;
      if (cu_row_skew > cu_skew_high) cu_skew_high = cu_row_skew;
      if (walk_if.scrub_pass) begin
        cu_passes++;
        cu_pass_cycle.push_back(cycle);
        if (every_bank_reads() % ROWS > 2 && every_bank_reads() % ROWS < ROWS - 2)
          fail($sformatf("scrub_pass with every bank %0d rows into the pass", every_bank_reads() % ROWS));
      end
    end
  endtask

  function automatic int unsigned period_of(input logic [SCRUB_PERIOD_W-1:0] period);
    return period < 8 ? 8 : int'(period);
  endfunction

  // a walk of the set wrote it or left W2 in the last two cycles
  logic [SET_W-1:0] recent_walk_set[2];
  logic             recent_walk_valid[2];

  function automatic logic walk_done_recently(input logic [SET_W-1:0] set);
    for (int k = 0; k < 2; k++) if (recent_walk_valid[k] && recent_walk_set[k] == set) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    recent_walk_valid[1] = recent_walk_valid[0];
    recent_walk_set[1]   = recent_walk_set[0];
    recent_walk_valid[0] = rst_n && u_dut.u_walk.u_rows.w3_fire;
    recent_walk_set[0]   = u_dut.u_walk.u_rows.w3_set;
  end

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic trk_req_t random_req(input logic [SET_W-1:0] set, input logic [TAG_W-1:0] tag);
    trk_req_t req;
    req.op          = trk_op_e'($urandom_range(0, 9));
    req.agent       = AGENT_W'($urandom_range(0, NUM_AGENTS - 1));
    req.txn_id      = TXN_W'($urandom);
    req.addr        = {tag, set, OFFSET_W'($urandom)};
    req.allow_retry = 1'($urandom);
    req.atomic_op   = atomic_op_e'($urandom_range(0, 6));
    req.atomic_size = 1'($urandom);
    req.io_full     = 1'($urandom);
    return req;
  endfunction

  function automatic logic [SET_W-1:0] pick_set();
    return $urandom_range(0, 9) < 7 ? hot_set[$urandom_range(0, HOT_SETS-1)] : SET_W'($urandom);
  endfunction

  function automatic logic [TAG_W-1:0] absent_tag(input logic [SET_W-1:0] set);
    set_model_t             m;
    logic       [TAG_W-1:0] tag;
    logic                   held;
    m = get_set(set);
    do begin
      tag  = TAG_W'($urandom);
      held = 1'b0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        held |= m.entry[w].state != FST_I && m.entry[w].tag == tag;
      end
    end while (held);
    return tag;
  endfunction

  function automatic logic [TAG_W-1:0] pick_tag();
    return $urandom_range(0, 9) < 8 ? hot_tag[$urandom_range(0, HOT_TAGS-1)] : TAG_W'($urandom);
  endfunction

  task automatic idle_inputs();
    alloc_if.valid   = 1'b0;
    reissue_if.valid = 1'b0;
  endtask

  task automatic offer_alloc(input logic [SET_W-1:0] set, input logic [TAG_W-1:0] tag);
    alloc_if.valid = 1'b1;
    alloc_if.req   = random_req(set, tag);
    alloc_if.trk   = TRK_W'($urandom);
  endtask

  task automatic offer_reissue(input logic [SET_W-1:0] set, input logic [TAG_W-1:0] tag);
    reissue_if.valid = 1'b1;
    reissue_if.req   = random_req(set, tag);
    reissue_if.trk   = TRK_W'($urandom);
  endtask

  // one lookup from the allocation side, offered from the next falling edge until it leaves F0
  task automatic lookup(input logic [SET_W-1:0] set, input logic [TAG_W-1:0] tag,
                        output int unsigned fire_cycle);
    @(negedge clk);
    offer_alloc(set, tag);
    do @(negedge clk); while (!last_fire);
    fire_cycle = last_fire_cycle;
    idle_inputs();
  endtask

  task automatic drain();
    idle_inputs();
    repeat (6) @(negedge clk);
    while (u_dut.walk_lock_valid != '0) @(negedge clk);
  endtask

  // a valid codeword written straight into the array, and into the model
  task automatic place_entry(input logic [SET_W-1:0] set, input int way, input filter_entry_t entry);
    logic       [NUM_WAYS*FILTER_WORD_W-1:0] row;
    set_model_t                              m;
    wait_walk_clear(set);
    row = read_row(set);
    row[way*FILTER_WORD_W+:FILTER_WORD_W] = stored_word(entry);
    write_row(set, row);
    m                = get_set(set);
    m.entry[way]     = entry;
    m.flips[way]     = '0;
    model[int'(set)] = m;
  endtask

  task automatic arm_injection(input logic any_set, input logic [SET_W-1:0] set, input int way,
                               input int bit0, input int bit1, input logic two);
    @(negedge clk);
    inject_if.filt_any_set = any_set;
    inject_if.filt_set     = set;
    inject_if.filt_way     = WAY_W'(way);
    inject_if.filt_bit0    = FILTER_BIT_W'(bit0);
    inject_if.filt_bit1    = FILTER_BIT_W'(bit1);
    inject_if.filt_two     = two;
    inj_request            = 1'b1;
  endtask

  task automatic wait_injected(input string what, input int unsigned limit);
    int unsigned n;
    n = 0;
    do begin
      @(negedge clk);
      n++;
    end while ((inject_if.filt_arm || inj_request) && n < limit);
    if (n >= limit) fail($sformatf("injection %s was never written", what));
  endtask

  task automatic lookups_until_written(input logic [SET_W-1:0] set, input string what);
    int unsigned fire_cycle;
    for (int i = 0; i < 20 && (inject_if.filt_arm || inj_request); i++) begin
      lookup(set, absent_tag(set), fire_cycle);
      repeat (4) @(negedge clk);
    end
    wait_injected(what, 50);
  endtask

  task automatic wait_pass_end(input string what, input int unsigned limit);
    int unsigned n;
    n = 0;
    while ((walk_if.clear_busy || walk_if.sweep_busy) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail($sformatf("%s pass did not end in %0d cycles", what, limit));
  endtask

  function automatic filter_entry_t entry_of(input filter_state_e state,
                                              input logic [MAX_CLUSTERS-1:0] presence);
    filter_entry_t e;
    e.tag      = TAG_W'($urandom);
    e.state    = state;
    e.presence = presence;
    return e;
  endfunction

  task automatic apply_reset(input int unsigned length);
    rst_n = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    model.delete();
    resets++;
  endtask

  // a random set that no lookup holds between F1 and F3
  function automatic logic [SET_W-1:0] quiet_set();
    logic [SET_W-1:0] set;
    do set = pick_set(); while (set_locked(set) || walk_busy(set));
    return set;
  endfunction

  task automatic random_flip();
    logic       [        SET_W-1:0] set;
    set_model_t                     m;
    int                             way;
    int                             first;
    int                             second;
    logic       [FILTER_WORD_W-1:0] bits;
    set = quiet_set();
    m   = get_set(set);
    way = $urandom_range(0, NUM_WAYS - 1);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4: begin
        if (m.flips[way][CODE_BITS-1:0] == '0) begin
          first = $urandom_range(0, CODE_BITS - 1);
          flip_way(set, way, FILTER_WORD_W'(1) << first);
        end
      end
      5, 6: begin
        if (m.flips[way][CODE_BITS-1:0] == '0) begin
          first  = $urandom_range(0, CODE_BITS - 1);
          second = (first + $urandom_range(1, CODE_BITS - 1)) % CODE_BITS;
          flip_way(set, way, (FILTER_WORD_W'(1) << first) | (FILTER_WORD_W'(1) << second));
        end
      end
      7: begin
        bits = FILTER_WORD_W'(1) << $urandom_range(CODE_BITS, FILTER_WORD_W - 1);
        flip_way(set, way, bits);
      end
      default: begin
        if (m.tree_flips == '0) begin
          flip_plru(set, $urandom_range(0, PLRU_W));
        end
      end
    endcase
  endtask

  task automatic random_traffic(input int unsigned cycles, input int unsigned alloc_pct,
                                input int unsigned reissue_pct, input int unsigned flip_pct);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      // an unserved head is usually offered again
      if (last_fire || !alloc_if.valid || $urandom_range(0, 9) >= 7) begin
        if ($urandom_range(0, 99) < alloc_pct || init_cycles <= INIT_CYCLES) begin
          offer_alloc(pick_set(), pick_tag());
        end else begin
          alloc_if.valid = 1'b0;
        end
      end
      if ($urandom_range(0, 99) < reissue_pct) begin
        offer_reissue(pick_set(), pick_tag());
      end else begin
        reissue_if.valid = 1'b0;
      end
      if (rst_n && init_cycles >= INIT_CYCLES && $urandom_range(0, 999) < flip_pct) begin
        random_flip();
      end
    end
  endtask

  task automatic cancel_traffic(input int unsigned cycles);
    int unsigned             bank;
    logic        [SET_W-1:0] set;
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (last_fire || !alloc_if.valid || $urandom_range(0, 9) >= 7) begin
        if ($urandom_range(0, 99) < 80) begin
          bank = $urandom_range(0, NUM_BANKS - 1);
          set  = {m_scrub_row[bank] + ROW_W'($urandom_range(0, 2)), BANK_W'(bank)};
          offer_alloc(set, pick_tag());
        end else begin
          alloc_if.valid = 1'b0;
        end
      end
      if ($urandom_range(0, 99) < 10) begin
        offer_reissue(pick_set(), pick_tag());
      end else begin
        reissue_if.valid = 1'b0;
      end
      if ($urandom_range(0, 999) < 40) random_flip();
    end
    idle_inputs();
  endtask

  // ---------------------------------------------------------------------------
  // WALKER SEQUENCES
  // ---------------------------------------------------------------------------
  task automatic walk_sequences();
    logic        [SET_W-1:0] set_a;
    logic        [SET_W-1:0] set_b;
    logic        [SET_W-1:0] set_c;
    logic        [SET_W-1:0] sweep_sets[$];
    int unsigned             cancels0;
    int unsigned             yields0;
    int unsigned             redo0;
    string                   stream;  // random state kept across the redo-row case
    int unsigned             rounds;
    int unsigned             hits_w1;
    int unsigned             hits_w2;
    int unsigned             hold;
    int unsigned             attempts;
    logic                    met;
    int unsigned             t0;
    int unsigned             rows0;
    int unsigned             passes0;
    int unsigned             held_lines;
    int unsigned             reclaims0;
    int unsigned             gaps0;
    int unsigned             ends0;
    int unsigned             shared0;
    set_model_t              m;

    // IDLE GRID AND ERRORS FOUND BY THE SCRUB
    // A period below 8 acts as 8, so a pass takes ROWS x 8 cycles.
    walk_if.scrub_en = 1'b0;
    drain();
    flip_way(SET_W'(12'h123), 1, FILTER_WORD_W'(1) << 3);
    flip_way(SET_W'(12'h456), 4, (FILTER_WORD_W'(1) << 20) | (FILTER_WORD_W'(1) << 26));
    flip_plru(SET_W'(12'h789), 2);
    walk_if.scrub_period = SCRUB_PERIOD_W'(5);
    grid_strict          = 1'b1;
    grid_last            = 0;
    passes0              = grid_passes;
    rows0                = grid_rows;
    walk_if.scrub_en     = 1'b1;
    t0                   = cycle;
    while (grid_passes < passes0 + 1 && cycle - t0 < 10000) @(negedge clk);
    rows0 = grid_rows;
    t0    = cycle;
    while (grid_passes < passes0 + 2 && cycle - t0 < 10000) @(negedge clk);
    grid_strict = 1'b0;
    if (grid_passes < passes0 + 2) fail("idle scrub passes did not end");
    if (grid_rows - rows0 != ROWS) fail($sformatf("idle scrub pass of %0d rows", grid_rows - rows0));
    if (cycle - t0 > ROWS * 8 + GRID_SLACK)
      fail($sformatf("idle scrub pass took %0d cycles at period 8", cycle - t0));
    drain();
    audit("after idle scrub passes");

    // DR-16, SCRUB READ FIRST
    // A lookup offered while a scrub row of its set is in W1 or W2 leaves F0 in that cycle and cancels
    // the row, so the lookup finds the flip and corrects it. The row is read again and finds no error.
    // Offered while the scrub writes its correction in W3, it leaves F0 one cycle later.
    for (int stage_index = 1; stage_index <= 3; stage_index++) begin
      set_a = {m_scrub_row[stage_index] + ROW_W'(2), BANK_W'(stage_index)};
      flip_way(set_a, 6, FILTER_WORD_W'(1) << 11);
      t0 = cycle;
      while (!((stage_index == 1 && u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_rows.w1_set == set_a) ||
               (stage_index == 2 && u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == set_a) ||
               (stage_index == 3 && u_dut.u_walk.u_rows.w3_valid && u_dut.u_walk.u_rows.w3_set == set_a)) &&
             cycle - t0 < 100)
        @(negedge clk);
      if (cycle - t0 >= 100) fail($sformatf("scrub of the chosen set not seen in W%0d", stage_index));
      offer_alloc(set_a, absent_tag(set_a));
      t0 = cycle;
      do @(negedge clk); while (!last_fire && cycle - t0 < 20);
      idle_inputs();
      if (last_fire_cycle != t0 + (stage_index == 3 ? 1 : 0))
        fail($sformatf("lookup met a scrub row of its set in W%0d and left F0 %0d cycles late",
                       stage_index, last_fire_cycle - t0));
      t0 = cycle;
      while ((m_redo[stage_index] || m_scrub_row[stage_index] == row_of(set_a)) && cycle - t0 < 100)
        @(negedge clk);
      if (cycle - t0 >= 100) fail($sformatf("row cancelled in W%0d not read again", stage_index));
    end
    if (n_cancel_w1 < 1 || n_cancel_w2 < 1 || n_redo_rows < 1) fail("directed scrub cancels not seen");
    drain();

    // DR-16, LONE LOOKUP AT EVERY PHASE
    // With no errors in the array, a lone lookup of the row a bank scrubs next leaves F0 in the cycle it
    // is offered, at every offset from that row's read, in every bank.
    cancels0 = n_cancel_w1 + n_cancel_w2;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int offset = 0; offset < 12; offset++) begin
        t0 = cycle;
        while (!(u_dut.walk_rd_valid && u_dut.walk_rd_bank == BANK_W'(b)) && cycle - t0 < 100) @(negedge clk);
        if (cycle - t0 >= 100) fail($sformatf("no scrub read of bank %0d seen", b));
        set_a = {u_dut.walk_rd_row + 1'b1, BANK_W'(b)};
        repeat (offset) @(negedge clk);
        offer_alloc(set_a, absent_tag(set_a));
        t0 = cycle;
        do @(negedge clk); while (!last_fire && cycle - t0 < 20);
        idle_inputs();
        if (last_fire_cycle != t0)
          fail($sformatf("lone lookup of set %h, %0d cycles after the read before its row, left F0 %0d cycles late",
                         set_a, offset, last_fire_cycle - t0));
        drain();
      end
    end
    if (n_cancel_w1 + n_cancel_w2 - cancels0 < NUM_BANKS)
      fail($sformatf("lone lookups at every phase cancelled only %0d scrub rows", n_cancel_w1 + n_cancel_w2 - cancels0));

    // DR-16, TWO CORRECTIONS IN ONE BANK
    // Lookups keep bank 1 from the walker for 8 to 15 cycles, so the bank can owe two rows and read them
    // back to back. The rows next in line hold flips, except a row the walker has read already, whose read
    // cannot see a flip made after it. A lookup of the second row offered while the first writes its
    // correction waits for that write only, because it cancels the second row in W2, which is then read
    // again. The hold length moves against the grid until the case is met.
    yields0 = n_yields;
    met     = 1'b0;
    attempts = 0;
    while (attempts < 60 && !met) begin
      attempts++;
      for (int k = 0; k < 4; k++) begin
        set_c = {m_scrub_row[1] + ROW_W'(k), BANK_W'(1)};
        if (get_set(set_c).flips[3] == '0 && !walk_busy(set_c)) flip_way(set_c, 3, FILTER_WORD_W'(1) << 9);
      end
      hold = $urandom_range(8, 15);
      for (int c = 0; c < hold; c++) begin
        @(negedge clk);
        if (last_fire || !alloc_if.valid) begin
          set_c = {m_scrub_row[1] + ROW_W'(16 + c % 8), BANK_W'(1)};
          offer_alloc(set_c, absent_tag(set_c));
        end
      end
      idle_inputs();
      t0 = cycle;
      while (!(u_dut.u_walk.u_rows.w3_valid && bank_of(u_dut.u_walk.u_rows.w3_set) == BANK_W'(1) &&
               u_dut.u_walk.u_rows.w2_valid && bank_of(u_dut.u_walk.u_rows.w2_set) == BANK_W'(1) &&
               !u_dut.u_walk.u_rows.w2_pass && !u_dut.u_walk.u_rows.w2_claim && !bank_taken(u_dut.u_walk.u_rows.w3_set)) &&
             cycle - t0 < 24)
        @(negedge clk);
      if (cycle - t0 < 24) begin
        met   = 1'b1;
        set_b = u_dut.u_walk.u_rows.w2_set;
        offer_alloc(set_b, absent_tag(set_b));
        t0 = cycle;
        do @(negedge clk); while (!last_fire && cycle - t0 < 20);
        idle_inputs();
        if (last_fire_cycle != t0 + 1)
          fail($sformatf("lookup behind two corrections of its bank left F0 %0d cycles late", last_fire_cycle - t0));
        if (n_yields != yields0 + 1) fail("row behind a correction not cancelled for the waiting lookup");
        t0 = cycle;
        while ((m_redo[1] || m_scrub_row[1] == row_of(set_b)) && cycle - t0 < 100) @(negedge clk);
        if (cycle - t0 >= 100) fail("row cancelled behind a correction not read again");
      end
      drain();
    end
    if (!met) fail("two corrections of bank 1 never met back to back");
    else $display("tb_filter_pipe: two corrections of bank 1 met back to back after %0d holds", attempts);
    drain();

    // DR-16, REDO ROW AMONG CANCELS OF ITS BANK
    // Bank 2 owes rows and reads two back to back. A lookup cancels the first in W2, so it becomes the
    // redo row and the row behind it in W1 is dropped. Lookups of the redo row then cancel it again in
    // W1 and in W2, and lookups of the next rows of the bank are offered around its reads, so that the
    // bank's next row would sit beside it if the walker allowed that. The redo row must still be read,
    // and the model fails a cancel that replaces a redo row the bank still owes.
    // The case runs on its own random stream, so the phases after it draw as they did without it.
    stream = process::self().get_randstate();
    redo0    = n_redo_rows;
    cancels0 = n_redo_cancel_w1 + n_redo_cancel_w2;
    attempts = 0;
    rounds   = 0;
    while (attempts < 60 && rounds < 6) begin
      attempts++;
      hold = $urandom_range(8, 15);
      for (int c = 0; c < hold; c++) begin
        @(negedge clk);
        if (last_fire || !alloc_if.valid) begin
          set_c = {m_scrub_row[2] + ROW_W'(16 + c % 8), BANK_W'(2)};
          offer_alloc(set_c, absent_tag(set_c));
        end
      end
      idle_inputs();
      t0 = cycle;
      while (!(u_dut.u_walk.u_rows.w1_valid && bank_of(u_dut.u_walk.u_rows.w1_set) == BANK_W'(2) &&
               u_dut.u_walk.u_rows.w1_scrub && !u_dut.u_walk.u_rows.w1_claim &&
               u_dut.u_walk.u_rows.w2_valid && bank_of(u_dut.u_walk.u_rows.w2_set) == BANK_W'(2) &&
               !u_dut.u_walk.u_rows.w2_pass && !u_dut.u_walk.u_rows.w2_claim) &&
             cycle - t0 < 24)
        @(negedge clk);
      if (cycle - t0 < 24) begin
        set_b = u_dut.u_walk.u_rows.w2_set;
        offer_alloc(set_b, absent_tag(set_b));
        t0 = cycle;
        do @(negedge clk); while (!last_fire && cycle - t0 < 20);
        idle_inputs();
      end
      // an F3 write of the bank can hold the lookup past the row's W2 cycle
      if (cycle - t0 < 20 && last_fire_cycle == t0) begin
        int unsigned recancels;
        recancels = n_redo_cancel_w1 + n_redo_cancel_w2;
        if (!m_redo[2] || m_redo_row[2] != row_of(set_b))
          fail($sformatf("row %h of bank 2 cancelled in W2 is not the redo row", row_of(set_b)));
        hits_w1 = 0;
        hits_w2 = 0;
        t0      = cycle;
        while (m_redo[2] && cycle - t0 < 200) begin
          if (alloc_if.valid && !last_fire) begin
            // the offer stands until it leaves F0
          end else if (hits_w1 < 1 && u_dut.u_walk.u_rows.w1_valid && u_dut.u_walk.u_sched.w1_redo &&
                       u_dut.u_walk.u_rows.w1_set == set_b && !u_dut.u_walk.u_rows.w1_claim) begin
            hits_w1++;
            offer_alloc(set_b, absent_tag(set_b));
          end else if (hits_w2 < 1 && u_dut.u_walk.u_rows.w2_valid && u_dut.u_walk.u_rows.w2_set == set_b &&
                       !u_dut.u_walk.u_rows.w2_claim) begin
            hits_w2++;
            offer_alloc(set_b, absent_tag(set_b));
          end else if ($urandom_range(0, 99) < 50) begin
            set_c = {m_scrub_row[2] + ROW_W'($urandom_range(0, 2)), BANK_W'(2)};
            if (set_c != set_b) offer_alloc(set_c, absent_tag(set_c));
            else idle_inputs();
          end else begin
            idle_inputs();
          end
          @(negedge clk);
        end
        idle_inputs();
        if (m_redo[2]) fail($sformatf("redo row %h of bank 2 not read after its cancels", row_of(set_b)));
        // an offer still waiting in F0 can let the redo row pass, so only a round with a cancel counts
        if (n_redo_cancel_w1 + n_redo_cancel_w2 != recancels) rounds++;
      end
      drain();
    end
    if (rounds < 6) fail($sformatf("redo row among cancels met only %0d times in %0d holds", rounds, attempts));
    else $display("tb_filter_pipe: redo row among cancels met %0d times after %0d holds, %0d redo rows read",
                  rounds, attempts, n_redo_rows - redo0);
    if (n_redo_cancel_w1 + n_redo_cancel_w2 - cancels0 < rounds)
      fail($sformatf("redo rows cancelled again only %0d times in %0d rounds",
                     n_redo_cancel_w1 + n_redo_cancel_w2 - cancels0, rounds));
    drain();
    process::self().set_randstate(stream);
    audit("after the scrub cancels");

    // DR-04, LOOKUP FIRST
    // Lookups of one set back to back hold the scrub of it, which then reads the corrected row.
    set_b = {m_scrub_row[2] + ROW_W'(1), BANK_W'(2)};
    flip_way(set_b, 2, FILTER_WORD_W'(1) << 17);
    for (int i = 0; i < 12; i++) lookup(set_b, hot_tag[i % HOT_TAGS], t0);
    drain();
    audit("after the interlock cases");

    // INJECTION
    // At F3 writes: one bit, two bits and one in a spare bit, then any set. By the walker: a set whose
    // scrub finds a correctable error is written with the injected flip.
    // A lookup parked on busy ways writes nothing, so misses are looked up until the arm is taken.
    set_a = hot_set[4];
    arm_injection(1'b0, set_a, 3, 7, 0, 1'b0);
    lookups_until_written(set_a, "one bit at F3");
    lookup(set_a, hot_tag[0], t0);
    arm_injection(1'b0, set_a, 5, 1, 22, 1'b1);
    lookups_until_written(set_a, "two bits at F3");
    lookup(set_a, hot_tag[0], t0);
    arm_injection(1'b0, set_a, 0, 31, 0, 1'b0);
    lookups_until_written(set_a, "spare bit at F3");
    lookup(set_a, hot_tag[0], t0);
    arm_injection(1'b1, '0, 2, 4, 9, 1'b1);
    fork
      begin
        random_traffic(400, 60, 10, 0);
        idle_inputs();
      end
      wait_injected("any set", 400);
    join
    drain();
    set_b = {m_scrub_row[3] + ROW_W'(1), BANK_W'(3)};
    flip_way(set_b, 7, FILTER_WORD_W'(1) << 2);
    arm_injection(1'b0, set_b, 1, 13, 0, 1'b0);
    wait_injected("by the scrub", 100);
    set_b = {m_scrub_row[0] + ROW_W'(1), BANK_W'(0)};
    flip_way(set_b, 0, FILTER_WORD_W'(1) << 5);
    arm_injection(1'b1, '0, 6, 3, 0, 1'b0);
    wait_injected("any set by the scrub", 100);
    drain();
    audit("after injections");

    // SCRUB UNDER LOAD
    // Rows keep to the grid: over the window the count is within a few of one per period.
    walk_if.scrub_period = SCRUB_PERIOD_W'(36);
    rows0 = grid_rows;
    t0    = cycle;
    random_traffic(18000, 85, 20, 20);
    if ((grid_rows - rows0) + 3 < (cycle - t0) / 36) begin
      fail($sformatf("%0d scrub rows in %0d cycles at period 36", grid_rows - rows0, cycle - t0));
    end
    walk_if.scrub_period = SCRUB_PERIOD_W'(8);
    random_traffic(8000, 85, 20, 30);
    walk_if.scrub_en = 1'b0;
    drain();
    audit("after scrub under load");

    // SCRUB CANCEL UNDER LOAD
    // Lookups aim at the rows the scrubber reads next, so they meet scrub reads of their sets in W1 and
    // W2, and a bank held up by them reads rows back to back.
    walk_if.scrub_en = 1'b1;
    cancel_traffic(8000);
    walk_if.scrub_en = 1'b0;
    drain();
    audit("after scrub cancels under load");

    // ERR WAY CLEAR
    // ERR ways placed and made by double flips turn to I while lookups go on.
    for (int i = 0; i < 40; i++) begin
      set_a = SET_W'($urandom);
      place_entry(set_a, $urandom_range(0, NUM_WAYS - 1), ERR_ENTRY_TB);
    end
    @(negedge clk);
    walk_if.clear_start = 1'b1;
    @(negedge clk);
    walk_if.clear_start = 1'b0;
    fork
      begin
        random_traffic(6000, 70, 20, 0);
        idle_inputs();
      end
      wait_pass_end("clear", 30000);
    join
    drain();
    foreach (model[s]) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (model[s].entry[w].state == FST_ERR)
          fail($sformatf("set %h way %0d still ERR after the clear pass", s, w));
      end
    end
    if (clear_ends < 1) fail("clear pass did not report its end");
    audit("after the clear pass");

    // SWEEP
    // Clusters 2 and 5 are swept, and cluster 7 is added half way and gets a pass of its own. U lines
    // of swept clusters are reclaimed, with the reserved entry often missing and ways often busy.
    policy = POLICY_DIRECTED;
    held_lines = 0;
    for (int i = 0; i < 48; i++) begin
      set_a = SET_W'($urandom);
      place_entry(set_a, 0, entry_of(FST_S, 8'b0010_0110));
      place_entry(set_a, 1, entry_of(FST_S, 8'b0000_0100));
      place_entry(set_a, 2, entry_of(FST_U, 8'b0010_0000));
      place_entry(set_a, 3, entry_of(FST_U, 8'b0000_0010));
      place_entry(set_a, 4, ERR_ENTRY_TB);
      place_entry(set_a, 5, entry_of(FST_U, 8'b1000_0000));
      if (i % 3 == 0) place_entry(set_a, 6, entry_of(FST_U, 8'b0000_0100));
      sweep_sets.push_back(set_a);
    end
    foreach (model[s]) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (model[s].entry[w].state == FST_U && (model[s].entry[w].presence & 8'b1010_0100) != '0)
          held_lines++;
      end
    end
    reclaims0     = n_reclaims;
    p_free_gap    = 12;
    p_walk_busy   = 15;
    p_victim_open = 20;
    done_log.delete();
    @(negedge clk);
    walk_if.sweep_req = 8'b0010_0100;
    t0 = cycle;
    while (!(m_pass_active && m_pass_set > SET_W'(NUM_SETS / 2)) && cycle - t0 < 40000) @(negedge clk);
    walk_if.sweep_req = 8'b1010_0100;
    wait_pass_end("sweep", 150000);
    drain();
    if (done_log.size() != 2 || done_log[0] !== 8'b0010_0100 || done_log[1] !== 8'b1000_0000) begin
      fail($sformatf("sweep_done masks %p, expected 24 then 80", done_log));
    end
    if (n_reclaims - reclaims0 != held_lines) begin
      fail($sformatf("%0d reclaims for %0d U lines of swept clusters", n_reclaims - reclaims0,
                     held_lines));
    end
    foreach (model[s]) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        m = model[s];
        if (m.entry[w].state inside {FST_S, FST_U} && (m.entry[w].presence & 8'b1010_0100) != '0)
          fail($sformatf("set %h way %0d keeps a swept presence bit", s, w));
      end
    end
    foreach (sweep_sets[i]) begin
      m = get_set(sweep_sets[i]);
      if (m.entry[4].state != FST_ERR) fail("the sweep changed an ERR way");
    end
    audit("after the sweep");

    // SWEEP BESIDE LOOKUPS
    // Swept clusters stay requested, so nothing is swept again until the request falls.
    policy            = POLICY_RANDOM;
    walk_if.sweep_req = '0;
    repeat (2) @(negedge clk);
    walk_if.sweep_req = 8'b0100_0000;
    walk_if.scrub_en  = 1'b1;
    fork
      begin
        random_traffic(8000, 70, 20, 10);
        idle_inputs();
      end
      wait_pass_end("sweep beside lookups", 60000);
    join
    walk_if.scrub_en  = 1'b0;
    drain();
    audit("after the sweep beside lookups");
    walk_if.sweep_req = '0;
    p_walk_busy       = 0;
    p_victim_open     = 0;

    // QUEUED AND SHARED PASSES
    // A START during a clear pass queues a second pass, and a sweep requested meanwhile shares it.
    // clear_pass falls for a cycle between the two. ERR ways placed behind the first pass are left
    // for the second.
    for (int i = 0; i < 24; i++) begin
      set_a = SET_W'($urandom);
      place_entry(set_a, 0, ERR_ENTRY_TB);
      place_entry(set_a, 1, entry_of(FST_S, 8'b0000_1001));
    end
    // a sweep of an earlier sequence may still run, and a START would queue behind it
    wait_pass_end("earlier", 60000);
    repeat (8) @(negedge clk);
    gaps0   = n_clear_gaps;
    ends0   = clear_ends;
    shared0 = n_shared_passes;
    done_log.delete();
    @(negedge clk);
    walk_if.clear_start = 1'b1;
    @(negedge clk);
    walk_if.clear_start = 1'b0;
    t0 = cycle;
    while (!(m_pass_active && m_pass_clear && m_pass_set > SET_W'(NUM_SETS / 2)) && cycle - t0 < 40000)
      @(negedge clk);
    for (int i = 0; i < 16; i++) begin
      do set_a = SET_W'($urandom_range(0, NUM_SETS / 2 - 48)); while (walk_busy(set_a) || set_locked(set_a));
      place_entry(set_a, 2, ERR_ENTRY_TB);
      place_entry(set_a, 3, entry_of(FST_S, 8'b0000_1000));
    end
    walk_if.sweep_req   = 8'b0000_1000;
    walk_if.clear_start = 1'b1;
    @(negedge clk);
    walk_if.clear_start = 1'b0;
    // Lookups write random presence bits, so they end before the first pass does, which is at least three
    // cycles a set for the sets left.
    fork
      begin
        random_traffic(ROWS * 5, 70, 20, 0);
        idle_inputs();
      end
      wait_pass_end("queued clear and sweep", 60000);
    join
    drain();
    if (clear_ends - ends0 != 2) fail($sformatf("%0d clear pass ends, expected 2", clear_ends - ends0));
    if (n_clear_gaps - gaps0 != 1)
      fail($sformatf("clear_pass fell %0d times between two queued passes", n_clear_gaps - gaps0));
    if (n_shared_passes - shared0 != 1) fail("the sweep did not share the second clear pass");
    if (done_log.size() != 1 || done_log[0] !== 8'b0000_1000)
      fail($sformatf("sweep_done masks %p, expected 08", done_log));
    foreach (model[s]) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        m = model[s];
        if (m.entry[w].state == FST_ERR) fail($sformatf("set %h way %0d still ERR after two passes", s, w));
        if (m.entry[w].state inside {FST_S, FST_U} && m.entry[w].presence[3])
          fail($sformatf("set %h way %0d keeps the presence bit of swept cluster 3", s, w));
      end
    end
    audit("after queued and shared passes");
    walk_if.sweep_req = '0;
  endtask


  // ---------------------------------------------------------------------------
  // SCRUB CATCH-UP
  // ---------------------------------------------------------------------------
  // Waits until no walk row has been in flight for two cycles, so the scrub_row pulses have settled.
  task automatic walk_settle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 2) begin
      @(negedge clk);
      quiet = u_dut.walk_lock_valid == '0 ? quiet + 1 : 0;
    end
  endtask

  // Lookups read bank 0 in every cycle they can, at the shortest period, for CATCHUP_LOAD cycles. Bank 0
  // falls LATE_ROWS rows behind and then reads one forced row a period. The other banks have no lookups,
  // so their rows must stay on the grid throughout.
  localparam int unsigned CATCHUP_PERIOD = 8;
  localparam int unsigned CATCHUP_LOAD = 3000;  // cycles
  localparam int unsigned LATE_ROWS = 32;  // rows owed after a scrub row before it is forced
  // The model counts a row due up to half a period early and a read only when it leaves W2, so it may
  // show two rows more than the walker's own count.
  localparam int unsigned OWED_SLACK = 2;

  // FORCED ROWS
  // Every cycle in which the walker keeps lookups out of a bank with no walk write waiting there must
  // carry a forced read of that bank, so a forced row costs one lookup slot. A forced scrub row of bank 0
  // must find at least LATE_ROWS + 1 rows owed in the model.
  bit          fw_on;
  int unsigned fw_holds;  // bank 0 held with a lookup of bank 0 offered and no walk write waiting
  int unsigned fw_reads;  // forced reads of bank 0
  int unsigned fw_early;
  int unsigned fw_min_owed;

  always @(posedge clk) begin
    if (rst_n && fw_on) begin
      logic forced_read;
      logic w3_bank0;
      logic offered0;
      forced_read = u_dut.walk_rd_valid && u_dut.walk_rd_bank == '0 &&
                    (u_dut.u_walk.u_sched.pick & u_dut.u_walk.u_sched.copy_forced[u_dut.u_walk.u_sched.counted_q]) != '0;
      w3_bank0    = u_dut.u_walk.u_rows.w3_valid && bank_of(u_dut.u_walk.u_rows.w3_set) == '0;
      offered0    = (alloc_if.valid && bank_of(set_of(line_of(alloc_if.req.addr))) == '0) ||
                    (reissue_if.valid && bank_of(set_of(line_of(reissue_if.req.addr))) == '0);
      if (u_dut.walk_hold_banks[0] && !w3_bank0) begin
        if (!forced_read) fail("bank 0 kept from lookups without a forced read or a walk write");
        if (offered0) fw_holds++;
      end
      if (forced_read && u_dut.u_walk.u_sched.pick[0]) begin
        fw_reads++;
        if (cu_on && cu_owed < int'(fw_min_owed)) fw_min_owed = cu_owed;
        if (cu_on && cu_owed < int'(LATE_ROWS + 1)) fw_early++;
      end
    end
  end

  // WHOLE PASS UNDER LOAD
  // Lookups read bank 0 in every cycle they can for a whole pass at the reset period, from the cycle the
  // scrub is enabled. The pass must end within PASS_LIMIT cycles of its start.
  localparam int unsigned RESET_PERIOD = 36;
  localparam int unsigned PASS_LIMIT = 40000;

  task automatic forced_pass();
    logic [SET_W-1:0] sets[8];
    int unsigned      t0;
    int unsigned      fires;
    int unsigned      next;
    int unsigned      length;

    policy        = POLICY_READ;
    p_walk_busy   = 0;
    p_victim_open = 0;
    walk_if.scrub_en = 1'b0;
    drain();
    for (int i = 0; i < 8; i++) sets[i] = {ROW_W'($urandom), BANK_W'(0)};

    walk_if.scrub_period = SCRUB_PERIOD_W'(RESET_PERIOD);
    walk_if.scrub_en     = 1'b1;
    fw_holds = 0;
    fw_reads = 0;
    fw_on    = 1'b1;
    fires    = 0;
    next     = 0;
    t0       = cycle;
    while (!walk_if.scrub_pass && cycle - t0 < PASS_LIMIT + 1000) begin
      @(negedge clk);
      if (last_fire) fires++;
      if (last_fire || !alloc_if.valid) begin
        offer_alloc(sets[next], pick_tag());
        next = (next + 1) % 8;
      end
    end
    length = cycle - t0;
    idle_inputs();
    fw_on = 1'b0;
    $display("tb_filter_pipe: pass under bank 0 load %0d cycles (limit %0d, idle grid %0d), %0d lookups of bank 0, %0d forced reads of bank 0, %0d cycles bank 0 held from an offered lookup",
             length, PASS_LIMIT, ROWS * RESET_PERIOD, fires, fw_reads, fw_holds);
    if (length > PASS_LIMIT) fail($sformatf("pass under bank 0 load took %0d cycles", length));
    if (fires < length * 3 / 4) fail($sformatf("only %0d lookups of bank 0 in %0d cycles", fires, length));
    if (fw_reads < ROWS - LATE_ROWS - OWED_SLACK)
      fail($sformatf("only %0d forced reads of bank 0 in a pass under load", fw_reads));
    if (fw_holds > fw_reads)
      fail($sformatf("%0d forced reads of bank 0 held lookups in %0d cycles", fw_reads, fw_holds));
    walk_if.scrub_en = 1'b0;
    drain();
    audit("after the pass under load");
    policy = POLICY_RANDOM;
  endtask

  task automatic scrub_catchup();
    logic        [SET_W-1:0] sets[8];
    int unsigned             t0;
    int unsigned             release_cycle;
    int unsigned             load_cycles;
    int unsigned             fires;
    int unsigned             lookups0;
    int unsigned             rows0;
    int unsigned             writes0;
    int unsigned             reads0;
    int unsigned             owed_at_release;
    int unsigned             full_at_release;
    int unsigned             catchup_cycles;
    int unsigned             catchup_bound;
    int unsigned             catchup_rows;
    int unsigned             catchup_writes;
    int unsigned             expected_reads;
    int unsigned             next;
    int unsigned             gap_at_release;
    int unsigned             spacing;
    int                      worst;

    policy        = POLICY_READ;
    p_walk_busy   = 0;
    p_victim_open = 0;
    walk_if.scrub_en = 1'b0;
    drain();
    for (int i = 0; i < 8; i++) sets[i] = {ROW_W'($urandom), BANK_W'(0)};

    // CALIBRATION
    // The first row of every bank on an idle grid fixes the offset of its rows.
    cu_on        = 1'b1;
    cu_exact     = 1'b1;
    cu_anchored  = '0;
    cu_period    = CATCHUP_PERIOD;
    cu_owed      = 0;
    cu_rotated      = 0;
    cu_max_owed  = 0;
    cu_worst_gap = 0;
    cu_off_grid  = 0;
    cu_passes    = 0;
    for (int b = 0; b < NUM_BANKS; b++) cu_worst_lag[b] = 0;
    cu_pass_cycle.delete();
    walk_if.scrub_period = SCRUB_PERIOD_W'(CATCHUP_PERIOD);
    walk_if.scrub_en     = 1'b1;
    t0 = cycle;
    while (cu_anchored != '1 && cycle - t0 < 100) @(negedge clk);
    if (cu_anchored != '1) fail("catch-up: a bank read no row after the scrub was enabled");
    repeat (20 * CATCHUP_PERIOD) @(negedge clk);
    walk_settle();
    cu_skew_base = row_skew();
    cu_skew_low  = 0;
    cu_skew_high = 0;
    if (cu_off_grid != 0) fail($sformatf("catch-up: %0d idle rows off their grid, first %s", cu_off_grid, cu_off_note));
    cu_exact = 1'b0;

    // LOAD ON BANK 0
    // Eight sets of bank 0 in turn never meet the set interlock, so only F3 writes and forced rows keep
    // a lookup out of F0.
    lookups0    = n_lookups;
    reads0      = cu_read[0];
    fires       = 0;
    next        = 0;
    fw_holds    = 0;
    fw_reads    = 0;
    fw_early    = 0;
    fw_min_owed = ROWS;
    fw_on       = 1'b1;
    t0          = cycle;
    while (cycle - t0 < CATCHUP_LOAD) begin
      @(negedge clk);
      if (last_fire) fires++;
      if (last_fire || !alloc_if.valid) begin
        offer_alloc(sets[next], pick_tag());
        next = (next + 1) % 8;
      end
    end
    idle_inputs();
    fw_on = 1'b0;
    release_cycle   = cycle;
    load_cycles     = cycle - t0;
    owed_at_release = cu_owed;
    full_at_release = cu_rotated;
    gap_at_release  = cu_worst_gap;
    worst           = 0;
    for (int b = 1; b < NUM_BANKS; b++) if (cu_worst_lag[b] > worst) worst = cu_worst_lag[b];
    $display("tb_filter_pipe: catch-up load %0d cycles, %0d lookups of bank 0 (%0d checked in F2), %0d rows of bank 0 read, longest wait %0d cycles",
             load_cycles, fires, n_lookups - lookups0, cu_read[0] - reads0, gap_at_release);
    $display("tb_filter_pipe: catch-up release with %0d rows owed (most %0d), %0d rows moved on a full count, banks 1 to 3 at most %0d %0d %0d rows behind",
             owed_at_release, cu_max_owed, full_at_release, cu_worst_lag[1], cu_worst_lag[2],
             cu_worst_lag[3]);
    $display("tb_filter_pipe: catch-up %0d forced reads of bank 0, %0d cycles bank 0 held from an offered lookup, %0d rows owed at least at a forced read",
             fw_reads, fw_holds, fw_min_owed);
    if (cu_max_owed < LATE_ROWS || cu_max_owed > LATE_ROWS + 1 + OWED_SLACK)
      fail($sformatf("catch-up: bank 0 owed up to %0d rows under load, forced after %0d", cu_max_owed, LATE_ROWS));
    if (fw_early != 0)
      fail($sformatf("catch-up: %0d rows of bank 0 forced with fewer than %0d rows owed", fw_early, LATE_ROWS + 1));
    if (fw_reads < (load_cycles / CATCHUP_PERIOD - LATE_ROWS - OWED_SLACK) * 3 / 4)
      fail($sformatf("catch-up: only %0d forced reads of bank 0 in %0d cycles", fw_reads, load_cycles));
    if (fw_holds > fw_reads)
      fail($sformatf("catch-up: %0d forced reads of bank 0 held lookups in %0d cycles", fw_reads, fw_holds));
    if (full_at_release != 0)
      fail($sformatf("catch-up: %0d rows of bank 0 moved on a full count under load", full_at_release));
    if (fires < load_cycles * 3 / 4)
      fail($sformatf("catch-up: only %0d lookups of bank 0 in %0d cycles", fires, load_cycles));
    if (worst > 1)
      fail($sformatf("catch-up: banks without lookups fell up to %0d rows behind their grid", worst));

    // CATCH-UP
    // With bank 0 alone behind, the walker must read two rows in three cycles, four of each period on
    // the grid and the rest from the backlog.
    rows0         = n_walk_rows;
    writes0       = n_walk_writes;
    catchup_bound = owed_at_release * CATCHUP_PERIOD * 3 / (2 * CATCHUP_PERIOD - 3 * NUM_BANKS) + 64;
    while (cu_owed > 1 && cycle - release_cycle < 40 * ROWS) @(negedge clk);
    catchup_cycles = cycle - release_cycle;
    catchup_rows   = n_walk_rows - rows0;
    catchup_writes = n_walk_writes - writes0;
    $display("tb_filter_pipe: catch-up took %0d cycles (bound %0d), %0d walk rows, %0d walk writes, %0d rows of bank 0 moved on a full count",
             catchup_cycles, catchup_bound, catchup_rows, catchup_writes, cu_rotated);
    if (cu_owed > 1) fail($sformatf("catch-up: bank 0 still owes %0d rows", cu_owed));
    if (catchup_cycles > catchup_bound)
      fail($sformatf("catch-up: %0d cycles to read the backlog, bound %0d", catchup_cycles, catchup_bound));
    if (catchup_rows + 8 < (catchup_cycles - 3 * catchup_writes) * 2 / 3)
      fail($sformatf("catch-up: %0d walk rows in %0d cycles", catchup_rows, catchup_cycles));
    if (cu_rotated > full_at_release + 1)
      fail($sformatf("catch-up: %0d more rows moved on a full count after the release", cu_rotated - full_at_release));

    // BACK ON THE GRID
    // Every bank must return to the offset of its first row, and whole passes must be ROWS periods.
    repeat (4 * CATCHUP_PERIOD) @(negedge clk);
    cu_exact    = 1'b1;
    cu_off_grid = 0;
    cu_passes   = 0;
    for (int b = 0; b < NUM_BANKS; b++) cu_worst_lag[b] = 0;
    cu_pass_cycle.delete();
    t0 = cycle;
    while (cu_passes < 3 && cycle - t0 < 4 * ROWS * CATCHUP_PERIOD) @(negedge clk);
    walk_settle();
    cu_exact = 1'b0;
    if (cu_pass_cycle.size() < 3) begin
      fail($sformatf("catch-up: %0d scrub passes after the catch-up", cu_pass_cycle.size()));
    end else begin
      for (int i = 1; i < 3; i++) begin
        spacing = cu_pass_cycle[i] - cu_pass_cycle[i-1];
        $display("tb_filter_pipe: scrub pass after the catch-up %0d cycles", spacing);
        if (spacing != ROWS * CATCHUP_PERIOD)
          fail($sformatf("catch-up: scrub pass of %0d cycles, expected %0d", spacing,
                         ROWS * CATCHUP_PERIOD));
      end
    end
    if (cu_off_grid != 0)
      fail($sformatf("catch-up: %0d rows read off their grid after the catch-up, first %s", cu_off_grid,
                     cu_off_note));
    expected_reads = cu_due[0] - cu_rotated;
    $display("tb_filter_pipe: catch-up bank 0 read %0d rows of %0d due and %0d moved on, banks 1 to 3 %0d %0d %0d of %0d %0d %0d",
             cu_read[0], cu_due[0], cu_rotated, cu_read[1], cu_read[2], cu_read[3], cu_due[1], cu_due[2],
             cu_due[3]);
    if (cu_read[0] + 1 < expected_reads || cu_read[0] > expected_reads + 1)
      fail($sformatf("catch-up: bank 0 read %0d rows, expected %0d", cu_read[0], expected_reads));
    if (cu_read[1] + 1 < cu_due[1] || cu_read[2] + 1 < cu_due[2] || cu_read[3] + 1 < cu_due[3])
      fail($sformatf("catch-up: banks without lookups skipped %0d %0d %0d rows", cu_due[1] - cu_read[1],
                     cu_due[2] - cu_read[2], cu_due[3] - cu_read[3]));
    if (row_skew() != cu_skew_base || cu_skew_high - cu_skew_low > 2)
      fail($sformatf("catch-up: scrub_row pulses %0d from the rows every bank read, %0d to %0d on the way",
                     row_skew() - cu_skew_base, cu_skew_low, cu_skew_high));
    cu_on = 1'b0;
    walk_if.scrub_en = 1'b0;
    drain();
    audit("after the scrub catch-up");
    policy = POLICY_RANDOM;
  endtask


  // ---------------------------------------------------------------------------
  // DIRECTED AND RANDOM SEQUENCES
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned             t0;
    int unsigned             t1;
    int unsigned             release_cycle;
    logic        [SET_W-1:0] set_a;
    logic        [SET_W-1:0] set_b;
    logic        [SET_W-1:0] set_c;
    set_model_t              m;

    errors              = 0;
    cycle               = 0;
    init_cycles         = 0;
    checking            = 1'b0;
    last_fire           = 1'b0;
    resets              = 0;
    first_cycle_lookups = 0;
    inits_completed     = 0;
    f3_now              = '0;
    f3_next             = '0;
    policy              = POLICY_DIRECTED;
    for (int s = 1; s <= 3; s++) stage[s] = '{valid: 1'b0, set: '0, trk: '0, req: '0};
    for (int i = 0; i < HOT_SETS; i++) begin
      // hot sets share banks and collide on purpose
      hot_set[i] = SET_W'($urandom) & ~SET_W'(3) | SET_W'(i % 3);
    end
    for (int i = 0; i < HOT_TAGS; i++) hot_tag[i] = TAG_W'($urandom);
    walk_if.scrub_en       = 1'b0;
    walk_if.scrub_period   = SCRUB_PERIOD_W'(36);
    walk_if.clear_start    = 1'b0;
    walk_if.sweep_req      = '0;
    walk_trk_if.err_parked = 1'b0;
    inject_if.filt_arm     = 1'b0;
    inject_if.filt_any_set = 1'b0;
    inject_if.filt_set     = '0;
    inject_if.filt_way     = '0;
    inject_if.filt_bit0    = '0;
    inject_if.filt_bit1    = '0;
    inject_if.filt_two     = 1'b0;
    inj_request            = 1'b0;
    inj_drop               = 1'b0;
    grid_strict            = 1'b0;
    grid_last              = 0;
    cu_on                  = 1'b0;
    cu_exact               = 1'b0;
    clear_pass_last        = 1'b0;
    p_free_gap             = 8;
    p_victim_open          = 0;
    p_walk_busy            = 0;
    walk_reset();
    rst_n = 1'b0;
    idle_inputs();
    alloc_if.req   = '0;
    alloc_if.trk   = '0;
    reissue_if.req = '0;
    reissue_if.trk = '0;

    // RESET AND INITIALIZATION
    // A head waits through the whole initialization and must leave F0 in its first cycle.
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
    set_a = hot_set[0];
    offer_alloc(set_a, hot_tag[0]);
    do @(negedge clk); while (!last_fire);
    idle_inputs();
    if (last_fire_cycle - release_cycle != INIT_CYCLES) begin
      fail($sformatf("first lookup left F0 %0d cycles after reset", last_fire_cycle - release_cycle
           ));
    end
    drain();
    audit("after the first lookup");

    // SET INTERLOCK
    // Back to back on one set, the second read waits for the first to leave F3.
    @(negedge clk);
    offer_alloc(set_a, hot_tag[0]);
    @(negedge clk);
    if (!last_fire) fail("lookup with a free pipeline did not leave F0");
    t0 = last_fire_cycle;
    offer_alloc(set_a, hot_tag[0]);
    do @(negedge clk); while (!last_fire);
    idle_inputs();
    if (last_fire_cycle - t0 != 4) begin
      fail($sformatf("same-set lookups %0d cycles apart, expected 4", last_fire_cycle - t0));
    end
    drain();

    // BANK RULE
    // A read offered while F3 writes its bank goes one cycle later, other banks are not held.
    set_b = set_a ^ SET_W'(4);
    set_c = set_a ^ SET_W'(1);
    lookup(set_a, absent_tag(set_a), t0);
    repeat (2) @(negedge clk);
    offer_alloc(set_b, hot_tag[2]);
    @(negedge clk);
    if (last_fire) fail("read left F0 while F3 wrote its bank");
    @(negedge clk);
    if (!last_fire || last_fire_cycle != t0 + 4)
      fail("read did not follow the F3 write of its bank");
    idle_inputs();
    drain();
    lookup(set_a, absent_tag(set_a), t0);
    repeat (2) @(negedge clk);
    offer_alloc(set_c, hot_tag[2]);
    @(negedge clk);
    if (!last_fire || last_fire_cycle != t0 + 3)
      fail("read was held by a F3 write of another bank");
    idle_inputs();
    drain();

    // RE-ISSUE PRIORITY
    @(negedge clk);
    offer_alloc(set_c ^ SET_W'(8), hot_tag[3]);
    offer_reissue(set_b ^ SET_W'(8), hot_tag[3]);
    @(negedge clk);
    if (!last_fire || stage[1].trk !== reissue_if.trk) fail("re-issue did not win F0");
    reissue_if.valid = 1'b0;
    @(negedge clk);
    if (!last_fire) fail("allocation did not follow the re-issue");
    drain();

    // ALLOCATION BESIDE A HELD RE-ISSUE
    // A re-issue held by the set interlock lets an allocation of a free set take F0 in that cycle.
    lookup(set_a, absent_tag(set_a), t0);
    offer_reissue(set_a, hot_tag[3]);
    offer_alloc(set_c ^ SET_W'(8), hot_tag[3]);
    @(negedge clk);
    if (!last_fire || stage[1].req !== alloc_if.req)
      fail("allocation waited behind a held re-issue");
    alloc_if.valid = 1'b0;
    do @(negedge clk); while (!last_fire);
    if (stage[1].req !== reissue_if.req || last_fire_cycle != t0 + 4)
      fail("held re-issue did not follow");
    idle_inputs();
    drain();

    // FILL AND VICTIM
    for (int i = 0; i < HOT_TAGS; i++) begin
      lookup(hot_set[1], hot_tag[i], t1);
    end
    for (int i = 0; i < HOT_TAGS; i++) begin
      lookup(hot_set[1], hot_tag[HOT_TAGS-1-i], t1);
    end
    drain();
    audit("after fill");

    // ERRORS
    // single flips in two ways, a double flip, a PLRU flip and a spare bit
    flip_way(hot_set[1], 2, FILTER_WORD_W'(1) << 5);
    flip_way(hot_set[1], 6, FILTER_WORD_W'(1) << 27);
    lookup(hot_set[1], hot_tag[0], t1);
    drain();
    flip_way(hot_set[1], 3, (FILTER_WORD_W'(1) << 0) | (FILTER_WORD_W'(1) << 29));
    flip_plru(hot_set[1], 7);
    lookup(hot_set[1], absent_tag(hot_set[1]), t1);
    drain();
    flip_way(hot_set[1], 4, FILTER_WORD_W'(1) << 31);
    flip_way(hot_set[1], 5, (FILTER_WORD_W'(1) << 12) | (FILTER_WORD_W'(1) << 13));
    flip_plru(hot_set[1], 2);
    lookup(hot_set[1], hot_tag[2], t1);
    lookup(hot_set[1], hot_tag[3], t1);
    drain();
    m = get_set(hot_set[1]);
    if (m.entry[3].state == FST_ERR) fail("ERR way was not taken back by the directed engine");
    if (n_ce < 1 || n_ue < 2 || n_plru_err < 2 || n_multi_ce < 1) begin
      fail("directed error cases were not all seen");
    end
    audit("after errors");

    // RANDOM TRAFFIC
    // The scrubber runs at its shortest period through the random sections.
    policy = POLICY_RANDOM;
    walk_if.scrub_period = SCRUB_PERIOD_W'(3);
    walk_if.scrub_en     = 1'b1;
    random_traffic(RANDOM_CYCLES / 2, 80, 15, 20);
    drain();
    audit("after random traffic");

    // RESET IN MID-TRAFFIC
    fork
      random_traffic(3000, 90, 20, 20);
      begin
        repeat (1500) @(negedge clk);
        apply_reset(2);
      end
    join
    random_traffic(RANDOM_CYCLES / 2, 60, 25, 30);
    fork
      random_traffic(2000, 90, 20, 0);
      begin
        repeat (500) @(negedge clk);
        apply_reset(1);
        // again while the arrays are being initialized
        repeat (400) @(negedge clk);
        apply_reset(3);
      end
    join
    drain();
    audit("after reset in traffic");
    random_traffic(4000, 70, 20, 30);
    drain();
    audit("at the end");

    walk_sequences();
    scrub_catchup();
    forced_pass();

    // SUMMARY
    $display(
        "tb_filter_pipe: %0d lookups, %0d hits, %0d victims, %0d without victim, %0d re-issues",
        n_lookups, n_hits, n_victims, n_no_victim, n_reissues);
    $display("tb_filter_pipe: %0d interlock stalls, %0d bank stalls, %0d CANCEL, %0d PARK",
             n_lock_stalls, n_bank_stalls, n_cancel, n_park);
    $display("tb_filter_pipe: %0d allocations beside a held re-issue, %0d of %0d initializations met by a lookup",
             n_alloc_past_reissue, first_cycle_lookups, inits_completed);
    $display(
        "tb_filter_pipe: %0d CE (%0d with several ways), %0d UE, %0d PLRU errors, %0d resets, %0d audits",
        n_ce, n_multi_ce, n_ue, n_plru_err, resets, n_audits);
    $display("tb_filter_pipe: %0d victims past busy ways, %0d lookups of a tag lost to a UE",
             n_busy_skips, n_err_hit_avoided);
    if (n_lookups < 20000 || n_hits < 1000 || n_victims < 500 || n_no_victim < 50 || n_busy_skips < 100 ||
        n_reissues < 1000 || n_alloc_past_reissue < 200 || n_lock_stalls < 1000 || n_bank_stalls < 200 || n_ce < 50 || n_ue < 20 ||
        n_multi_ce < 1 || n_plru_err < 20 || n_cancel < 100 || n_park < 100 || n_err_hit_avoided < 1 ||
        inits_completed != 3 || first_cycle_lookups != inits_completed) begin
      fail("a case was not reached often enough");
    end
    $display("tb_filter_pipe: walker %0d rows, %0d writes, %0d CE, %0d UE, %0d PLRU, %0d lookups held",
             n_walk_rows, n_walk_writes, n_scrub_ce, n_scrub_ue, n_scrub_plru, n_walk_stalls);
    $display("tb_filter_pipe: interlock %0d walks after a lookup, %0d lookups after a walk",
             n_walk_after_lookup, n_lookup_after_walk);
    $display("tb_filter_pipe: %0d reclaims, %0d refused, %0d on busy ways, %0d presence clears, %0d ERR clears",
             n_reclaims, n_reclaim_refused, n_reclaim_busy, n_sweep_cleared, n_err_cleared);
    $display("tb_filter_pipe: %0d injections at F3, %0d by the walker, %0d grid intervals checked",
             n_inject_f2, n_inject_walk, n_grid_checked);
    $display("tb_filter_pipe: %0d clear pass ends, %0d cycles of clear_pass, %0d gaps between queued passes, %0d shared passes",
             clear_ends, n_clear_pass_cycles, n_clear_gaps, n_shared_passes);
    $display("tb_filter_pipe: scrub rows cancelled %0d in W1 and %0d in W2 (%0d behind a walk write), %0d dropped beside them, %0d redo rows, %0d lookups held by claimed rows",
             n_cancel_w1, n_cancel_w2, n_yields, n_dropped, n_redo_rows, n_claim_holds);
    $display("tb_filter_pipe: %0d W1 cancels of the last row of a row of every bank", n_cancel_last_row);
    $display("tb_filter_pipe: redo rows cancelled again %0d in W1 and %0d in W2, %0d cycles with a bank's redo row in W1 beside a cancellable row of the bank in W2",
             n_redo_cancel_w1, n_redo_cancel_w2, n_redo_beside);
    if (n_cancel_w1 < 20 || n_cancel_w2 < 20 || n_redo_rows < 20 || n_dropped < 1 || n_claim_holds < 1 ||
        n_yields < 1 || n_cancel_last_row < 1 || n_redo_cancel_w1 < 1 || n_redo_cancel_w2 < 1) begin
      fail("a scrub cancel case was not reached often enough");
    end
    if (n_walk_rows < 20000 || n_walk_writes < 100 || n_scrub_ce < 20 || n_scrub_ue < 10 ||
        n_scrub_plru < 10 || n_walk_stalls < 50 || n_walk_after_lookup < 1 || n_lookup_after_walk < 1 ||
        n_reclaims < 20 || n_reclaim_refused < 1 || n_reclaim_busy < 1 || n_sweep_cleared < 20 ||
        n_err_cleared < 20 || n_inject_f2 < 3 || n_inject_walk < 2 || n_grid_checked < ROWS ||
        clear_ends < 3 || n_clear_pass_cycles < 3 * NUM_SETS || n_clear_gaps < 1 || n_shared_passes < 1 ||
        inj_expected != 0 || reclaim_queue.size() != 0) begin
      fail("a walker case was not reached often enough");
    end
    if (errors == 0) begin
      $display("tb_filter_pipe: PASS");
    end else begin
      $display("tb_filter_pipe: FAIL (%0d errors)", errors);
    end
    $finish;
  end

  // WATCHDOG
  initial begin
    #(10 * 1000000);
    $error("tb_filter_pipe: watchdog expired");
    $display("tb_filter_pipe: FAIL (watchdog)");
    $finish;
  end

endmodule
