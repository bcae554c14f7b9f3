// Snoop filter pipeline: banked SECDED arrays, lookup, victim choice, write-back and the walker.
module eh_filter_pipe
  import eh_pkg::*;
  import eh_filter_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          eh_alloc_if.filter   alloc,
          eh_reissue_if.filter reissue,
          eh_busy_if.filter    busy,
          eh_f2_if.filter      f2,
          eh_err_if.filter     err,
          eh_walk_if.filter    walk,
          eh_walk_trk_if.walker walk_trk,
          eh_inject_if.filter  inject
);

  localparam int unsigned LOCK_SLOTS = 3;  // reads in F1, F2 and F3

  // ---------------------------------------------------------------------------
  // INITIALIZATION
  // ---------------------------------------------------------------------------
  logic             init_busy;
  logic [ROW_W-1:0] init_row;
  logic             init_done;

  eh_filter_init u_init (
      .clk  (clk),
      .rst_n(rst_n),
      .busy (init_busy),
      .row  (init_row),
      .done (init_done)
  );

  assign alloc.init_done = init_done;

  // ---------------------------------------------------------------------------
  // F0: ARBITRATION, INTERLOCK, BANK CHECK
  // ---------------------------------------------------------------------------
  logic                                 f1_valid;
  logic     [     SET_W-1:0]            f1_set;
  logic     [     TRK_W-1:0]            f1_trk;
  trk_req_t                             f1_req;
  logic                                 f2_valid;
  logic     [     SET_W-1:0]            f2_set;
  logic     [     TRK_W-1:0]            f2_trk;
  trk_req_t                             f2_req;
  logic                                 f3_valid;
  logic     [     SET_W-1:0]            f3_set;
  logic                                 f3_entry_write;
  logic                                 f3_plru_write;

  logic     [LOCK_SLOTS-1:0]            lock_valid;
  logic     [LOCK_SLOTS-1:0][SET_W-1:0] lock_set;
  logic                                 f3_bank_write;
  logic                                 lookup_open;
  logic     [     SET_W-1:0]            reissue_set;
  logic     [     SET_W-1:0]            alloc_set;
  logic                                 reissue_free;
  logic                                 alloc_free;
  logic                                 reissue_enter;

  logic                                 f0_fire;
  logic     [     SET_W-1:0]            f0_set;
  logic     [     TRK_W-1:0]            f0_trk;
  trk_req_t                             f0_req;

  logic     [LOCK_SLOTS-1:0]            walk_lock_valid;
  logic     [LOCK_SLOTS-1:0][SET_W-1:0] walk_lock_set;
  logic     [ NUM_BANKS-1:0]            walk_hold_banks;
  logic                                 reissue_lookup_free;
  logic                                 alloc_lookup_free;
  logic                                 reissue_walk_free;
  logic                                 alloc_walk_free;
  logic     [ NUM_BANKS-1:0]            f0_wait_banks;

  // Only registered state feeds the checks below, so F2 decisions never reach the SRAM enables in one
  // cycle. Reset gates the readies because a transfer taken in a reset cycle would be lost.
  assign lock_valid    = {f3_valid, f2_valid, f1_valid};
  assign lock_set      = {f3_set, f2_set, f1_set};
  assign f3_bank_write = f3_entry_write || f3_plru_write;
  assign lookup_open   = init_done && rst_n;

  assign reissue_set   = set_of(line_of(reissue.req.addr));
  assign alloc_set     = set_of(line_of(alloc.req.addr));

  always_comb begin
    reissue_lookup_free = lookup_open;
    alloc_lookup_free   = lookup_open;

    // set interlock
    for (int s = 0; s < LOCK_SLOTS; s++) begin
      if (lock_valid[s] && lock_set[s] == reissue_set) begin
        reissue_lookup_free = 1'b0;
      end
      if (lock_valid[s] && lock_set[s] == alloc_set) begin
        alloc_lookup_free = 1'b0;
      end
    end

    // F3 write owns its bank
    if (f3_bank_write && bank_of(f3_set) == bank_of(reissue_set)) begin
      reissue_lookup_free = 1'b0;
    end
    if (f3_bank_write && bank_of(f3_set) == bank_of(alloc_set)) begin
      alloc_lookup_free = 1'b0;
    end
  end

  // Pass rows and claimed rows hold their sets from the read to the write, and every row holds its set in
  // W3. A scrub row in W1 or W2 holds nothing, because a lookup of its set cancels it. A walk write
  // waiting for its bank, or a walk read that has waited too long, keeps lookups out of that bank so F3
  // drains from it.
  always_comb begin
    reissue_walk_free = 1'b1;
    alloc_walk_free   = 1'b1;
    for (int s = 0; s < LOCK_SLOTS; s++) begin
      if (walk_lock_valid[s] && walk_lock_set[s] == reissue_set) begin
        reissue_walk_free = 1'b0;
      end
      if (walk_lock_valid[s] && walk_lock_set[s] == alloc_set) begin
        alloc_walk_free = 1'b0;
      end
    end
    if (walk_hold_banks[bank_of(reissue_set)]) begin
      reissue_walk_free = 1'b0;
    end
    if (walk_hold_banks[bank_of(alloc_set)]) begin
      alloc_walk_free = 1'b0;
    end
  end

  assign reissue_free = reissue_lookup_free && reissue_walk_free;
  assign alloc_free   = alloc_lookup_free && alloc_walk_free;

  // A re-issue that can enter wins F0. One held by the interlock or a bank lets an allocation pass.
  assign reissue_enter  = reissue.valid && reissue_free;
  assign reissue.ready  = reissue_free;
  assign alloc.f0_ready = !reissue_enter && alloc_free;

  // banks of waiting lookups, for the walker's cancel
  always_comb begin
    f0_wait_banks = '0;
    if (reissue.valid) begin
      f0_wait_banks[bank_of(reissue_set)] = 1'b1;
    end
    if (alloc.valid) begin
      f0_wait_banks[bank_of(alloc_set)] = 1'b1;
    end
  end

  assign f0_fire        = reissue_enter || alloc.fire;
  assign f0_set         = reissue_enter ? reissue_set : alloc_set;
  assign f0_trk         = reissue_enter ? reissue.trk : alloc.trk;
  assign f0_req         = reissue_enter ? reissue.req : alloc.req;

  // ---------------------------------------------------------------------------
  // BANKS
  // ---------------------------------------------------------------------------
  logic         [NUM_BANKS-1:0]                    bank_entry_wr_en;
  logic         [NUM_BANKS-1:0]                    bank_plru_wr_en;
  logic         [NUM_BANKS-1:0]                    bank_rd_en;
  logic         [NUM_BANKS-1:0][        ROW_W-1:0] bank_rd_row;
  logic         [NUM_BANKS-1:0][     ROW_BITS-1:0] bank_entry_rd;
  plru_word_t   [NUM_BANKS-1:0]                    bank_plru_rd;

  logic         [NUM_BANKS-1:0][        ROW_W-1:0] wr_row;
  logic         [NUM_BANKS-1:0][     ROW_BITS-1:0] wr_data;
  logic         [NUM_BANKS-1:0][     ROW_BITS-1:0] wr_mask;
  plru_word_t   [NUM_BANKS-1:0]                    wr_plru;
  filter_word_t [ NUM_WAYS-1:0]                    f3_row_data;
  logic         [ NUM_WAYS-1:0][FILTER_WORD_W-1:0] f3_row_mask;
  plru_word_t                                      f3_plru_word;
  logic         [NUM_BANKS-1:0]                    f0_banks;

  logic                                            walk_rd_valid;
  logic         [   BANK_W-1:0]                    walk_rd_bank;
  logic         [    ROW_W-1:0]                    walk_rd_row;
  logic                                            walk_wr_entry_en;
  logic                                            walk_wr_plru_en;
  logic         [   BANK_W-1:0]                    walk_wr_bank;
  logic         [    ROW_W-1:0]                    walk_wr_row;
  logic         [ ROW_BITS-1:0]                    walk_wr_data;
  logic         [ ROW_BITS-1:0]                    walk_wr_mask;

  // Zero is the codeword of an I entry and of a clear tree with its parity, because both codes are
  // linear, so initialization writes zeros to every row of the four banks at once. A walk write and an
  // F3 write never share a bank, so each bank takes its own write.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic f3_here;
    logic walk_here;

    assign f3_here   = bank_of(f3_set) == BANK_W'(b);
    assign walk_here = (walk_wr_entry_en || walk_wr_plru_en) && walk_wr_bank == BANK_W'(b);
    assign f0_banks[b] = f0_fire && bank_of(f0_set) == BANK_W'(b);

    assign wr_row[b]  = init_busy ? init_row : (walk_here ? walk_wr_row : row_of(f3_set));
    assign wr_data[b] = init_busy ? '0 : (walk_here ? walk_wr_data : f3_row_data);
    assign wr_mask[b] = init_busy ? '1 : (walk_here ? walk_wr_mask : f3_row_mask);
    assign wr_plru[b] = (init_busy || walk_here) ? '0 : f3_plru_word;

    assign bank_entry_wr_en[b] = init_busy || (f3_entry_write && f3_here) ||
                                 (walk_wr_entry_en && walk_wr_bank == BANK_W'(b));
    assign bank_plru_wr_en[b]  = init_busy || (f3_plru_write && f3_here) ||
                                 (walk_wr_plru_en && walk_wr_bank == BANK_W'(b));
    assign bank_rd_en[b]       = f0_banks[b] || (walk_rd_valid && walk_rd_bank == BANK_W'(b));
    assign bank_rd_row[b]      = f0_banks[b] ? row_of(f0_set) : walk_rd_row;

    eh_filter_bank u_bank (
        .clk          (clk),
        .entry_wr_en  (bank_entry_wr_en[b]),
        .plru_wr_en   (bank_plru_wr_en[b]),
        .wr_row       (wr_row[b]),
        .entry_wr_data(wr_data[b]),
        .entry_wr_mask(wr_mask[b]),
        .plru_wr_data (wr_plru[b]),
        .rd_en        (bank_rd_en[b]),
        .rd_row       (bank_rd_row[b]),
        .entry_rd_data(bank_entry_rd[b]),
        .plru_rd_data (bank_plru_rd[b])
    );
  end

  // ---------------------------------------------------------------------------
  // F1: SRAM READ
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else begin
      f1_valid <= f0_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (f0_fire) begin
      f1_set <= f0_set;
      f1_trk <= f0_trk;
      f1_req <= f0_req;
    end
  end

  assign busy.f1_valid = f1_valid;
  assign busy.f1_set   = f1_set;

  // SYNDROMES
  // The syndromes are taken from the macro outputs here, to keep their XOR trees off the F2 decision.
  filter_word_t  [NUM_WAYS-1:0] f1_word;
  filter_check_t [NUM_WAYS-1:0] f1_check;

  assign f1_word = bank_entry_rd[bank_of(f1_set)];

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_check
    assign f1_check[w] = check_of(f1_word[w].entry, f1_word[w].ecc);
  end

  // ---------------------------------------------------------------------------
  // F2: CORRECTION, COMPARE, VICTIM
  // ---------------------------------------------------------------------------
  filter_entry_t [NUM_WAYS-1:0] f2_raw;
  filter_check_t [NUM_WAYS-1:0] f2_check;
  plru_word_t                   f2_plru;
  filter_entry_t [NUM_WAYS-1:0] f2_entry;
  logic          [NUM_WAYS-1:0] f2_ce;
  logic          [NUM_WAYS-1:0] f2_ue;
  logic                         f2_plru_bad;
  logic          [  PLRU_W-1:0] f2_tree;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f2_valid <= 1'b0;
    end else begin
      f2_valid <= f1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_valid) begin
      f2_set  <= f1_set;
      f2_trk  <= f1_trk;
      f2_req  <= f1_req;
      f2_plru <= bank_plru_rd[bank_of(f1_set)];
      for (int w = 0; w < NUM_WAYS; w++) begin
        f2_raw[w]   <= f1_word[w].entry;
        f2_check[w] <= f1_check[w];
      end
    end
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_correct
    assign f2_entry[w] = corrected(f2_raw[w], f2_check[w]);
    assign f2_ce[w]    = f2_check[w].parity;
    assign f2_ue[w]    = !f2_check[w].parity && (f2_check[w].syndrome != '0);
  end

  // A tree with bad parity is used as all zeros and written back with good parity.
  assign f2_plru_bad = ^f2_plru;
  assign f2_tree     = f2_plru_bad ? '0 : f2_plru.tree;

  eh_filter_lookup u_lookup (
      .entry       (f2_entry),
      .ue          (f2_ue),
      .tag         (tag_of(line_of(f2_req.addr))),
      .busy_ways   (busy.f2_busy_ways),
      .tree        (f2_tree),
      .hit         (f2.lk.hit),
      .hit_way     (f2.lk.hit_way),
      .hit_entry   (f2.lk.hit_entry),
      .err_ways    (f2.lk.err_ways),
      .free_valid  (f2.lk.free_valid),
      .free_way    (f2.lk.free_way),
      .victim_valid(f2.lk.victim_valid),
      .victim_way  (f2.lk.victim_way),
      .victim_entry(f2.lk.victim_entry)
  );

  assign f2.valid  = f2_valid;
  assign f2.lk.trk = f2_trk;
  assign f2.lk.req = f2_req;

  // ---------------------------------------------------------------------------
  // F2: WRITE DECISION
  // ---------------------------------------------------------------------------
  logic                         decision_write;
  logic                         decision_touch;
  logic          [NUM_WAYS-1:0] way_write;
  filter_entry_t [NUM_WAYS-1:0] way_entry;

  // A cancelled or parked lookup keeps its set as it was, apart from the corrections.
  assign decision_write = f2.wr_valid && f2.outcome == F2_PROCEED;
  assign decision_touch = f2.plru_valid && f2.outcome == F2_PROCEED;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_fold
    logic decided;

    assign decided      = decision_write && f2.wr_way == WAY_W'(w);
    assign way_write[w] = decided || f2_ce[w] || f2_ue[w];
    assign way_entry[w] = decided ? f2.wr_entry : (f2_ue[w] ? ERR_ENTRY : f2_entry[w]);
  end

  // ---------------------------------------------------------------------------
  // ERROR INJECTION
  // ---------------------------------------------------------------------------
  // The arm is taken by the first write of a matching set, a lookup's or a walk's, and held taken until
  // the registers drop it. The chosen way is written with its current entry if the write left it alone.
  logic                     inj_taken_q;
  logic                     inj_open;
  logic [FILTER_WORD_W-1:0] inj_flip;
  logic                     f2_inject;
  logic                     walk_inj_take;
  logic                     walk_inj_written;
  logic [     NUM_WAYS-1:0] f2_way_write;

  assign inj_open  = inject.filt_arm && !inj_taken_q;
  assign inj_flip  = (FILTER_WORD_W'(1) << inject.filt_bit0) |
                     (inject.filt_two ? (FILTER_WORD_W'(1) << inject.filt_bit1) : '0);
  assign f2_inject = inj_open && f2_valid && |way_write &&
                     (inject.filt_any_set || inject.filt_set == f2_set);

  always_comb begin
    f2_way_write = way_write;
    if (f2_inject) begin
      f2_way_write[inject.filt_way] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // F3: WRITE-BACK
  // ---------------------------------------------------------------------------
  logic          [NUM_WAYS-1:0] f3_way_write;
  filter_entry_t [NUM_WAYS-1:0] f3_way_entry;
  logic          [  PLRU_W-1:0] f3_tree;
  logic                         f3_touch;
  logic          [   WAY_W-1:0] f3_touch_way;
  logic          [  PLRU_W-1:0] f3_tree_next;
  logic                         f3_inject;
  logic          [   WAY_W-1:0] f3_inj_way;
  logic      [FILTER_WORD_W-1:0] f3_flip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f3_valid       <= 1'b0;
      f3_entry_write <= 1'b0;
      f3_plru_write  <= 1'b0;
    end else begin
      f3_valid       <= f2_valid;
      f3_entry_write <= f2_valid && |way_write;
      f3_plru_write  <= f2_valid && (decision_touch || f2_plru_bad);
    end
  end

  always_ff @(posedge clk) begin
    if (f2_valid) begin
      f3_set       <= f2_set;
      f3_way_write <= f2_way_write;
      f3_way_entry <= way_entry;
      f3_tree      <= f2_tree;
      f3_touch     <= decision_touch;
      f3_touch_way <= f2.plru_way;
      f3_inject    <= f2_inject;
      f3_inj_way   <= inject.filt_way;
      f3_flip      <= inj_flip;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_taken_q      <= 1'b0;
      inject.filt_done <= 1'b0;
    end else begin
      inj_taken_q      <= inject.filt_arm && (inj_taken_q || f2_inject || walk_inj_take);
      inject.filt_done <= (f3_entry_write && f3_inject) || walk_inj_written;
    end
  end

  // Check bits are encoded in F3 to keep the encoders off the F2 decision path.
  eh_filter_row_enc u_row_enc (
      .entry    (f3_way_entry),
      .way_write(f3_way_write),
      .inject   (f3_inject),
      .inj_way  (f3_inj_way),
      .flip     (f3_flip),
      .data     (f3_row_data),
      .mask     (f3_row_mask)
  );

  eh_filter_plru_update u_plru_update (
      .tree     (f3_tree),
      .touch    (f3_touch),
      .way      (f3_touch_way),
      .tree_next(f3_tree_next)
  );

  assign f3_plru_word.tree   = f3_tree_next;
  assign f3_plru_word.parity = ^f3_tree_next;

  // ---------------------------------------------------------------------------
  // WALKER
  // ---------------------------------------------------------------------------
  eh_filter_walk #(
      .LOOKUP_SLOTS(LOCK_SLOTS)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .walk         (walk),
      .trk          (walk_trk),
      .err          (err),
      .lookup_valid (lock_valid),
      .lookup_set   (lock_set),
      .f3_bank_write(f3_bank_write),
      .f3_bank      (bank_of(f3_set)),
      .f0_wait_banks(f0_wait_banks),
      .reissue_fire (reissue_enter),
      .reissue_set  (reissue_set),
      .alloc_fire   (alloc.fire),
      .alloc_set    (alloc_set),
      .f2_valid     (f2_valid),
      .inj_open     (inj_open),
      .inj_any_set  (inject.filt_any_set),
      .inj_set      (inject.filt_set),
      .inj_way      (inject.filt_way),
      .inj_flip     (inj_flip),
      .inj_take     (walk_inj_take),
      .inj_written  (walk_inj_written),
      .rd_valid     (walk_rd_valid),
      .rd_bank      (walk_rd_bank),
      .rd_row       (walk_rd_row),
      .bank_entry_rd(bank_entry_rd),
      .bank_plru_rd (bank_plru_rd),
      .wr_entry_en  (walk_wr_entry_en),
      .wr_plru_en   (walk_wr_plru_en),
      .wr_bank      (walk_wr_bank),
      .wr_row       (walk_wr_row),
      .wr_data      (walk_wr_data),
      .wr_mask      (walk_wr_mask),
      .lock_valid   (walk_lock_valid),
      .lock_set     (walk_lock_set),
      .hold_banks   (walk_hold_banks)
  );

  // ---------------------------------------------------------------------------
  // ERROR EVENTS
  // ---------------------------------------------------------------------------
  eh_filter_err_report u_err_report (
      .clk       (clk),
      .rst_n     (rst_n),
      .valid     (f2_valid),
      .set       (f2_set),
      .ce        (f2_ce),
      .ue        (f2_ue),
      .plru_bad  (f2_plru_bad),
      .ce_event  (err.filt_ce),
      .ce_set    (err.filt_ce_set),
      .ce_way    (err.filt_ce_way),
      .ue_event  (err.filt_ue),
      .ue_set    (err.filt_ue_set),
      .ue_way    (err.filt_ue_way),
      .plru_event(err.plru_err),
      .plru_set  (err.plru_err_set)
  );

endmodule
