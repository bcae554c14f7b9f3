// Unit testbench of the line buffer against a slot model kept in the testbench.

module tb_line_buffer;
  import eh_pkg::*;
  import eh_csr_pkg::*;

  localparam int unsigned WRITERS = 5;
  localparam int unsigned READERS = 4;
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned CODE_W = HALF_W + LB_ECC_W;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned RESET_AT = 9000;
  localparam int unsigned MAX_OTHERS = 3;  // round robin among four

  typedef enum int {
    MODE_QUIET,
    MODE_RANDOM,
    MODE_CONFLICT
  } mode_e;

  typedef struct {
    logic [DATA_W-1:0] data;
    bit                poison;
    bit                known;
    int                flips[2];  // bits flipped in the RAM per half since the last write
  } slot_beat_t;

  typedef struct {
    int unsigned       due;
    logic [DATA_W-1:0] data;
    bit                poison;
    bit                check_data;
  } expect_t;

  typedef struct {
    int unsigned      due;
    logic [TRK_W-1:0] trk;
  } ue_expect_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  eh_lb_wr_if wr_if[WRITERS] ();
  eh_lb_rd_if rd_if[READERS] ();
  eh_err_if err_if ();
  eh_inject_if inj_if ();
  eh_csr_if csr_if ();

  eh_line_buffer dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_mem   (wr_if[0].buffer),
      .wr_up0   (wr_if[1].buffer),
      .wr_up1   (wr_if[2].buffer),
      .wr_io    (wr_if[3].buffer),
      .wr_atomic(wr_if[4].buffer),
      .rd_dn    (rd_if[0].buffer),
      .rd_mem   (rd_if[1].buffer),
      .rd_io    (rd_if[2].buffer),
      .rd_atomic(rd_if[3].buffer),
      .inj      (inj_if.lbuf),
      .err      (err_if.lbuf)
  );

  // The error manager counts the reports, so a lost or merged report shows in its record.
  logic irq_ce;
  logic irq_ue;
  logic irq_fence;

  eh_err_mgr u_mgr (
      .clk       (clk),
      .rst_n     (rst_n),
      .err       (err_if.mgr),
      .csr       (csr_if.mgr),
      .err_parked(1'b0),
      .irq_ce    (irq_ce),
      .irq_ue    (irq_ue),
      .irq_fence (irq_fence)
  );

  // error sources other than the line buffer are quiet
  assign err_if.filt_ce            = 1'b0;
  assign err_if.filt_ce_set        = '0;
  assign err_if.filt_ce_way        = '0;
  assign err_if.filt_ue            = 1'b0;
  assign err_if.filt_ue_set        = '0;
  assign err_if.filt_ue_way        = '0;
  assign err_if.plru_err           = 1'b0;
  assign err_if.plru_err_set       = '0;
  assign err_if.scrub_ce           = 1'b0;
  assign err_if.scrub_ce_set       = '0;
  assign err_if.scrub_ce_way       = '0;
  assign err_if.scrub_ue           = 1'b0;
  assign err_if.scrub_ue_set       = '0;
  assign err_if.scrub_ue_way       = '0;
  assign err_if.scrub_plru_err     = 1'b0;
  assign err_if.scrub_plru_err_set = '0;
  assign err_if.mem_poison         = 1'b0;
  assign err_if.mem_poison_trk     = '0;
  assign err_if.lost               = 1'b0;
  assign err_if.lost_line          = '0;
  assign err_if.broadcast          = 1'b0;
  assign err_if.fence              = 1'b0;
  assign err_if.fence_cluster      = '0;
  assign err_if.fence_cause        = '0;
  assign err_if.fence_line         = '0;
  assign csr_if.irq_enable         = '0;
  assign csr_if.irq_clear          = '0;

  logic [ERR_KINDS-1:0] err_clear;
  assign csr_if.err_clear = err_clear;

  // the filter side of the injection interface is not part of this unit
  assign inj_if.filt_arm     = 1'b0;
  assign inj_if.filt_any_set = 1'b0;
  assign inj_if.filt_set     = '0;
  assign inj_if.filt_way     = '0;
  assign inj_if.filt_bit0    = '0;
  assign inj_if.filt_bit1    = '0;
  assign inj_if.filt_two     = 1'b0;
  assign inj_if.filt_done    = 1'b0;

  logic [WRITERS-1:0]             wv;
  logic [WRITERS-1:0][ TRK_W-1:0] wtrk;
  logic [WRITERS-1:0][BEAT_W-1:0] wbeat;
  logic [WRITERS-1:0][DATA_W-1:0] wdata;
  logic [WRITERS-1:0]             wpoison;
  logic [WRITERS-1:0]             wready;
  logic [READERS-1:0]             rv;
  logic [READERS-1:0][ TRK_W-1:0] rtrk;
  logic [READERS-1:0][BEAT_W-1:0] rbeat;
  logic [READERS-1:0]             rnocheck;
  logic [READERS-1:0]             rready;
  logic [READERS-1:0]             rvalid;
  logic [READERS-1:0][DATA_W-1:0] rdata;
  logic [READERS-1:0]             rpoison;

  for (genvar w = 0; w < WRITERS; w++) begin : g_wr
    assign wr_if[w].valid  = wv[w];
    assign wr_if[w].trk    = wtrk[w];
    assign wr_if[w].beat   = wbeat[w];
    assign wr_if[w].data   = wdata[w];
    assign wr_if[w].poison = wpoison[w];
    assign wready[w]       = wr_if[w].ready;
  end

  for (genvar r = 0; r < READERS; r++) begin : g_rd
    assign rd_if[r].valid = rv[r];
    assign rd_if[r].trk   = rtrk[r];
    assign rd_if[r].beat  = rbeat[r];
    assign rd_if[r].nocheck = rnocheck[r];
    assign rready[r]      = rd_if[r].ready;
    assign rvalid[r]      = rd_if[r].rvalid;
    assign rdata[r]       = rd_if[r].rdata;
    assign rpoison[r]     = rd_if[r].rpoison;
  end

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // ---------------------------------------------------------------------------
  slot_beat_t  model               [NUM_TRK] [BEATS];
  expect_t     pending             [READERS] [    $];
  ue_expect_t  ue_pending          [      $];
  ue_expect_t  ce_pending          [      $];
  int unsigned ce_reports;
  int unsigned ce_since_reset;  // reports the manager must have counted
  int unsigned ue_since_reset;
  int unsigned busy_pairs;  // cycles with reports from both banks
  int unsigned busy_runs;  // three or more reports within two cycles
  int unsigned reports_last;
  int unsigned ce_expected;
  int unsigned inj_flips_written;
  int unsigned inj_done_due;
  bit          inj_done_expected;
  bit          inj_used;
  int unsigned inj_disarm_cycle;
  mode_e       mode;
  int unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned reads_corrected;
  int unsigned reads_uncorrectable;
  int unsigned reads_poisoned;
  int unsigned reads_forced;
  int unsigned ue_reports;
  int unsigned ue_dropped;
  int unsigned ce_dropped;
  int unsigned writes_done;
  int unsigned write_conflicts;
  int unsigned read_conflicts;
  int unsigned max_write_wait;
  int unsigned max_read_wait;
  int unsigned first_cycle_writes  [      2];
  int unsigned first_cycle_reads   [      2];
  int unsigned resets_done;
  int          others_granted_wr   [WRITERS];
  int          others_granted_rd   [READERS];
  int          wait_wr             [WRITERS];
  int          wait_rd             [READERS];
  bit          after_reset;

  function automatic int unsigned row_of_beat(input logic [TRK_W-1:0] trk,
                                              input logic [BEAT_W-1:0] beat);
    return 32'({trk[TRK_W-1:1], beat});
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // ERROR INJECTION INTO THE RAM ARRAY
  // ---------------------------------------------------------------------------
  task automatic flip_bit(input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat,
                          input int half, input int bit_index);
    int unsigned row = row_of_beat(trk, beat);
    int unsigned pos = half * CODE_W + bit_index;
    // A row written in the last cycle still sits in the bank's write register, which overwrites the RAM
    // word at the next edge, so the bit is flipped there as well.
    if (trk[0] == 1'b0) begin
      dut.g_bank[0].u_bank.u_sram.g_flops.mem[row][pos] = !dut.g_bank[0].u_bank.u_sram.g_flops.mem[row][pos];
      if (dut.g_bank[0].u_bank.wr_pend_q && dut.g_bank[0].u_bank.wr_pend_addr_q == row) begin
        dut.g_bank[0].u_bank.wr_pend_word_q[pos] = !dut.g_bank[0].u_bank.wr_pend_word_q[pos];
      end
    end else begin
      dut.g_bank[1].u_bank.u_sram.g_flops.mem[row][pos] = !dut.g_bank[1].u_bank.u_sram.g_flops.mem[row][pos];
      if (dut.g_bank[1].u_bank.wr_pend_q && dut.g_bank[1].u_bank.wr_pend_addr_q == row) begin
        dut.g_bank[1].u_bank.wr_pend_word_q[pos] = !dut.g_bank[1].u_bank.wr_pend_word_q[pos];
      end
    end
    model[trk][beat].flips[half]++;
  endtask

  // kind 0: one bit in one half, 1: two bits in one half, 2: one bit in each half
  task automatic inject(input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat, input int kind);
    int half = $urandom_range(1);
    int first = $urandom_range(CODE_W - 1);
    int second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
    case (kind)
      0: flip_bit(trk, beat, half, first);
      1: begin
        flip_bit(trk, beat, half, first);
        flip_bit(trk, beat, half, second);
      end
      default: begin
        flip_bit(trk, beat, 0, first);
        flip_bit(trk, beat, 1, second);
      end
    endcase
  endtask

  function automatic bit double_flipped(input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat);
    return (model[trk][beat].flips[0] >= 2) || (model[trk][beat].flips[1] >= 2);
  endfunction

  // bit index of the injection interface: 0-127 data, 128-143 check bits, low half first
  function automatic void bit_place(input int index, output int half, output int position);
    if (index < DATA_W) begin
      half     = index / HALF_W;
      position = index % HALF_W;
    end else begin
      half     = (index - DATA_W) / LB_ECC_W;
      position = HALF_W + (index - DATA_W) % LB_ECC_W;
    end
  endfunction

  task automatic arm_injection(input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat,
                               input int bit0, input int bit1, input bit two);
    inj_if.lb_arm  = 1'b1;
    inj_if.lb_trk  = trk;
    inj_if.lb_beat = beat;
    inj_if.lb_bit0 = LB_BIT_W'(bit0);
    inj_if.lb_bit1 = LB_BIT_W'(bit1);
    inj_if.lb_two  = two;
    inj_used       = 1'b0;
  endtask

  function automatic int doubles_outstanding();
    int count = 0;
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int b = 0; b < BEATS; b++) begin
        count += double_flipped(TRK_W'(t), BEAT_W'(b));
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // CHECKS AND MODEL UPDATE ON EVERY EDGE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      for (int r = 0; r < READERS; r++) begin
        pending[r].delete();
        wait_rd[r] = 0;
        others_granted_rd[r] = 0;
      end
      for (int w = 0; w < WRITERS; w++) begin
        wait_wr[w] = 0;
        others_granted_wr[w] = 0;
      end
      ue_dropped += ue_pending.size();
      ce_dropped += ce_pending.size();
      ue_pending.delete();
      ce_pending.delete();
      ce_since_reset = 0;
      ue_since_reset = 0;
      reports_last   = 0;
      inj_if.lb_arm = 1'b0;
      inj_done_expected = 1'b0;
      // the RAM keeps its words through reset, the poison flops are cleared
      for (int t = 0; t < NUM_TRK; t++) begin
        for (int b = 0; b < BEATS; b++) begin
          model[t][b].poison = 1'b0;
        end
      end
      after_reset = 1'b1;
    end else begin
      check_outputs();
      take_reads();
      take_writes();
      if (after_reset) begin
        first_cycle_writes[resets_done] = $countones(wv & wready);
        first_cycle_reads[resets_done] = $countones(rv & rready);
        after_reset = 1'b0;
      end
    end
    drive_next();
  end

  function automatic bit take_report(ref ue_expect_t queue[$], input logic [TRK_W-1:0] trk, input int bank);
    if (trk[0] != 1'(bank)) return 1'b0;
    foreach (queue[i]) begin
      if (queue[i].trk == trk && queue[i].due == cycle) begin
        queue.delete(i);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_outputs();
    for (int r = 0; r < READERS; r++) begin
      if ($isunknown(rvalid[r])) begin
        fail($sformatf("reader %0d rvalid unknown", r));
      end else if (rvalid[r]) begin
        if (pending[r].size() == 0) begin
          fail($sformatf("reader %0d data without a read", r));
        end else begin
          expect_t exp = pending[r].pop_front();
          if (exp.due != cycle) begin
            fail($sformatf("reader %0d data after %0d cycles", r, cycle - exp.due + LB_RD_LAT));
          end
          if (rpoison[r] !== exp.poison) begin
            fail($sformatf("reader %0d poison %b, expected %b", r, rpoison[r], exp.poison));
          end
          if (exp.check_data && rdata[r] !== exp.data) begin
            fail($sformatf("reader %0d data %h, expected %h", r, rdata[r], exp.data));
          end
          reads_checked += exp.check_data;
        end
      end
      if (pending[r].size() != 0 && pending[r][0].due < cycle) begin
        fail($sformatf("reader %0d data missing", r));
        void'(pending[r].pop_front());
      end
    end

    // Every read of a flipped beat is reported by its bank in the cycle its data comes out.
    if ($isunknown(err_if.lb_ue) || $isunknown(err_if.lb_ce)) begin
      fail("line buffer report unknown");
    end else begin
      int unsigned reports = $countones(err_if.lb_ue) + $countones(err_if.lb_ce);
      for (int b = 0; b < LB_BANKS; b++) begin
        if (err_if.lb_ue[b] && err_if.lb_ce[b]) fail($sformatf("bank %0d reports both kinds", b));
        if (err_if.lb_ue[b]) begin
          if (take_report(ue_pending, err_if.lb_ue_trk[b], b)) begin
            ue_reports++;
            ue_since_reset++;
          end else begin
            fail($sformatf("unexpected lb_ue for tracker %0d from bank %0d", err_if.lb_ue_trk[b], b));
          end
        end
        if (err_if.lb_ce[b]) begin
          if (take_report(ce_pending, err_if.lb_ce_trk[b], b)) begin
            ce_reports++;
            ce_since_reset++;
          end else begin
            fail($sformatf("unexpected lb_ce for tracker %0d from bank %0d", err_if.lb_ce_trk[b], b));
          end
        end
      end
      busy_pairs += (reports == 2);
      busy_runs += (reports + reports_last >= 3);
      reports_last = reports;
    end
    for (int i = ue_pending.size() - 1; i >= 0; i--) begin
      if (ue_pending[i].due < cycle) begin
        fail($sformatf("lb_ue for tracker %0d missing", ue_pending[i].trk));
        ue_pending.delete(i);
      end
    end
    for (int i = ce_pending.size() - 1; i >= 0; i--) begin
      if (ce_pending[i].due < cycle) begin
        fail($sformatf("lb_ce for tracker %0d missing", ce_pending[i].trk));
        ce_pending.delete(i);
      end
    end

    if ($isunknown(inj_if.lb_done)) begin
      fail("lb_done unknown");
    end else if (inj_if.lb_done != (inj_done_expected && inj_done_due == cycle)) begin
      fail($sformatf("lb_done %b, expected %b", inj_if.lb_done, inj_done_expected && inj_done_due == cycle));
    end
    if (inj_if.lb_done) begin
      inj_done_expected = 1'b0;
      inj_disarm_cycle  = cycle;
      inj_if.lb_arm <= 1'b0;
    end
  endtask

  task automatic take_reads();
    for (int bank = 0; bank < 2; bank++) begin
      int wanting = 0;
      for (int r = 0; r < READERS; r++) begin
        wanting += rv[r] && (rtrk[r][0] == bank[0]);
      end
      read_conflicts += (wanting > 1);
    end
    for (int r = 0; r < READERS; r++) begin
      if (rv[r] && rready[r] && rnocheck[r]) begin
        // forced poison: zero data, no check and no report
        expect_t exp;
        exp.due        = cycle + LB_RD_LAT;
        exp.data       = '0;
        exp.poison     = 1'b1;
        exp.check_data = 1'b1;
        pending[r].push_back(exp);
        reads_forced++;
        others_granted_rd[r] = 0;
        wait_rd[r] = 0;
      end else if (rv[r] && rready[r]) begin
        slot_beat_t sb = model[rtrk[r]][rbeat[r]];
        expect_t exp;
        bit uncorrectable = double_flipped(rtrk[r], rbeat[r]);
        exp.due        = cycle + LB_RD_LAT;
        exp.data       = sb.data;
        exp.poison     = sb.poison || uncorrectable;
        exp.check_data = sb.known && !uncorrectable;
        pending[r].push_back(exp);
        reads_poisoned += exp.poison;
        reads_uncorrectable += uncorrectable;
        reads_corrected += !uncorrectable && (sb.flips[0] + sb.flips[1] != 0);
        if (uncorrectable) begin
          ue_expect_t ue;
          ue.due = cycle + LB_RD_LAT;
          ue.trk = rtrk[r];
          ue_pending.push_back(ue);
        end else if (sb.flips[0] + sb.flips[1] != 0) begin
          ue_expect_t ce;
          ce.due = cycle + LB_RD_LAT;
          ce.trk = rtrk[r];
          ce_pending.push_back(ce);
          ce_expected++;
        end
        for (int o = 0; o < READERS; o++) begin
          if (o != r && rv[o] && !rready[o] && rtrk[o][0] == rtrk[r][0]) begin
            others_granted_rd[o]++;
          end
        end
        others_granted_rd[r] = 0;
        wait_rd[r] = 0;
      end else if (rv[r]) begin
        wait_rd[r]++;
        if (wait_rd[r] > max_read_wait) max_read_wait = wait_rd[r];
      end
    end
    for (int r = 0; r < READERS; r++) begin
      if (others_granted_rd[r] > MAX_OTHERS) begin
        fail($sformatf("reader %0d passed over %0d times", r, others_granted_rd[r]));
        others_granted_rd[r] = 0;
      end
    end
  endtask

  task automatic take_writes();
    for (int bank = 0; bank < 2; bank++) begin
      int wanting = 0;
      for (int w = 0; w < WRITERS; w++) begin
        wanting += wv[w] && (wtrk[w][0] == bank[0]);
      end
      write_conflicts += (wanting > 1);
    end
    if (wv[0] && !wready[0]) begin
      fail("memory writer refused");
    end
    for (int w = 0; w < WRITERS; w++) begin
      if (wv[w] && wready[w]) begin
        model[wtrk[w]][wbeat[w]].data     = wdata[w];
        model[wtrk[w]][wbeat[w]].poison   = wpoison[w];
        model[wtrk[w]][wbeat[w]].known    = 1'b1;
        model[wtrk[w]][wbeat[w]].flips[0] = 0;
        model[wtrk[w]][wbeat[w]].flips[1] = 0;
        writes_done++;
        if (inj_if.lb_arm && !inj_used && wtrk[w] == inj_if.lb_trk && wbeat[w] == inj_if.lb_beat) begin
          int half;
          int position;
          inj_used = 1'b1;
          bit_place(int'(inj_if.lb_bit0), half, position);
          model[wtrk[w]][wbeat[w]].flips[half]++;
          if (inj_if.lb_two && inj_if.lb_bit1 != inj_if.lb_bit0) begin
            bit_place(int'(inj_if.lb_bit1), half, position);
            model[wtrk[w]][wbeat[w]].flips[half]++;
          end
          inj_flips_written++;
          inj_done_expected = 1'b1;
          inj_done_due      = cycle + 1;
        end
        if (w > 0) begin
          for (int o = 1; o < WRITERS; o++) begin
            if (o != w && wv[o] && !wready[o] && wtrk[o][0] == wtrk[w][0]) begin
              others_granted_wr[o]++;
            end
          end
        end
        others_granted_wr[w] = 0;
        wait_wr[w] = 0;
      end else if (wv[w]) begin
        wait_wr[w]++;
        if (wait_wr[w] > max_write_wait) max_write_wait = wait_wr[w];
      end
    end
    for (int w = 1; w < WRITERS; w++) begin
      if (others_granted_wr[w] > MAX_OTHERS) begin
        fail($sformatf("writer %0d passed over %0d times", w, others_granted_wr[w]));
        others_granted_wr[w] = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS, requests are held until taken
  // ---------------------------------------------------------------------------
  function automatic logic [TRK_W-1:0] pick_trk(input int port, input bit is_writer);
    logic [TRK_W-1:0] trk = TRK_W'($urandom());
    if (mode == MODE_CONFLICT) begin
      // writers crowd one bank and readers the other, swapping every 64 cycles
      trk[0] = cycle[6] ^ !is_writer;
    end
    return trk;
  endfunction

  task automatic drive_next();
    for (int w = 0; w < WRITERS; w++) begin
      bit taken = wv[w] && wready[w] && rst_n;
      if (!wv[w] || taken) begin
        bit start = 1'b0;
        case (mode)
          MODE_RANDOM:   start = ($urandom_range(99) < ((w == 0) ? 30 : 45));
          MODE_CONFLICT: start = ($urandom_range(99) < ((w == 0) ? 25 : 90));
          default:       start = 1'b0;
        endcase
        wv[w]      <= start;
        wtrk[w]    <= pick_trk(w, 1'b1);
        wbeat[w]   <= BEAT_W'($urandom());
        wdata[w]   <= random_data();
        wpoison[w] <= ($urandom_range(7) == 0);
      end
    end
    for (int r = 0; r < READERS; r++) begin
      bit taken = rv[r] && rready[r] && rst_n;
      if (!rv[r] || taken) begin
        bit start = 1'b0;
        case (mode)
          MODE_RANDOM:   start = ($urandom_range(99) < 60);
          MODE_CONFLICT: start = ($urandom_range(99) < 90);
          default:       start = 1'b0;
        endcase
        rv[r]       <= start;
        rtrk[r]     <= pick_trk(r, 1'b0);
        rbeat[r]    <= BEAT_W'($urandom());
        rnocheck[r] <= ($urandom_range(7) == 0);
      end
    end
  endtask

  // a hang ends the run as a failure
  initial begin
    repeat (200000) @(posedge clk);
    $error("watchdog: no end after 200000 cycles");
    $display("FAIL tb_line_buffer: hang");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  function automatic int pending_reads();
    int count = 0;
    for (int r = 0; r < READERS; r++) count += pending[r].size();
    return count;
  endfunction

  task automatic wait_quiet();
    mode = MODE_QUIET;
    repeat (8) @(posedge clk);
    while (wv != '0 || rv != '0 || pending_reads() != 0) begin
      @(posedge clk);
    end
    repeat (2) @(posedge clk);
  endtask

  // writes every beat of every slot through one writer port
  task automatic fill_all(input int w);
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int b = 0; b < BEATS; b++) begin
        @(negedge clk);
        wv[w]      = 1'b1;
        wtrk[w]    = TRK_W'(t);
        wbeat[w]   = BEAT_W'(b);
        wdata[w]   = random_data();
        wpoison[w] = ($urandom_range(3) == 0);
        @(posedge clk);
        while (!wready[w]) @(posedge clk);
      end
    end
  endtask

  task automatic read_at(input int r, input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat);
    rv[r]       = 1'b1;
    rtrk[r]     = trk;
    rbeat[r]    = beat;
    rnocheck[r] = 1'b0;
  endtask

  task automatic read_forced(input int r, input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat);
    rv[r]       = 1'b1;
    rtrk[r]     = trk;
    rbeat[r]    = beat;
    rnocheck[r] = 1'b1;
  endtask

  task automatic directed_ecc();
    // single error in each half, then a double error, on one beat
    @(negedge clk);
    inject(5'd6, 2'd1, 2);
    read_at(0, 5'd6, 2'd1);
    wait_quiet();
    @(negedge clk);
    inject(5'd6, 2'd2, 1);
    read_at(2, 5'd6, 2'd2);
    wait_quiet();

    // forced poison over a double error: no report
    @(negedge clk);
    inject(5'd7, 2'd3, 1);
    read_forced(1, 5'd7, 2'd3);
    wait_quiet();
    write_one(1, 5'd7, 2'd3);

    // double errors in both banks read in one cycle
    @(negedge clk);
    inject(5'd2, 2'd0, 1);
    inject(5'd5, 2'd3, 1);
    read_at(0, 5'd2, 2'd0);
    read_at(1, 5'd5, 2'd3);
    wait_quiet();

    // clear the injected beats by writing them again
    @(negedge clk);
    wv[1] = 1'b1;
    wtrk[1] = 5'd2;
    wbeat[1] = 2'd0;
    wdata[1] = random_data();
    wpoison[1] = 1'b0;
    wv[2] = 1'b1;
    wtrk[2] = 5'd5;
    wbeat[2] = 2'd3;
    wdata[2] = random_data();
    wpoison[2] = 1'b0;
    wv[3] = 1'b1;
    wtrk[3] = 5'd6;
    wbeat[3] = 2'd2;
    wdata[3] = random_data();
    wpoison[3] = 1'b1;
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------------
  // INJECTION THROUGH THE REGISTER INTERFACE
  // ---------------------------------------------------------------------------
  task automatic write_one(input int w, input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat);
    @(negedge clk);
    wv[w]      = 1'b1;
    wtrk[w]    = trk;
    wbeat[w]   = beat;
    wdata[w]   = random_data();
    wpoison[w] = 1'b0;
    wait_quiet();
  endtask

  task automatic read_one(input int r, input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat);
    @(negedge clk);
    read_at(r, trk, beat);
    wait_quiet();
  endtask

  task automatic directed_injection();
    int unsigned ce_before = ce_reports;
    int unsigned ue_before = ue_reports;

    // another beat of the slot leaves the arm alone, the chosen beat takes one data bit
    @(negedge clk);
    arm_injection(5'd9, 2'd2, 77, 0, 1'b0);
    write_one(1, 5'd9, 2'd1);
    if (!inj_if.lb_arm || inj_used) fail("injection fired on another beat");
    write_one(4, 5'd9, 2'd2);
    read_one(3, 5'd9, 2'd2);

    // one check bit of the high half
    @(negedge clk);
    arm_injection(5'd10, 2'd1, 140, 0, 1'b0);
    write_one(2, 5'd10, 2'd1);
    read_one(0, 5'd10, 2'd1);

    // two bits in different halves are both corrected
    @(negedge clk);
    arm_injection(5'd7, 2'd0, 5, 100, 1'b1);
    write_one(3, 5'd7, 2'd0);
    read_one(1, 5'd7, 2'd0);

    // two bits in one half poison the beat
    @(negedge clk);
    arm_injection(5'd4, 2'd3, 3, 60, 1'b1);
    write_one(0, 5'd4, 2'd3);
    read_one(2, 5'd4, 2'd3);

    // the next write of the beat clears it
    write_one(4, 5'd4, 2'd3);
    read_one(3, 5'd4, 2'd3);

    if (ce_reports != ce_before + 3) fail($sformatf("%0d lb_ce reports, expected 3", ce_reports - ce_before));
    if (ue_reports != ue_before + 1) fail($sformatf("%0d lb_ue reports, expected 1", ue_reports - ue_before));
    if (inj_flips_written != 4) fail($sformatf("%0d injected writes, expected 4", inj_flips_written));
  endtask

  // ---------------------------------------------------------------------------
  // BACK-TO-BACK REPORTS FROM BOTH BANKS
  // ---------------------------------------------------------------------------
  task automatic clear_records();
    @(negedge clk);
    err_clear[ERR_LB_CE] = 1'b1;
    err_clear[ERR_LB_UE] = 1'b1;
    ce_since_reset = 0;
    ue_since_reset = 0;
    @(negedge clk);
    err_clear = '0;
  endtask

  task automatic expect_record(input string what, input int kind, input int unsigned count,
                               input logic [TRK_W-1:0] first, input bit overflow);
    err_record_t record = csr_if.record[kind];
    if (!record.valid || record.count != ERR_COUNT_W'(count) || record.overflow != overflow ||
        record.info != ERR_INFO_W'(first)) begin
      fail($sformatf("%s record: valid %b count %0d overflow %b first %0d, expected count %0d overflow %b first %0d",
                     what, record.valid, record.count, record.overflow, record.info, count, overflow, first));
    end
  endtask

  task automatic expect_counted();
    if (csr_if.record[ERR_LB_CE].count != ERR_COUNT_W'(ce_since_reset > 16'hFFFF ? 16'hFFFF : ce_since_reset))
      fail($sformatf("LB_CE count %0d, %0d reports", csr_if.record[ERR_LB_CE].count, ce_since_reset));
    if (csr_if.record[ERR_LB_UE].count != ERR_COUNT_W'(ue_since_reset > 16'hFFFF ? 16'hFFFF : ue_since_reset))
      fail($sformatf("LB_UE count %0d, %0d reports", csr_if.record[ERR_LB_UE].count, ue_since_reset));
  endtask

  // reads the four beats of a slot in order, each held until it is taken
  task automatic read_run(input int r, input logic [TRK_W-1:0] trk);
    for (int b = 0; b < BEATS; b++) begin
      @(negedge clk);
      read_at(r, trk, BEAT_W'(b));
      @(posedge clk);
      while (!rready[r]) @(posedge clk);
    end
  endtask

  // One reader a bank reads four flipped beats back to back, so both banks report in every cycle.
  // Then two readers share bank 0 beside one in bank 1, and every report still arrives.
  task automatic directed_bursts();
    int unsigned ce_before = ce_reports;
    int unsigned ue_before = ue_reports;
    int unsigned runs_before = busy_runs;

    clear_records();
    for (int b = 0; b < BEATS; b++) begin
      write_one(1, 5'd12, BEAT_W'(b));
      write_one(2, 5'd13, BEAT_W'(b));
      write_one(3, 5'd20, BEAT_W'(b));
    end
    @(negedge clk);
    for (int b = 0; b < BEATS; b++) begin
      inject(5'd12, BEAT_W'(b), (b == 2) ? 2 : 0);
      inject(5'd13, BEAT_W'(b), (b == 1) ? 1 : 0);
      inject(5'd20, BEAT_W'(b), 0);
    end
    for (int b = 0; b < BEATS; b++) begin
      if (b != 0) @(negedge clk);
      read_at(0, 5'd12, BEAT_W'(b));
      read_at(1, 5'd13, BEAT_W'(b));
      @(posedge clk);
      if (!rready[0] || !rready[1]) fail("burst read not granted at once");
    end
    @(negedge clk);
    rv = '0;
    wait_quiet();
    if (ce_reports != ce_before + 7 || ue_reports != ue_before + 1) begin
      fail($sformatf("%0d lb_ce and %0d lb_ue reports from the burst, expected 7 and 1",
                     ce_reports - ce_before, ue_reports - ue_before));
    end
    if (busy_runs < runs_before + 3) fail("the burst did not bring three reports within two cycles");
    // bank 0 is first in the cycle both banks report
    expect_record("burst LB_CE", ERR_LB_CE, 7, 5'd12, 1'b1);
    expect_record("burst LB_UE", ERR_LB_UE, 1, 5'd13, 1'b0);

    // the same beats again, with a second reader in bank 0
    fork
      read_run(0, 5'd12);
      read_run(2, 5'd20);
      read_run(1, 5'd13);
    join
    @(negedge clk);
    rv = '0;
    wait_quiet();
    if (ce_reports != ce_before + 18 || ue_reports != ue_before + 2) begin
      fail($sformatf("%0d lb_ce and %0d lb_ue reports from both bursts, expected 18 and 2",
                     ce_reports - ce_before, ue_reports - ue_before));
    end
    expect_record("second burst LB_CE", ERR_LB_CE, 18, 5'd12, 1'b1);
    expect_record("second burst LB_UE", ERR_LB_UE, 2, 5'd13, 1'b1);

    for (int b = 0; b < BEATS; b++) begin
      write_one(1, 5'd12, BEAT_W'(b));
      write_one(2, 5'd13, BEAT_W'(b));
      write_one(3, 5'd20, BEAT_W'(b));
    end
  endtask

  // one bit in each half at most, so random injection never makes a beat uncorrectable
  task automatic random_injection();
    int bit0 = $urandom_range(1) ? $urandom_range(63) : 128 + $urandom_range(7);
    int bit1 = $urandom_range(1) ? 64 + $urandom_range(63) : 136 + $urandom_range(7);
    arm_injection(TRK_W'($urandom()), BEAT_W'($urandom()), bit0, bit1, 1'($urandom_range(1)));
  endtask

  initial begin
    inj_if.lb_arm  = 1'b0;
    inj_if.lb_trk  = '0;
    inj_if.lb_beat = '0;
    inj_if.lb_bit0 = '0;
    inj_if.lb_bit1 = '0;
    inj_if.lb_two  = 1'b0;
    err_clear      = '0;
    mode   = MODE_QUIET;
    rst_n  = 1'b0;
    cycle  = 0;
    errors = 0;
    wv     = '0;
    rv     = '0;
    rnocheck = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      for (int b = 0; b < BEATS; b++) begin
        model[t][b].known    = 1'b0;
        model[t][b].poison   = 1'b0;
        model[t][b].flips[0] = 0;
        model[t][b].flips[1] = 0;
      end
    end

    // a write in the first cycle after the power-on reset, nothing is known to read yet
    repeat (4) @(posedge clk);
    @(negedge clk);
    wv[0]      = 1'b1;
    wtrk[0]    = '0;
    wbeat[0]   = '0;
    wdata[0]   = random_data();
    wpoison[0] = 1'b0;
    rst_n      = 1'b1;

    // forced poison of a beat never written
    @(negedge clk);
    read_forced(3, 5'd9, 2'd2);
    wait_quiet();

    fill_all(1);
    @(negedge clk);
    wv = '0;
    wait_quiet();

    directed_ecc();
    directed_injection();
    directed_bursts();

    // random traffic with error injection and one reset in the middle
    mode = MODE_RANDOM;
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      @(negedge clk);
      if (i % 37 == 11) begin
        automatic logic [TRK_W-1:0] trk = TRK_W'($urandom());
        automatic logic [BEAT_W-1:0] beat = BEAT_W'($urandom());
        automatic int kind = $urandom_range(2);
        // one uncorrectable beat at a time keeps the report queue exact
        if (kind == 1 && doubles_outstanding() != 0) kind = 0;
        if (model[trk][beat].flips[0] + model[trk][beat].flips[1] == 0) begin
          inject(trk, beat, kind);
        end
      end
      // the arm stays low for a cycle at least between two injections, as the registers keep it
      if (i % 53 == 7 && !inj_if.lb_arm && cycle > inj_disarm_cycle + 2 &&
          (i + 200 < RESET_AT || i > RESET_AT + 10)) begin
        random_injection();
      end
      if (i == RESET_AT) begin
        rst_n <= 1'b0;
        resets_done++;
      end
      if (i == RESET_AT + 3) begin
        // every port asks in the first cycle after reset
        for (int w = 0; w < WRITERS; w++) begin
          wv[w] = 1'b1;
          wtrk[w] = TRK_W'(w * 3);
          wbeat[w] = 2'd1;
          wdata[w] = random_data();
          wpoison[w] = 1'b0;
        end
        for (int r = 0; r < READERS; r++) read_at(r, TRK_W'(r * 7 + 1), 2'd2);
        rst_n <= 1'b1;
      end
    end

    // bank conflicts under full load
    mode = MODE_CONFLICT;
    repeat (4000) @(posedge clk);
    wait_quiet();

    // SUMMARY
    $display(
        "tb_line_buffer: %0d writes, %0d reads checked, %0d corrected, %0d uncorrectable, %0d poisoned",
        writes_done, reads_checked, reads_corrected, reads_uncorrectable, reads_poisoned);
    $display(
        "tb_line_buffer: %0d lb_ue reports, %0d write and %0d read bank conflicts, longest waits %0d/%0d",
        ue_reports, write_conflicts, read_conflicts, max_write_wait, max_read_wait);
    $display("tb_line_buffer: %0d lb_ce reports of %0d correctable reads, %0d injected writes",
             ce_reports, ce_expected, inj_flips_written);
    $display("tb_line_buffer: %0d cycles with reports from both banks, %0d with three or more in two cycles",
             busy_pairs, busy_runs);
    if (ue_pending.size() != 0) fail("lb_ue reports missing at the end");
    if (inj_flips_written < 100) fail("too few injected writes");
    if (ce_reports + ce_dropped != ce_expected) fail("lb_ce count differs from correctable reads");
    if (busy_pairs < 8) fail("too few cycles with reports from both banks");
    expect_counted();
    if (reads_corrected < 20) fail("too few corrected reads");
    if (reads_uncorrectable < 10) fail("too few uncorrectable reads");
    if (reads_forced < 100) fail("too few forced poison reads");
    // reports of reads still in the pipeline at the reset are lost with it
    if (ue_reports + ue_dropped != reads_uncorrectable)
      fail("lb_ue count differs from uncorrectable reads");
    if (write_conflicts < 1000 || read_conflicts < 1000) fail("too few bank conflicts");
    // the first-cycle requests after the second reset are one write and one read a bank
    if (resets_done != 1 || first_cycle_writes[0] != 1 || first_cycle_writes[1] != 2 ||
        first_cycle_reads[1] != 2) begin
      fail("wrong number of accesses in the first cycle after a reset");
    end
    errors += dut.u_sva.failures + u_mgr.u_err_mgr_sva.failures;
    errors += dut.g_bank[0].u_bank.u_sram.u_sva.failures + dut.g_bank[1].u_bank.u_sram.u_sva.failures;
    if (errors == 0) begin
      $display("PASS tb_line_buffer");
    end else begin
      $display("FAIL tb_line_buffer: %0d errors", errors);
    end
    $finish;
  end

endmodule
