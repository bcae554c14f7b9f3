    // LONE READ AGAINST THE SCRUB GRID
    // A lone filter-miss read is sent at every phase of the scrub period, in every bank, into the row the
    // scrubber reads next. Some phase puts its F0 on the scrub read of its own set, and even there the
    // read must reach ARVALID within the budget of 6 cycles. Every slice scrubs the same row at the same
    // time, so slice 0's row count names the row for both.
    localparam int unsigned LONE_BUDGET = 6;

    task automatic test_scrub_lone();
      int unsigned latencies[int unsigned];
      int unsigned attempts = 0;
      int unsigned over = 0;
      eh_tb_cl_req request;

      start_up();
      for (int phase = 0; phase < SCRUB_PERIOD; phase++) begin
        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          longint unsigned seen = eh_tb_walk_pkg::row_count[0];
          int unsigned row;
          line_t       line;

          while (eh_tb_walk_pkg::row_count[0] == seen) @(negedge ctl.clk);
          row = int'(eh_tb_walk_pkg::row_count[0]);
          if (row >= ROWS) begin
            fail("the scrub pass ended before every phase was tried");
            final_check();
            return;
          end
          do line = line_in_set(row * NUM_BANKS + bank, $urandom); while (used_lines.exists(line));
          used_lines[line] = 1;

          wait_cycles(phase);
          miss_latency.delete();
          op(attempts % num_clusters, REQ_READ_SHARED, line, request);
          wait_quiet();
          attempts++;
          if (miss_latency.size() != 1) begin
            fail($sformatf("lone read of line 0x%07h gave %0d ARVALID samples", line, miss_latency.size()));
            continue;
          end
          latencies[miss_latency[0]]++;
          if (miss_latency[0] > LONE_BUDGET) begin
            over++;
            fail($sformatf("lone read of line 0x%07h (row %0d, bank %0d, phase %0d) took %0d cycles to ARVALID",
                           line, row, bank, phase, miss_latency[0]));
          end
        end
      end

      foreach (latencies[cycles])
        $display("MEASURE scrub_lone: %0d of %0d lone reads reached ARVALID in %0d cycles", latencies[cycles],
                 attempts, cycles);
      if (over != 0) fail($sformatf("%0d of %0d lone reads missed the budget of %0d cycles", over, attempts,
                                    LONE_BUDGET));
      final_check();
    endtask

    // LINES IN PAGES ONE HASH BIT APART
    // Each pair differs in one bit of its page number, so the two lines live in different slices. Both
    // are shared, upgraded, forwarded and evicted by clusters in turn.
    task automatic test_x2_hash_pages();
      eh_tb_cl_req request;
      start_up();
      for (int i = 0; i < 20; i++) begin
        line_t line[2];
        line[0] = random_line();
        line[1] = line[0] ^ (line_t'(1) << (HASH_LSB - OFFSET_W + i));
        if (used_lines.exists(line[1])) continue;
        used_lines[line[1]] = 1;
        if (slice_of_line(line[0]) == slice_of_line(line[1]))
          fail($sformatf("lines 0x%07h and 0x%07h share slice %0d", line[0], line[1], slice_of_line(line[0])));
        for (int k = 0; k < 2; k++) op(k, REQ_READ_SHARED, line[k], request);
        for (int k = 0; k < 2; k++) op(1 - k, REQ_READ_SHARED, line[k], request);
        for (int k = 0; k < 2; k++) op(2 + k, REQ_READ_UNIQUE, line[k], request);
        for (int k = 0; k < 2; k++) op(3 - k, REQ_READ_UNIQUE, line[k], request);
        for (int k = 0; k < 2; k++) op(3 - k, REQ_EVICT, line[k], request);
      end
      wait_quiet();
      final_check();
    endtask

    // ONE I/O ID ACROSS BOTH SLICES
    // Bursts of one ID alternate between the slices, reads and writes at once. The master model checks
    // that R data and B come back in the order of their address handshakes.
    task automatic test_x2_io_alternate();
      start_up();
      for (int p = 0; p < num_io; p++) masters[p].ready_low = 30;
      memory.ready_low = 30;
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < 12; i++) begin
          @(negedge ctl.clk);
          for (int p = 0; p < num_io; p++) begin
            void'(masters[p].start_read(fresh_line_at((i + p) % NUM_SLICES), 5 + p));
            void'(masters[p].start_write(fresh_line_at((i + p + 1) % NUM_SLICES), 5 + p));
          end
        end
        wait_quiet();
      end
      final_check();
    endtask

    // WRITES BEHIND A PORT'S FULL TRACKER SHARE
    // RA reads from slice 0, RB fills the port's 8 trackers of slice 1, then WB writes to slice 1 and WA
    // to slice 0. The R merge may hold RA's burst while RB waits on slow memory, and neither write may
    // take a tracker before its data is in, so all four complete.
    function eh_tb_io_txn x2_burst(bit write, int id, int slice, int lines);
      eh_tb_io_txn txn = new();
      line_t       first;
      do begin
        first = {20'($urandom), 6'b0};
        if (slice_of_line(first) != slice) first[OFFSET_W] = !first[OFFSET_W];
      end while (used_lines.exists(first));
      for (int n = 0; n < lines; n++) used_lines[first+n] = 1;
      txn.write = write;
      txn.id    = id;
      txn.addr  = {first, 6'b0};
      txn.len   = lines * BEATS - 1;
      txn.size  = 4;
      txn.burst = BURST_INCR;
      return txn;
    endfunction

    task automatic test_x2_dr15();
      eh_tb_io_txn txn[4];
      string       name[4] = '{"RA", "RB", "WB", "WA"};
      start_up();
      memory.read_latency = 60;
      for (int round = 0; round < 6; round++) begin
        int p = round % num_io;
        masters[p].ready_low = round < 3 ? 60 : 0;
        @(negedge ctl.clk);
        txn[0] = masters[p].start(x2_burst(0, 1, 0, 4));
        txn[1] = masters[p].start(x2_burst(0, 2, 1, IO_PORT_TRK));
        txn[2] = masters[p].start(x2_burst(1, 3, 1, 4));
        txn[3] = masters[p].start(x2_burst(1, 4, 0, 4));
        foreach (txn[i]) wait_io(txn[i], $sformatf("round %0d: %s on I/O port %0d", round, name[i], p));
        masters[p].ready_low = 0;
        wait_quiet();
      end
      final_check();
    endtask

    // WRITES BEHIND READS THAT HOLD THE PORT'S SHARE OF BOTH SLICES
    // RA is a whole page of slice 0, so it keeps the port's 8 slice-0 trackers busy for hundreds of
    // cycles, and its first R beat is out before RB is sent, so the R merge holds RB's data until RA's
    // RLAST. RB then holds all 8 slice-1 trackers, and WB (slice 1) and WA (slice 0) are sent while most of
    // RA's lines still wait for a tracker. A bridge that gave WA's lines trackers ahead of their data would
    // stall RA on the port limit with WB's beats waiting on RB, and every round would stop.
    localparam int unsigned DR21_RA_LINES = 64;
    localparam int unsigned DR21_WA_LINES = 16;
    localparam int unsigned DR21_ROUND_LIMIT = 20000;  // cycles; a round takes under 2,000

    function int unsigned dr21_lines_read(eh_tb_io_txn txn);
      line_t       lines[$];
      int unsigned count = 0;
      txn.lines_of(lines);
      foreach (lines[i]) if (reads_of(lines[i]) > 0) count++;
      return count;
    endfunction

    task automatic test_x2_dr21();
      eh_tb_io_txn txn[4];
      string       name[4] = '{"RA", "RB", "WB", "WA"};
      int unsigned most_held;

      start_up();
      memory.read_latency = 60;
      for (int round = 0; round < 8; round++) begin
        int          p = round % num_io;
        int unsigned start;
        int unsigned ra_held;
        int unsigned ra_waiting;
        bit          open;

        masters[p].ready_low = round % 4 < 2 ? 0 : 30;
        @(negedge ctl.clk);
        start = cycle;

        // RA, then RB once RA's data flows
        txn[0] = masters[p].start(x2_burst(0, 1, 0, DR21_RA_LINES));
        while (txn[0].beat == 0 && cycle - start < DR21_ROUND_LIMIT) @(negedge ctl.clk);
        txn[1] = masters[p].start(x2_burst(0, 2, 1, IO_PORT_TRK + round % 3));
        while (dr21_lines_read(txn[1]) < IO_PORT_TRK && cycle - start < DR21_ROUND_LIMIT)
          @(negedge ctl.clk);
        wait_cycles(4);

        // the case is reached only with RB's trackers full and RA far from done
        ra_waiting = DR21_RA_LINES - dr21_lines_read(txn[0]);
        if (txn[0].done || ra_waiting < IO_PORT_TRK)
          fail($sformatf("round %0d: RA had %0d lines without a tracker when the writes were sent, expected %0d or more",
                         round, txn[0].done ? 0 : ra_waiting, IO_PORT_TRK));
        if (txn[1].beat != 0 || dr21_lines_read(txn[1]) < IO_PORT_TRK)
          fail($sformatf("round %0d: RB had read %0d lines and returned %0d beats when the writes were sent",
                         round, dr21_lines_read(txn[1]), txn[1].beat));

        // WB, then WA
        txn[2] = masters[p].start(x2_burst(1, 3, 1, 4));
        txn[3] = masters[p].start(x2_burst(1, 4, 0, DR21_WA_LINES));

        // round watchdog
        do begin
          @(negedge ctl.clk);
          ra_held = dr21_lines_read(txn[0]) - txn[0].beat / BEATS;
          if (ra_held > most_held) most_held = ra_held;
          open = 0;
          foreach (txn[i]) open |= !txn[i].done;
        end while (open && cycle - start < DR21_ROUND_LIMIT);
        if (open) begin
          fail($sformatf("watchdog: round %0d on I/O port %0d still open %0d cycles after RA was sent",
                         round, p, DR21_ROUND_LIMIT));
          foreach (txn[i])
            $display("  %s: %0d of %0d beats, %0d lines read from memory", name[i], txn[i].beat,
                     txn[i].len + 1, txn[i].write ? 0 : dr21_lines_read(txn[i]));
          report_open();
          return;
        end
        $display("round %0d: all four bursts done in %0d cycles", round, cycle - start);
        masters[p].ready_low = 0;
        wait_quiet();
      end

      $display("MEASURE x2_dr21: RA held up to %0d slice-0 trackers of its port (limit %0d)", most_held,
               IO_PORT_TRK);
      if (most_held < IO_PORT_TRK) fail("RA never held the port's whole slice-0 share, so RA never met the limit");
      final_check();
    endtask

    // SLICE_ID IN EVERY REGISTER BLOCK
    // APB answers from the first cycle after reset, before the filters are initialized.
    localparam logic [11:0] X2_REG_SLICE_ID = 12'h00C;

    task automatic test_x2_slice_id();
      logic [31:0] value;
      reset_dut(8);
      for (int s = 0; s < NUM_SLICES; s++) begin
        csr_read_at(s, X2_REG_SLICE_ID, value);
        if (ctl.init_done) fail("the filters were initialized before the first SLICE_ID read");
        if (value !== {16'b0, 8'(NUM_SLICES), 8'(s)})
          fail($sformatf("SLICE_ID of slice %0d reads 0x%08h during initialization", s, value));
      end
      wait_init();
      for (int s = 0; s < NUM_SLICES; s++)
        expect_csr_at(s, "SLICE_ID", X2_REG_SLICE_ID, '1, {16'b0, 8'(NUM_SLICES), 8'(s)});
      final_check();
    endtask

    // JOINT RE-ADMISSION AFTER A REGISTER FENCE
    // Slice 0 fences a cluster by register and slice 1 follows with the cause "peer slice". Each slice
    // sweeps. Re-admission armed in slice 0 alone must leave the cluster fenced in both slices and send it
    // nothing; the write to slice 1 then re-admits it in both, and the link restarts as after reset.
    task automatic test_x2_fence_joint();
      eh_tb_cl_req request;
      logic [31:0] status;
      int          hung = 2;
      int          healthy = 5;

      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      for (int i = 0; i < 8; i++) begin
        op(hung, REQ_READ_SHARED, random_line_at(i % NUM_SLICES), request);
        op(healthy, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, random_line_at(i % NUM_SLICES), request);
      end
      wait_quiet();

      // fence in slice 0, peer fence in slice 1
      clusters[hung].hang_at = HANG_NOW;
      wait_cycles(4);
      csr_write_at(0, REG_FENCE_FORCE, 32'(1) << hung);
      for (int s = 0; s < NUM_SLICES; s++)
        wait_csr_at(s, "fenced", REG_FENCE_STATUS, 32'(1) << hung, 32'(1) << hung, 200);
      for (int s = 0; s < NUM_SLICES; s++)
        expect_csr_at(s, "ERR_FENCE first", REG_FENCE_FIRST, 32'h8000_0077,
                      32'h8000_0000 | 32'(hung) | 32'(s == 0 ? 3 : 4) << 4);

      // traffic of the others during the fence and both sweeps
      for (int i = 0; i < 8; i++)
        op(healthy, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, random_line_at(i % NUM_SLICES), request);
      for (int s = 0; s < NUM_SLICES; s++)
        wait_csr_at(s, "sweep done", REG_FENCE_STATUS, 32'(1) << (16 + hung), 32'(1) << (16 + hung), 60000);

      // armed in slice 0 only
      clusters[hung].readmit();
      csr_write_at(0, REG_READMIT, 32'(1) << hung);
      for (int i = 0; i < 8; i++)
        op(healthy, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, random_line_at(i % NUM_SLICES), request);
      wait_cycles(200);
      // still fenced and swept in both, with no second fence
      for (int s = 0; s < NUM_SLICES; s++) begin
        expect_csr_at(s, "armed in slice 0 only", REG_FENCE_STATUS, 32'h0001_0001 << hung, 32'h0001_0001 << hung);
        expect_csr_at(s, "armed in slice 0 only: ERR_FENCE count", REG_FENCE_COUNT, 32'hFFFF, 32'd1);
      end
      if (clusters[hung].req_credits != 0 || clusters[hung].grant_cycles.size() != 0)
        fail($sformatf("cluster %0d got %0d REQ credits and %0d protocol credits while armed in one slice",
                       hung, clusters[hung].req_credits, clusters[hung].grant_cycles.size()));

      // armed in both: re-admitted in both
      csr_write_at(1, REG_READMIT, 32'(1) << hung);
      wait_cycles(64);
      for (int s = 0; s < NUM_SLICES; s++)
        expect_csr_at(s, "re-admitted", REG_FENCE_STATUS, 32'(1) << hung, 32'h0);
      for (int i = 0; i < 8; i++) begin
        op(hung, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, random_line_at(i % NUM_SLICES), request);
        if (!request.done) begin
          fail($sformatf("re-admitted cluster %0d got no answer in slice %0d", hung, i % NUM_SLICES));
          break;
        end
      end
      wait_quiet();
      final_check();
    endtask

    // TWO-SLICE HELPERS
    localparam logic [11:0] X2_REG_ID = 12'h000;
    localparam logic [11:0] X2_REG_VERSION = 12'h004;
    localparam logic [11:0] X2_REG_BUILD = 12'h008;
    localparam logic [11:0] X2_REG_CTRL = 12'h010;
    localparam logic [11:0] X2_REG_STATUS = 12'h014;
    localparam int unsigned X2_TIMEOUT = 256;

    function logic [31:0] x2_sel(int unsigned event_code, int agent);
      return 32'(event_code) | 32'(1) << (16 + agent);
    endfunction

    // Counter n of every slice takes the n-th selection of the list and starts from zero.
    task automatic x2_count(logic [31:0] selects[$]);
      for (int s = 0; s < NUM_SLICES; s++) begin
        foreach (selects[n]) csr_write_at(s, REG_CNT_SEL + 12'(4 * n), selects[n]);
        csr_write_at(s, REG_CNT_CLEAR, 32'hFF);
        csr_write_at(s, REG_CNT_CTRL, 32'hFF);
      end
    endtask

    task automatic x2_expect_count(int s, int n, string what, int unsigned expected);
      logic [31:0] value;
      csr_read_at(s, REG_CNT_LO + 12'(8 * n), value);
      if (value != expected)
        fail($sformatf("%s: counter %0d of slice %0d reads %0d, expected %0d", what, n, s, value, expected));
    endtask

    // Drives a transfer from the current negative edge, so the setup phase is in the next cycle.
    task automatic x2_apb_now(int s, logic [11:0] address, bit write, logic [31:0] value, logic [3:0] strobes,
                              output logic [31:0] read_value, output bit error, output int unsigned setup,
                              output int unsigned waits);
      setup = cycle + 1 - reset_cycle;
      waits = 0;
      ctl.psel    <= 1'b1;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= write;
      ctl.pslice  <= 1'(s);
      ctl.paddr   <= address;
      ctl.pwdata  <= value;
      ctl.pstrb   <= write ? strobes : 4'h0;
      ctl.pprot   <= '0;
      @(negedge ctl.clk);
      ctl.penable <= 1'b1;
      forever begin
        @(posedge ctl.clk);
        if (ctl.pready === 1'b1 || waits == 16) break;
        waits++;
      end
      read_value = ctl.prdata;
      error = ctl.pslverr === 1'b1;
      @(negedge ctl.clk);
      ctl.psel    <= 1'b0;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= 1'b0;
      ctl.pslice  <= 1'b0;
    endtask

    task automatic x2_apb(int s, logic [11:0] address, bit write, logic [31:0] value, logic [3:0] strobes,
                          output logic [31:0] read_value, output bit error);
      int unsigned setup, waits;
      apb_lock.get(1);
      @(negedge ctl.clk);
      x2_apb_now(s, address, write, value, strobes, read_value, error, setup, waits);
      apb_lock.put(1);
      if (waits != 0) fail($sformatf("APB access to 0x%03h of slice %0d took %0d wait states", address, s, waits));
    endtask

    // FILTER INJECTION IN ONE SLICE
    task automatic x2_arm_filter(int s, int unsigned set, int unsigned way, bit two);
      csr_write_at(s, REG_INJ_FILT_TARGET, 32'(set) | 32'(way) << 12);
      csr_write_at(s, REG_INJ_FILT_BITS, two ? (32'd3 | 32'd17 << 8 | 32'd1 << 16) : 32'd5);
      csr_write_at(s, REG_INJ_CTRL, 32'd1);
    endtask

    task automatic x2_arm_applied(int s, output bit applied);
      logic [31:0] value;
      csr_read_at(s, REG_INJ_CTRL, value);
      applied = !value[0];
    endtask

    // The reference model keys a set of slice s as s * NUM_SETS + set.
    task automatic x2_flip_every_way(int s, int unsigned set, line_t kick_line, int first, int second);
      eh_ref_err_set(s * NUM_SETS + set);
      for (int way = 0; way < NUM_WAYS; way++) begin
        bit applied;
        x2_arm_filter(s, set, way, 1);
        for (int attempt = 0; attempt < 4 && !applied; attempt++) begin
          kick(kick_line, first, second);
          x2_arm_applied(s, applied);
        end
        if (!applied) fail($sformatf("injection into set 0x%03h way %0d of slice %0d was never applied", set, way, s));
      end
      kick(kick_line, first, second);
    endtask

    task automatic x2_clear_err_ways(int s);
      logic [31:0] count_before, count_after;
      for (int round = 0; round < 4; round++) begin
        csr_read_at(s, REG_FILT_UE_COUNT, count_before);
        flush_caches();
        csr_write_at(s, REG_ERR_WAY_CLEAR, 32'd1);
        wait_cycles(4);
        wait_csr_at(s, "ERR-way clear pass", REG_ERR_WAY_STATUS, 32'h1, 32'h0, 60000);
        csr_read_at(s, REG_FILT_UE_COUNT, count_after);
        if (count_after == count_before) break;
      end
      eh_ref_err_clear();
    endtask

    task automatic x2_clear_records();
      csr_write_slices(REG_ERR_CLEAR, 32'hFFFF_FFFF);
      csr_write_slices(REG_IRQ_STATUS, 32'h7);
    endtask

    // FENCES SEEN IN BOTH SLICES
    // Back-to-back FENCE_STATUS reads of one slice. The fence fell after the setup of the read before
    // the one that saw it.
    task automatic x2_wait_fence(int s, int cluster, int unsigned limit, output int unsigned prior,
                                 output int unsigned seen);
      logic [31:0] value;
      int unsigned start = cycle;
      prior = cycle;
      seen  = 0;
      while (cycle - start < limit) begin
        csr_read_at(s, REG_FENCE_STATUS, value);
        if (value[cluster]) begin
          seen = last_setup + reset_cycle;
          return;
        end
        prior = last_setup + reset_cycle;
      end
      fail($sformatf("cluster %0d was not fenced in slice %0d within %0d cycles", cluster, s, limit));
    endtask

    task automatic x2_expect_fence(int s, string what, int cluster, int cause, logic [25:0] line, bit any_line);
      expect_csr_at(s, {what, ": FENCE_STATUS"}, REG_FENCE_STATUS, 32'hFF, 32'(1) << cluster);
      expect_csr_at(s, {what, ": ERR_FENCE count"}, REG_FENCE_COUNT, 32'hFFFF, 32'd1);
      expect_csr_at(s, {what, ": ERR_FENCE first"}, REG_FENCE_FIRST, 32'hC000_0077,
                    32'h8000_0000 | 32'(cluster) | 32'(cause) << 4);
      if (!any_line) expect_csr_at(s, {what, ": ERR_FENCE line"}, REG_FENCE_LINE, 32'h03FF_FFFF, 32'(line));
      expect_csr_at(s, {what, ": IRQ_STATUS.FENCE"}, REG_IRQ_STATUS, 32'h4, 32'h4);
    endtask

    // irq_fence is the OR of the slices' lines, so it stays up until both FENCE bits are cleared.
    task automatic x2_expect_fence_irq(int first);
      int second = NUM_SLICES - 1 - first;
      wait_cycles(2);
      if (ctl.irq_fence !== 1'b1) fail("irq_fence is low with IRQ_STATUS.FENCE set in both slices");
      csr_write_at(first, REG_IRQ_STATUS, 32'h4);
      wait_cycles(3);
      expect_csr_at(first, "IRQ_STATUS.FENCE after its clear", REG_IRQ_STATUS, 32'h4, 32'h0);
      if (ctl.irq_fence !== 1'b1)
        fail($sformatf("irq_fence fell when slice %0d cleared its FENCE bit and slice %0d kept it", first, second));
      csr_write_at(second, REG_IRQ_STATUS, 32'h4);
      wait_cycles(3);
      if (ctl.irq_fence !== 1'b0) fail("irq_fence is still high with IRQ_STATUS.FENCE clear in both slices");
    endtask

    task automatic x2_wait_sweeps(int cluster);
      for (int s = 0; s < NUM_SLICES; s++)
        wait_csr_at(s, "sweep done", REG_FENCE_STATUS, 32'(1) << (16 + cluster), 32'(1) << (16 + cluster), 60000);
    endtask

    // End check for a test that leaves one cluster fenced. Every other cluster is flushed, and memory
    // must hold the golden value of every line.
    task automatic x2_final_without(int skip);
      wait_healthy_quiet(skip);
      for (int c = 0; c < num_clusters; c++) begin
        line_t lines[$];
        if (c == skip) continue;
        foreach (clusters[c].state[line]) lines.push_back(line);
        foreach (lines[i]) begin
          while (clusters[c].outstanding() >= 8) @(negedge ctl.clk);
          if (clusters[c].busy(lines[i]) || !clusters[c].state.exists(lines[i])) continue;
          void'(clusters[c].start(clusters[c].state[lines[i]] == CST_UD ? REQ_WRITE_BACK : REQ_EVICT, lines[i]));
        end
      end
      wait_healthy_quiet(skip);
      for (int c = 0; c < num_clusters; c++) begin
        if (c == skip) continue;
        if (clusters[c].state.num() != 0)
          fail($sformatf("cluster %0d still holds %0d lines after the flush", c, clusters[c].state.num()));
        if (!clusters[c].credits_home_full())
          fail($sformatf("cluster %0d holds REQ %0d RSP %0d DAT %0d credits after drain", c,
                         clusters[c].req_credits, clusters[c].rspu_credits, clusters[c].datu_credits));
        if (clusters[c].protocol_credits != 0 || clusters[c].retries_open != 0)
          fail($sformatf("cluster %0d: %0d protocol credits unused, %0d retries unanswered", c,
                         clusters[c].protocol_credits, clusters[c].retries_open));
      end
      foreach (golden.touched[i]) begin
        line_t      line = golden.touched[i];
        line_data_t expected = golden.get(line);
        line_data_t actual = memory.line_of_image(line);
        logic [3:0] bits = golden.get_poison(line);
        for (int beat = 0; beat < BEATS; beat++)
          if (!bits[beat] && beat_of(actual, beat) !== beat_of(expected, beat))
            fail($sformatf("memory line 0x%07h beat %0d holds %h, expected %h", line, beat, beat_of(actual, beat),
                           beat_of(expected, beat)));
        if (memory.poison_of_image(line) !== bits)
          fail($sformatf("memory line 0x%07h poison %b, expected %b", line, memory.poison_of_image(line), bits));
      end
      $display("final check: %0d lines compared with the golden memory, cluster %0d left fenced",
               golden.touched.size(), skip);
    endtask

    // RETRY IN ONE SLICE WHILE THE OTHER SERVES
    // Slow reads of seven clusters fill the 28 agent trackers of one slice. The asking cluster's reads
    // of that slice are retried, and its reads of the other slice complete meanwhile. Grants and
    // re-sends must stay in the retrying slice.
    localparam int unsigned X2_SLICE_INDICES = 2;  // sized for two slices in every build, so the report compiles
    int unsigned x2_seen_retry[X2_SLICE_INDICES];
    int unsigned x2_seen_grant[X2_SLICE_INDICES];
    int unsigned x2_seen_resend[X2_SLICE_INDICES];
    bit          x2_watching;

    task automatic x2_watch_link(int c);
      x2_seen_retry  = '{default: 0};
      x2_seen_grant  = '{default: 0};
      x2_seen_resend = '{default: 0};
      x2_watching    = 1;
      while (x2_watching) begin
        @(negedge ctl.clk);
        if (clusters[c].vif.rspd_valid === 1'b1) begin
          int s = slice_of_htid(int'(clusters[c].vif.rspd_htid));
          if (clusters[c].vif.rspd_opcode == RSPD_RETRY_ACK) x2_seen_retry[s]++;
          if (clusters[c].vif.rspd_opcode == RSPD_PCRD_GRANT) x2_seen_grant[s]++;
        end
        if (clusters[c].vif.req_valid === 1'b1 && clusters[c].vif.req_allow_retry === 1'b0)
          x2_seen_resend[slice_of_line(clusters[c].vif.req_addr[ADDR_W-1:OFFSET_W])]++;
      end
    endtask

    task automatic test_x2_retry_split();
      int asker = 0;
      int slow = 1500;
      start_up();
      for (int busy = 0; busy < NUM_SLICES; busy++) begin
        int other = NUM_SLICES - 1 - busy;
        eh_tb_cl_req fillers[$], retried[$], passing[$];
        int unsigned retries_before = retries;

        x2_count('{x2_sel(EV_RETRY, asker), x2_sel(EV_CREDIT_GRANT, asker), x2_sel(EV_READ_SHARED, asker),
                   32'(EV_RETRY) | AGENTS_ALL << 16});
        fork
          x2_watch_link(asker);
        join_none

        // fill one slice
        for (int c = 0; c < num_clusters; c++) begin
          if (c == asker) continue;
          for (int i = 0; i < AGENT_TRK / (num_clusters - 1); i++) begin
            line_t line = fresh_line_at(busy);
            memory.latency_of[line] = slow;
            fillers.push_back(clusters[c].start(REQ_READ_SHARED, line));
          end
        end
        wait_cycles(200);
        if (retries != retries_before)
          fail($sformatf("slice %0d retried %0d of the first %0d requests", busy, retries - retries_before,
                         AGENT_TRK));

        // retried there, served here
        for (int i = 0; i < 2; i++) retried.push_back(clusters[asker].start(REQ_READ_SHARED, fresh_line_at(busy)));
        wait_cycles(100);
        foreach (retried[i])
          if (!retried[i].retried) fail($sformatf("read %0d of slice %0d was not retried with its trackers full", i, busy));
        for (int i = 0; i < 4; i++) begin
          eh_tb_cl_req request;
          op(asker, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line_at(other), request);
          passing.push_back(request);
          if (!request.done) fail($sformatf("read %0d of slice %0d did not complete while slice %0d retried", i, other, busy));
          else if (slice_of_htid(request.htid) != other)
            fail($sformatf("read of slice %0d completed by slice %0d", other, slice_of_htid(request.htid)));
        end
        if (x2_seen_grant[busy] + x2_seen_grant[other] != 0)
          fail("a grant reached the asker before the filled slice freed a tracker");

        foreach (retried[i]) begin
          wait_done(retried[i], "retried read");
          if (retried[i].done && (retried[i].resend_cycle == 0 || slice_of_htid(retried[i].htid) != busy))
            fail($sformatf("retried read %0d: re-sent in cycle %0d, completed by slice %0d, expected slice %0d", i,
                           retried[i].resend_cycle, slice_of_htid(retried[i].htid), busy));
        end
        foreach (fillers[i]) wait_done(fillers[i], "read that fills the slice");
        wait_quiet();
        x2_watching = 0;
        foreach (fillers[i]) memory.latency_of.delete(fillers[i].line);

        // link flits by slice
        $display("x2_retry_split: slice %0d busy, RetryAck %0d/%0d, PCrdGrant %0d/%0d, re-sends %0d/%0d (slice 0/1)",
                 busy, x2_seen_retry[0], x2_seen_retry[1], x2_seen_grant[0], x2_seen_grant[1], x2_seen_resend[0],
                 x2_seen_resend[1]);
        if (x2_seen_retry[busy] != 2 || x2_seen_grant[busy] != 2 || x2_seen_resend[busy] != 2)
          fail($sformatf("slice %0d: %0d RetryAcks, %0d grants and %0d re-sends, expected 2 of each", busy,
                         x2_seen_retry[busy], x2_seen_grant[busy], x2_seen_resend[busy]));
        if (x2_seen_retry[other] + x2_seen_grant[other] + x2_seen_resend[other] != 0)
          fail($sformatf("slice %0d, which had trackers free, sent %0d RetryAcks and %0d grants and got %0d re-sends",
                         other, x2_seen_retry[other], x2_seen_grant[other], x2_seen_resend[other]));

        // each slice counts its own
        x2_expect_count(busy, 0, "RETRY of the asker", 2);
        x2_expect_count(busy, 1, "CREDIT_GRANT of the asker", 2);
        x2_expect_count(busy, 2, "REQ_READ_SHARED of the asker", 2);
        x2_expect_count(busy, 3, "RETRY of every agent", 2);
        x2_expect_count(other, 0, "RETRY of the asker", 0);
        x2_expect_count(other, 1, "CREDIT_GRANT of the asker", 0);
        x2_expect_count(other, 2, "REQ_READ_SHARED of the asker", 2);
        x2_expect_count(other, 3, "RETRY of every agent", 0);
        flush_all();
      end
      final_check();
    endtask

    // A RULE-BREAKING BURST BETWEEN BURSTS OF ITS ID IN THE OTHER SLICE
    // A slow legal burst of one ID in the other slice goes first, then the rule break, which starts in
    // slice s, then a legal burst again. The answers must follow the address order, and only slice s
    // may count the SLVERR beats.
    function logic [19:0] x2_even_page(int s);
      logic [19:0] page;
      do begin
        page = 20'($urandom) & ~20'h1;
        if (^page != 1'(s)) page ^= 20'h2;
      end while (used_lines.exists({page, 6'd0}));
      for (int i = 0; i < 64; i++) begin
        used_lines[{page, 6'(i)}] = 1;
        used_lines[{page + 20'd1, 6'(i)}] = 1;
      end
      return page;
    endfunction

    task automatic test_x2_io_rule_order();
      int p = 0;
      start_up();
      for (int round = 0; round < 8; round++) begin
        int          s = round % NUM_SLICES;
        bit          wrap = round / 2 % 2;
        bit          write = round / 4;
        int          id = 3 + round;
        int          agent = num_clusters + p;
        logic [19:0] page = x2_even_page(s);
        line_t       ahead_line = {page + 20'd1, 6'd5};
        line_t       behind_line = {page + 20'd1, 6'd9};
        eh_tb_io_txn ahead, broken, behind;
        string       what = $sformatf("round %0d: %s %s starting in slice %0d", round, write ? "write" : "read",
                                      wrap ? "WRAP of 3 beats" : "INCR across 4 KiB", s);

        if (slice_of_line(ahead_line) == s || slice_of_line({page, 6'd0}) != s)
          fail($sformatf("page 0x%05h does not start in slice %0d with the next page in the other", page, s));
        x2_count('{x2_sel(EV_POISON_BEAT, agent), x2_sel(EV_IO_READ, agent), x2_sel(EV_IO_WRITE, agent)});
        broken = new();
        broken.write   = write;
        broken.illegal = 1;
        broken.id      = id;
        broken.size    = 4;
        if (wrap) begin
          broken.burst = BURST_WRAP;
          broken.addr  = {page, 6'd20, 6'd0};
          broken.len   = 2;
        end else begin
          broken.burst = BURST_INCR;
          broken.addr  = {page, 6'd63, 6'd32};
          broken.len   = 3;
        end
        for (int i = 0; i < 64; i++) golden.touch({page, 6'(i)});
        golden.touch({page + 20'd1, 6'd0});

        // slow answer ahead of the rule break
        if (write) memory.write_latency = 400;
        else memory.latency_of[ahead_line] = 400;
        @(negedge ctl.clk);
        ahead = write ? masters[p].start_write(ahead_line, id) : masters[p].start_read(ahead_line, id);
        void'(masters[p].start(broken));
        behind = write ? masters[p].start_write(behind_line, id) : masters[p].start_read(behind_line, id);
        wait_io(ahead, {what, ": burst before"});
        memory.write_latency = 4;
        wait_io(broken, what);
        wait_io(behind, {what, ": burst after"});
        memory.latency_of.delete(ahead_line);
        wait_quiet();

        if (broken.resp != RESP_SLVERR) fail($sformatf("%s: answered %0d, not SLVERR", what, broken.resp));
        if (!(ahead.done_cycle < broken.done_cycle && broken.done_cycle < behind.done_cycle))
          fail($sformatf("%s: answers in cycles %0d, %0d, %0d, not in address order", what, ahead.done_cycle,
                         broken.done_cycle, behind.done_cycle));
        x2_expect_count(s, 0, {what, ": POISON_BEAT"}, write ? 0 : broken.len + 1);
        x2_expect_count(NUM_SLICES - 1 - s, 0, {what, ": POISON_BEAT"}, 0);
        x2_expect_count(s, 1, {what, ": REQ_IO_READ"}, 0);
        x2_expect_count(s, 2, {what, ": REQ_IO_WRITE"}, 0);
        x2_expect_count(NUM_SLICES - 1 - s, 1, {what, ": REQ_IO_READ"}, write ? 0 : 2);
        x2_expect_count(NUM_SLICES - 1 - s, 2, {what, ": REQ_IO_WRITE"}, write ? 2 : 0);
        $display("%s: SLVERR in cycle %0d, between the other slice's answers in cycles %0d and %0d", what,
                 broken.done_cycle, ahead.done_cycle, behind.done_cycle);
      end
      final_check();
    endtask

    // ATOMICS ON LINES DIRTY IN ANOTHER CLUSTER, IN BOTH SLICES AT ONCE
    // Each slice serves every operation and size. The owner's dirty line comes in on SnpRespData, so
    // memory is not read, and the result is written once.
    task automatic x2_atomics_on_dirty(int s, int first);
      line_t       lines[$];
      int unsigned reads_before[$], writes_before[$];
      for (int n = 0; n < 2 * (int'(ATOM_UMAX) + 1); n++) begin
        atomic_op_e     kind = atomic_op_e'(n / 2);
        int             bytes = n % 2 ? 8 : 4;
        int             owner = first + n % 2;
        int             requester = first + 2 + n / 2 % 2;
        int             offset = urand_range(0, 64 / bytes - 1) * bytes;
        line_t          line = random_line_at(s);
        logic [63:0]    operand = edge_value(bytes);
        eh_tb_cl_req    request;
        eh_tb_cl_atomic atomic_request;
        int unsigned    unique_before;
        string          what = $sformatf("slice %0d %s of %0d bytes", s, kind.name(), bytes);

        op(owner, REQ_READ_UNIQUE, line, request);
        clusters[owner].store(line, offset / STRB_W);
        if (kind == ATOM_CAS && n % 4 == 0) operand = golden.bytes_at(line, offset, bytes);
        reads_before.push_back(reads_of(line));
        writes_before.push_back(writes_of(line));
        lines.push_back(line);
        unique_before = snoops_of(owner, SNP_UNIQUE);
        atomic(requester, line, offset, kind, bytes, operand, edge_value(bytes), atomic_request);
        if (atomic_request == null || !atomic_request.answered) begin
          fail($sformatf("%s: no AtomicData", what));
          continue;
        end
        if (atomic_request.err) fail($sformatf("%s: answered err", what));
        if (slice_of_htid(atomic_request.htid) != s)
          fail($sformatf("%s: AtomicData from slice %0d", what, slice_of_htid(atomic_request.htid)));
        if (snoops_of(owner, SNP_UNIQUE) != unique_before + 1)
          fail($sformatf("%s: the dirty owner got %0d SnpUnique", what, snoops_of(owner, SNP_UNIQUE) - unique_before));
        expect_state(what, owner, line, CST_I);
        expect_state(what, requester, line, CST_I);
      end
      wait_quiet();
      foreach (lines[i]) begin
        if (reads_of(lines[i]) != reads_before[i])
          fail($sformatf("slice %0d atomic %0d read line 0x%07h from memory", s, i, lines[i]));
        if (writes_of(lines[i]) != writes_before[i] + 1)
          fail($sformatf("slice %0d atomic %0d wrote line 0x%07h %0d times", s, i, lines[i],
                         writes_of(lines[i]) - writes_before[i]));
      end
    endtask

    task automatic test_x2_atomic_dirty();
      start_up();
      for (int round = 0; round < 2; round++) begin
        fork
          x2_atomics_on_dirty(0, 0);
          x2_atomics_on_dirty(NUM_SLICES - 1, num_clusters / 2);
        join
      end
      report_atomics();
      final_check();
    endtask

    // FILTER ERRORS IN ONE SLICE WHILE THE OTHER RUNS TRAFFIC
    // A single-bit flip and a whole set of double-bit flips go into slice s. Records, counters and
    // IRQ_STATUS change in slice s alone, and the dirty lines lost with their ways come back by
    // broadcast with the owners' data.
    task automatic x2_inject_in_slice(int s);
      int unsigned ce_set = urand_range(0, NUM_SETS - 1);
      int unsigned ue_set = (ce_set + NUM_SETS / 2 + urand_range(1, 100)) % NUM_SETS;
      int          quiet = NUM_SLICES - 1 - s;
      line_t       ce_lines[$], dirty[$];
      line_t       kick_line = line_in_slice_set(s, ue_set, 1);
      eh_tb_cl_req request;
      logic [31:0] value;
      bit          applied;

      // correctable
      for (int n = 1; n <= 3; n++) ce_lines.push_back(line_in_slice_set(s, ce_set, n));
      foreach (ce_lines[i]) op(i, REQ_READ_SHARED, ce_lines[i], request);
      x2_clear_records();
      x2_arm_filter(s, ce_set, 2, 0);
      op(num_clusters - 1, REQ_READ_SHARED, ce_lines[0], request);
      for (int poll = 0; poll < 20 && !applied; poll++) x2_arm_applied(s, applied);
      if (!applied) fail($sformatf("slice %0d: the correctable flip was never applied", s));
      op(num_clusters - 1, REQ_READ_SHARED, ce_lines[1], request);
      op(num_clusters - 1, REQ_READ_SHARED, ce_lines[2], request);
      expect_csr_at(s, "FILT_CE count", REG_FILT_CE_COUNT, 32'hFFFF, 32'd1);
      expect_csr_at(s, "FILT_CE first", REG_FILT_CE_FIRST, 32'h8000_7FFF, 32'h8000_0000 | 32'(ce_set) | 32'd2 << 12);
      expect_csr_at(s, "IRQ_STATUS after a correctable error", REG_IRQ_STATUS, 32'h7, 32'h1);
      expect_csr_at(quiet, "FILT_CE count of the quiet slice", REG_FILT_CE_COUNT, 32'hFFFF, 32'd0);
      expect_csr_at(quiet, "FILT_CE first of the quiet slice", REG_FILT_CE_FIRST, 32'h8000_0000, 32'h0);
      expect_csr_at(quiet, "IRQ_STATUS of the quiet slice", REG_IRQ_STATUS, 32'h7, 32'h0);

      // uncorrectable, every way of a set
      for (int n = 0; n < 5; n++) begin
        line_t line = line_in_slice_set(s, ue_set, 2 + n);
        int    owner = n % 4;
        op(owner, REQ_READ_UNIQUE, line, request);
        clusters[owner].store(line, n % BEATS);
        dirty.push_back(line);
      end
      op(4, REQ_READ_SHARED, kick_line, request);
      x2_clear_records();
      x2_flip_every_way(s, ue_set, kick_line, 4, 5);
      expect_csr_at(s, "FILT_UE first", REG_FILT_UE_FIRST, 32'h8000_0FFF, 32'h8000_0000 | 32'(ue_set));
      csr_read_at(s, REG_FILT_UE_COUNT, value);
      if (value[15:0] == 0) fail($sformatf("slice %0d counted no uncorrectable error", s));
      expect_csr_at(s, "IRQ_STATUS after uncorrectable errors", REG_IRQ_STATUS, 32'h2, 32'h2);
      expect_csr_at(quiet, "FILT_UE count of the quiet slice", REG_FILT_UE_COUNT, 32'hFFFF, 32'd0);
      expect_csr_at(quiet, "IRQ_STATUS of the quiet slice", REG_IRQ_STATUS, 32'h7, 32'h0);

      // broadcast recovery keeps the dirty data
      foreach (dirty[i]) begin
        int unsigned unique_before = x2_unique_snoops_of(dirty[i]);
        int          reader = 6 + i % 2;
        op(reader, REQ_READ_SHARED, dirty[i], request);
        if (x2_unique_snoops_of(dirty[i]) - unique_before != num_clusters - 1)
          fail($sformatf("slice %0d: dirty line 0x%07h was read with %0d SnpUnique, not a broadcast to %0d clusters",
                         s, dirty[i], x2_unique_snoops_of(dirty[i]) - unique_before, num_clusters - 1));
        if (request.done) void'(clusters[reader].load(dirty[i]));
      end
      expect_csr_at(quiet, "FILT_UE count of the quiet slice after the recovery", REG_FILT_UE_COUNT, 32'hFFFF, 32'd0);
    endtask

    function int unsigned x2_unique_snoops_of(line_t line);
      int unsigned count = 0;
      for (int c = 0; c < num_clusters; c++)
        foreach (clusters[c].snoop_log[i])
          if (clusters[c].snoop_log[i].line == line && clusters[c].snoop_log[i].op == SNP_UNIQUE) count++;
      return count;
    endfunction

    task automatic test_x2_err_slices();
      for (int c = 0; c < num_clusters; c++) clusters[c].log_snoops = 1;
      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      for (int s = 0; s < NUM_SLICES; s++) begin
        line_t pool[$];
        int    quiet = NUM_SLICES - 1 - s;
        for (int i = 0; i < 24; i++) pool.push_back(random_line_at(quiet));
        fork
          all_traffic(100000, 100000, pool, 30, 4);
          begin
            x2_inject_in_slice(s);
            stop = 1;
          end
        join
        stop = 0;
        wait_quiet();
        x2_clear_err_ways(s);
        expect_csr_at(s, "ERR_WAY_STATUS after the clear", REG_ERR_WAY_STATUS, 32'h3, 32'h0);
      end
      x2_irq_both_slices();
      final_check();
    endtask

    // TIMEOUT FENCE IN ONE SLICE, PEER FENCE IN THE OTHER
    // The hung cluster stops at a snoop of slice s. Snoops of the other slice and I/O writes reach it
    // 150 cycles later, so the other slice's own timers cannot run out before the peer fence. All
    // work that waited on it must end within 2,000 cycles of the timeout in both slices. The cluster
    // is then re-admitted, armed first in the peer slice, and runs traffic in both.
    task automatic test_x2_fence_timeout();
      int          hung = 3;
      int          reader = 0;
      int          s = NUM_SLICES - 1;
      int          peer = 0;
      line_t       snooped = random_line_at(s);
      line_t       peer_lines[$], io_lines[$];
      eh_tb_cl_req request, waiting[$];
      eh_tb_io_txn writes[$];
      int unsigned start, prior, seen, last_done, took;

      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      csr_write_slices(REG_TIMEOUT, X2_TIMEOUT);
      op(hung, REQ_READ_SHARED, snooped, request);
      for (int i = 0; i < 3; i++) begin
        peer_lines.push_back(random_line_at(peer));
        op(hung, REQ_READ_SHARED, peer_lines[i], request);
      end
      for (int i = 0; i < 4; i++) begin
        io_lines.push_back(random_line_at(i % NUM_SLICES));
        op(hung, REQ_READ_SHARED, io_lines[i], request);
      end
      wait_quiet();
      x2_clear_records();

      // its own reads stay open across the fence
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        line_t line = random_line_at(sl);
        memory.latency_of[line] = 600;
        request = clusters[hung].start(REQ_READ_SHARED, line);
        while (request.sent_cycle == 0) @(negedge ctl.clk);
      end

      // hung at a snoop of slice s
      clusters[hung].hang_at = HANG_SNOOP;
      waiting.push_back(clusters[reader].start(REQ_READ_UNIQUE, snooped));
      wait_snoop(hung, snooped, start);
      wait_until(start + 150, "work of the peer slice");
      foreach (peer_lines[i]) waiting.push_back(clusters[4 + i].start(REQ_READ_UNIQUE, peer_lines[i]));
      foreach (io_lines[i]) writes.push_back(masters[i % num_io].start_write(io_lines[i], i));

      x2_wait_fence(s, hung, 4000, prior, seen);
      clusters[hung].fence_seen = seen;
      if (!clusters[hung].hung) fail("the cluster was fenced before it hung");
      x2_expect_fence(s, "timeout", hung, 0, snooped, 0);
      x2_expect_fence(peer, "peer fence", hung, 4, '0, 0);

      // everything that waited on it, in both slices
      foreach (waiting[i]) begin
        wait_done(waiting[i], "request that waited on the hung cluster");
        if (waiting[i].done_cycle > last_done) last_done = waiting[i].done_cycle;
      end
      foreach (writes[i]) begin
        wait_io(writes[i], "I/O write that waited on the hung cluster");
        if (writes[i].done_cycle > last_done) last_done = writes[i].done_cycle;
      end
      took = last_done - prior;
      $display("MEASURE x2_fence_timeout: snoop sent in cycle %0d, fence between cycles %0d and %0d, last waiting request done in cycle %0d",
               start, prior, seen, last_done);
      $display("MEASURE x2_fence_timeout: at most %0d cycles from the timeout to the last of %0d waiting requests (requirement 2000)",
               took, waiting.size() + writes.size());
      if (took > 2000) fail($sformatf("work that waited on the fenced cluster took up to %0d cycles", took));
      x2_expect_fence_irq(s);

      x2_wait_sweeps(hung);
      for (int sl = 0; sl < NUM_SLICES; sl++)
        expect_csr_at(sl, "ERR_FENCE count after the sweep", REG_FENCE_COUNT, 32'hFFFF, 32'd1);
      memory.latency_of.delete();
      wait_healthy_quiet(hung);
      x2_readmit_joint(hung, peer);
      x2_readmitted_traffic(hung);
      final_check();
    endtask

    // WITHHELD DAT DOWN CREDITS
    // The cluster spends its DAT down credits on two reads of the other slice and returns none. Its
    // misaligned atomics of slice s then wait for a credit with their AtomicData, which nothing else
    // follows, so the only timer that can run out is the link credit's. After the sweeps the cluster
    // is re-admitted, armed first in slice s, and runs traffic in both.
    task automatic test_x2_fence_credit();
      int          hung = 5;
      int          s = 0;
      int          peer = NUM_SLICES - 1;
      eh_tb_cl_req request, atomics[$], others[$];
      bit          atomic_line[line_t];
      logic [31:0] value;
      int unsigned prior, seen;

      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      csr_write_slices(REG_TIMEOUT, X2_TIMEOUT);
      clusters[hung].hold_datd_credits = 1;
      for (int i = 0; i < 2; i++) op(hung, REQ_READ_SHARED, random_line_at(peer), request);
      wait_quiet();
      if (clusters[hung].datd_home_credits != 0)
        fail($sformatf("the home still holds %0d DAT down credits of cluster %0d", clusters[hung].datd_home_credits,
                       hung));
      x2_clear_records();

      for (int i = 0; i < 12; i++) begin
        line_t line = random_line_at(s);
        atomic_line[line] = 1;
        atomics.push_back(clusters[hung].start_atomic(line, 1 + 4 * (i % 4), ATOM_ADD, i % 2, 128'(i + 1)));
      end
      for (int c = 0; c < 4; c++)
        for (int i = 0; i < 6; i++) others.push_back(clusters[c].start(REQ_READ_SHARED, random_line_at(i % NUM_SLICES)));

      x2_wait_fence(s, hung, 4000, prior, seen);
      clusters[hung].hang_at = HANG_NOW;
      x2_expect_fence(s, "withheld credit", hung, 2, '0, 1);
      csr_read_at(s, REG_FENCE_LINE, value);
      if (!atomic_line.exists(value[25:0]))
        fail($sformatf("ERR_FENCE_LINE 0x%07h is not the line of a waiting AtomicData", value[25:0]));
      x2_expect_fence(peer, "peer fence", hung, 4, '0, 0);
      foreach (atomics[i])
        if (atomics[i].done) fail($sformatf("misaligned atomic %0d was answered without a DAT down credit", i));
      $display("x2_fence_credit: fence between cycles %0d and %0d", prior, seen);
      x2_expect_fence_irq(peer);

      foreach (others[i]) wait_done(others[i], "read of a healthy cluster");
      x2_wait_sweeps(hung);
      for (int sl = 0; sl < NUM_SLICES; sl++)
        expect_csr_at(sl, "ERR_FENCE count after the sweep", REG_FENCE_COUNT, 32'hFFFF, 32'd1);
      wait_healthy_quiet(hung);
      x2_readmit_joint(hung, s);
      x2_readmitted_traffic(hung);
      final_check();
    endtask

    // PORT ACTIVITY AFTER A RESET
    // Cycles are counted from reset as in the specification, cycle 1 being the first with rst_n high.
    int unsigned x2_req_credit_at [MAX_CLUSTERS][$];
    int unsigned x2_rspu_credit_at[MAX_CLUSTERS][$];
    int unsigned x2_datu_credit_at[MAX_CLUSTERS][$];
    int unsigned x2_ready_first   [  NUM_AGENTS];
    int unsigned x2_ar_at         [  NUM_AGENTS];
    int unsigned x2_aw_at         [  NUM_AGENTS];
    int unsigned x2_memory_first;

    // Samples 1 ns after each falling edge, when the inputs of the next rising edge have settled.
    task automatic x2_watch_release(int unsigned last);
      int unsigned now = 0;
      for (int c = 0; c < num_clusters; c++) begin
        x2_req_credit_at[c].delete();
        x2_rspu_credit_at[c].delete();
        x2_datu_credit_at[c].delete();
      end
      x2_ready_first  = '{default: 0};
      x2_ar_at        = '{default: 0};
      x2_aw_at        = '{default: 0};
      x2_memory_first = 0;
      while (now < last) begin
        @(negedge ctl.clk);
        #1ns;
        if (ctl.rst_n !== 1'b1) continue;
        now = cycle + 1 - reset_cycle;
        for (int c = 0; c < num_clusters; c++) begin
          if (clusters[c].vif.req_credit === 1'b1) x2_req_credit_at[c].push_back(now);
          if (clusters[c].vif.rspu_credit === 1'b1) x2_rspu_credit_at[c].push_back(now);
          if (clusters[c].vif.datu_credit === 1'b1) x2_datu_credit_at[c].push_back(now);
        end
        for (int p = 0; p < num_io; p++) begin
          if (x2_ready_first[p] == 0 &&
              (masters[p].vif.awready === 1'b1 || masters[p].vif.wready === 1'b1 || masters[p].vif.arready === 1'b1))
            x2_ready_first[p] = now;
          if (x2_ar_at[p] == 0 && masters[p].vif.arvalid === 1'b1 && masters[p].vif.arready === 1'b1) x2_ar_at[p] = now;
          if (x2_aw_at[p] == 0 && masters[p].vif.awvalid === 1'b1 && masters[p].vif.awready === 1'b1) x2_aw_at[p] = now;
        end
        if (x2_memory_first == 0 && (memory.vif.arvalid === 1'b1 || memory.vif.awvalid === 1'b1 ||
                                     memory.vif.wvalid === 1'b1))
          x2_memory_first = now;
      end
    endtask

    // Pulses after the first count are credits returned for traffic, and the cluster model fails any
    // pulse beyond the link's own count.
    function void x2_expect_pulses(string what, int c, int unsigned seen[$], int unsigned first, int unsigned count);
      string list = "";
      bit    wrong = seen.size() < count;
      foreach (seen[i]) begin
        list = {list, $sformatf(" %0d", seen[i])};
        if (i < count && seen[i] != first + i) wrong = 1;
      end
      if (wrong)
        fail($sformatf("cluster %0d: %s credits in cycles%s, expected %0d pulses from cycle %0d", c, what, list, count,
                       first));
    endfunction

    localparam int unsigned X2_INIT_CYCLES = ROWS;  // filter initialization of each slice

    function void x2_expect_release(string what);
      for (int c = 0; c < num_clusters; c++) begin
        x2_expect_pulses({what, ": REQ"}, c, x2_req_credit_at[c], X2_INIT_CYCLES + 1, REQ_CREDITS);
        x2_expect_pulses({what, ": RSP up"}, c, x2_rspu_credit_at[c], X2_INIT_CYCLES + 2, RSP_UP_CREDITS);
        x2_expect_pulses({what, ": DAT up"}, c, x2_datu_credit_at[c], X2_INIT_CYCLES + 2, DAT_UP_CREDITS);
      end
      for (int p = 0; p < num_io; p++) begin
        if (x2_ready_first[p] <= X2_INIT_CYCLES)
          fail($sformatf("%s: I/O port %0d READY in cycle %0d, before both slices initialized", what, p,
                         x2_ready_first[p]));
        if (x2_ar_at[p] != X2_INIT_CYCLES + 1)
          fail($sformatf("%s: I/O port %0d took its waiting AR in cycle %0d, expected %0d", what, p, x2_ar_at[p],
                         X2_INIT_CYCLES + 1));
      end
      if (x2_memory_first != 0 && x2_memory_first <= X2_INIT_CYCLES)
        fail($sformatf("%s: memory VALID in cycle %0d, before both slices initialized", what, x2_memory_first));
    endfunction

    // RESET IN MID-TRAFFIC, THEN THE FIRST ACCESSES
    // At the release every cluster has a read queued and every port an AR, one for each slice, and APB
    // reads both register blocks from cycle 1.
    task automatic test_x2_reset_access();
      line_t       pool[$];
      eh_tb_cl_req first[$];
      eh_tb_io_txn reads[$];
      logic [31:0] value;
      bit          error;
      int unsigned setup, waits;

      start_up();
      for (int i = 0; i < 24; i++) pool.push_back(random_line_at(i % NUM_SLICES));
      fork
        all_traffic(100000, 100000, pool, 30, 2);
      join_none
      wait_cycles(3000);
      stop = 1;
      @(negedge ctl.clk);
      ctl.rst_n <= 1'b0;
      wait fork;
      wait_cycles(4);
      golden.reset_to(memory.image, memory.image_poison);
      golden.poison_bytes = memory.poison_bytes;
      stop = 0;

      // the release
      fork
        x2_watch_release(X2_INIT_CYCLES + 40);
      join_none
      for (int c = 0; c < num_clusters; c++) first.push_back(clusters[c].start(REQ_READ_SHARED, pool[c]));
      for (int p = 0; p < num_io; p++) reads.push_back(masters[p].start_read(pool[8 + p], p));
      apb_lock.get(1);
      ctl.rst_n <= 1'b1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        x2_apb_now(s, X2_REG_SLICE_ID, 0, '0, '0, value, error, setup, waits);
        if (setup != 1 + 2 * s || waits != 0 || error || value !== {16'b0, 8'(NUM_SLICES), 8'(s)})
          fail($sformatf("slice %0d: SLICE_ID read with setup in cycle %0d took %0d wait states, PSLVERR %0d, read 0x%08h",
                         s, setup, waits, error, value));
      end
      apb_lock.put(1);
      wait fork;
      x2_expect_release("after a reset in mid-traffic");

      foreach (first[i]) begin
        wait_done(first[i], $sformatf("first read of cluster %0d after the reset", i));
        if (first[i].sent_cycle - reset_cycle != X2_INIT_CYCLES + 2)
          fail($sformatf("cluster %0d sent its queued read in cycle %0d, expected %0d", i,
                         first[i].sent_cycle - reset_cycle, X2_INIT_CYCLES + 2));
        if (first[i].done && slice_of_htid(first[i].htid) != slice_of_line(first[i].line))
          fail($sformatf("cluster %0d: read of slice %0d answered by slice %0d", i, slice_of_line(first[i].line),
                         slice_of_htid(first[i].htid)));
      end
      foreach (reads[i]) wait_io(reads[i], "first AR after the reset");
      for (int c = 0; c < num_clusters; c++) if (first[c].done) void'(clusters[c].load(pool[c]));
      all_traffic(200, 50, pool, 30, 2);
      final_check();
    endtask

    // NOTHING ACCEPTED BEFORE BOTH SLICES INITIALIZE
    // Four resets, each with a read queued at every cluster and an AR and AW at every port. STATUS of
    // one slice is read in the last cycle of the initialization or the one before, and of the other
    // slice two cycles later.
    task automatic test_x2_init_credits();
      for (int round = 0; round < 4; round++) begin
        int          early = round % NUM_SLICES;
        int          late = NUM_SLICES - 1 - early;
        int unsigned target = round < 2 ? X2_INIT_CYCLES : X2_INIT_CYCLES - 1;
        eh_tb_cl_req first[$];
        eh_tb_io_txn transfers[$];
        logic [31:0] value;
        bit          error;
        int unsigned setup, waits;

        @(negedge ctl.clk);
        ctl.rst_n <= 1'b0;
        wait_cycles(4 + round);
        golden.reset_to(memory.image, memory.image_poison);
        golden.poison_bytes = memory.poison_bytes;
        fork
          x2_watch_release(X2_INIT_CYCLES + 40);
        join_none
        for (int c = 0; c < num_clusters; c++)
          first.push_back(clusters[c].start(REQ_READ_SHARED, fresh_line_at((c + round) % NUM_SLICES)));
        for (int p = 0; p < num_io; p++) begin
          transfers.push_back(masters[p].start_read(fresh_line_at((p + round) % NUM_SLICES), p));
          transfers.push_back(masters[p].start_write(fresh_line_at((p + round + 1) % NUM_SLICES), p));
        end
        ctl.rst_n <= 1'b1;

        // INIT_DONE on either side of the end of the initialization
        while (cycle + 1 - reset_cycle < target) @(negedge ctl.clk);
        apb_lock.get(1);
        x2_apb_now(early, X2_REG_STATUS, 0, '0, '0, value, error, setup, waits);
        if (setup != target || error || waits != 0 || value[0] !== 1'b0)
          fail($sformatf("round %0d: STATUS of slice %0d with setup in cycle %0d reads 0x%08h (PSLVERR %0d, %0d waits), expected INIT_DONE 0 up to cycle %0d",
                         round, early, setup, value, error, waits, X2_INIT_CYCLES));
        x2_apb_now(late, X2_REG_STATUS, 0, '0, '0, value, error, setup, waits);
        if (setup != target + 2 || error || waits != 0 || value[0] !== 1'b1)
          fail($sformatf("round %0d: STATUS of slice %0d with setup in cycle %0d reads 0x%08h (PSLVERR %0d, %0d waits), expected INIT_DONE 1 from cycle %0d",
                         round, late, setup, value, error, waits, X2_INIT_CYCLES + 1));
        apb_lock.put(1);
        wait fork;
        x2_expect_release($sformatf("round %0d", round));
        for (int p = 0; p < num_io; p++)
          if (x2_aw_at[p] != X2_INIT_CYCLES + 1)
            fail($sformatf("round %0d: I/O port %0d took its waiting AW in cycle %0d, expected %0d", round, p,
                           x2_aw_at[p], X2_INIT_CYCLES + 1));
        $display("x2_init_credits round %0d: cluster 0 credits REQ from %0d, RSP up from %0d, DAT up from %0d; AR and AW of port 0 in %0d and %0d",
                 round, x2_req_credit_at[0].size() ? x2_req_credit_at[0][0] : 0,
                 x2_rspu_credit_at[0].size() ? x2_rspu_credit_at[0][0] : 0,
                 x2_datu_credit_at[0].size() ? x2_datu_credit_at[0][0] : 0, x2_ar_at[0], x2_aw_at[0]);

        foreach (first[i]) wait_done(first[i], $sformatf("round %0d: read of cluster %0d", round, i));
        foreach (transfers[i]) wait_io(transfers[i], $sformatf("round %0d: I/O transfer", round));
        foreach (first[i]) if (first[i].done) void'(clusters[i].load(first[i].line));
        wait_quiet();
      end
      final_check();
    endtask

    // APB TO BOTH REGISTER BLOCKS
    task automatic x2_reg(int s, logic [11:0] address, bit write, logic [31:0] value, bit error_expected,
                          output logic [31:0] read_value);
      bit error;
      x2_apb(s, address, write, value, 4'hF, read_value, error);
      if (error != error_expected)
        fail($sformatf("%s of 0x%03h in slice %0d answered PSLVERR %0d, expected %0d", write ? "write" : "read",
                       address, s, error, error_expected));
    endtask

    task automatic x2_expect_reg(int s, string what, logic [11:0] address, logic [31:0] mask, logic [31:0] expected);
      logic [31:0] value;
      x2_reg(s, address, 0, '0, 0, value);
      if ((value & mask) !== (expected & mask))
        fail($sformatf("%s: 0x%03h of slice %0d reads 0x%08h, expected 0x%08h under mask 0x%08h", what, address, s,
                       value, expected, mask));
    endtask

    task automatic test_x2_apb_slices();
      logic [11:0] unmapped[5] = '{12'h018, 12'h028, 12'h0FC, 12'h300, 12'hFFC};
      logic [31:0] value;
      bit          error;

      start_up();
      for (int s = 0; s < NUM_SLICES; s++) begin
        x2_expect_reg(s, "ID", X2_REG_ID, '1, 32'h4548_4E00);
        x2_expect_reg(s, "VERSION", X2_REG_VERSION, '1, 32'h0000_0102);
        x2_expect_reg(s, "BUILD", X2_REG_BUILD, '1, 32'h0020_0208);
        x2_expect_reg(s, "SLICE_ID", X2_REG_SLICE_ID, '1, {16'b0, 8'(NUM_SLICES), 8'(s)});
        x2_expect_reg(s, "SLICE_ID with PADDR[1:0] set", X2_REG_SLICE_ID + 12'h2, '1, {16'b0, 8'(NUM_SLICES), 8'(s)});
      end

      // each block keeps its own settings
      for (int s = 0; s < NUM_SLICES; s++) begin
        x2_reg(s, X2_REG_CTRL, 1, 32'hC0DE_0000 | 32'(s), 0, value);
        x2_reg(s, REG_TIMEOUT, 1, s ? 32'h0456 : 32'h0123, 0, value);
        x2_reg(s, REG_SCRUB_PERIOD, 1, s ? 32'h050 : 32'h030, 0, value);
      end
      x2_reg(NUM_SLICES - 1, REG_IRQ_ENABLE, 1, 32'h5, 0, value);
      x2_reg(0, REG_CNT_SEL, 1, 32'h0001_0002, 0, value);
      for (int s = 0; s < NUM_SLICES; s++) begin
        x2_expect_reg(s, "CTRL", X2_REG_CTRL, '1, 32'hC0DE_0000 | 32'(s));
        x2_expect_reg(s, "TIMEOUT", REG_TIMEOUT, '1, s ? 32'h0456 : 32'h0123);
        x2_expect_reg(s, "SCRUB_PERIOD", REG_SCRUB_PERIOD, '1, s ? 32'h050 : 32'h030);
        x2_expect_reg(s, "IRQ_ENABLE", REG_IRQ_ENABLE, '1, s == NUM_SLICES - 1 ? 32'h5 : 32'h0);
        x2_expect_reg(s, "CNT0_SEL", REG_CNT_SEL, '1, s == 0 ? 32'h0001_0002 : 32'h03FF_0000);
      end

      // byte strobes reach one block only
      x2_apb(NUM_SLICES - 1, X2_REG_CTRL, 1, 32'hFFFF_FFFF, 4'b0110, value, error);
      if (error) fail("strobed write of CTRL answered PSLVERR");
      x2_expect_reg(NUM_SLICES - 1, "CTRL after a strobed write", X2_REG_CTRL, '1,
                    32'hC0FF_FF00 | 32'(NUM_SLICES - 1));
      x2_expect_reg(0, "CTRL of the other block after a strobed write", X2_REG_CTRL, '1, 32'hC0DE_0000);

      // read-only, write-only and the SET field of a half-size filter
      for (int s = 0; s < NUM_SLICES; s++) begin
        x2_reg(s, X2_REG_ID, 1, 32'h0, 0, value);
        x2_reg(s, X2_REG_SLICE_ID, 1, 32'hFFFF_FFFF, 0, value);
        x2_expect_reg(s, "ID after a write", X2_REG_ID, '1, 32'h4548_4E00);
        x2_expect_reg(s, "SLICE_ID after a write", X2_REG_SLICE_ID, '1, {16'b0, 8'(NUM_SLICES), 8'(s)});
        x2_expect_reg(s, "ERR_CLEAR", REG_ERR_CLEAR, '1, 32'h0);
        x2_reg(s, REG_IRQ_STATUS, 1, 32'h7, 0, value);
        x2_expect_reg(s, "IRQ_STATUS after a clear of nothing", REG_IRQ_STATUS, '1, 32'h0);
        x2_reg(s, REG_INJ_FILT_TARGET, 1, 32'h0001_7FFF, 0, value);
        x2_expect_reg(s, "INJ_FILT_TARGET", REG_INJ_FILT_TARGET, '1,
                      NUM_SLICES > 1 ? 32'h0001_77FF : 32'h0001_7FFF);
        x2_reg(s, REG_INJ_FILT_TARGET, 1, 32'h0, 0, value);
      end

      // addresses outside the map
      for (int s = 0; s < NUM_SLICES; s++)
        foreach (unmapped[i]) begin
          x2_reg(s, unmapped[i], 0, '0, 1, value);
          if (value != 0) fail($sformatf("unmapped 0x%03h of slice %0d reads 0x%08h", unmapped[i], s, value));
          x2_reg(s, unmapped[i], 1, 32'hFFFF_FFFF, 1, value);
        end
      x2_expect_reg(NUM_SLICES - 1, "CTRL after unmapped writes", X2_REG_CTRL, '1, 32'hC0FF_FF00 | 32'(NUM_SLICES - 1));
      x2_expect_reg(0, "CTRL after unmapped writes", X2_REG_CTRL, '1, 32'hC0DE_0000);

      // traffic runs with the settings restored
      csr_write_slices(REG_TIMEOUT, 32'h400);
      csr_write_slices(REG_SCRUB_PERIOD, 32'(SCRUB_PERIOD));
      for (int i = 0; i < 8; i++) begin
        eh_tb_cl_req request;
        op(i, REQ_READ_SHARED, random_line_at(i % NUM_SLICES), request);
      end
      final_check();
    endtask

    // JOINT RE-ADMISSION, STEP BY STEP
    // Flits and credit pulses on one link, and the interrupt lines, while the cluster must hear nothing.
    int unsigned x2_silent_flits;
    int unsigned x2_silent_snoops;
    int unsigned x2_silent_credits;
    int unsigned x2_silent_irq;
    bit          x2_silent_watching;

    task automatic x2_watch_silent(int c);
      x2_silent_flits    = 0;
      x2_silent_snoops   = 0;
      x2_silent_credits  = 0;
      x2_silent_irq      = 0;
      x2_silent_watching = 1;
      while (x2_silent_watching) begin
        @(negedge ctl.clk);
        if (clusters[c].vif.snp_valid === 1'b1) x2_silent_snoops++;
        if (clusters[c].vif.snp_valid === 1'b1 || clusters[c].vif.rspd_valid === 1'b1 ||
            clusters[c].vif.datd_valid === 1'b1)
          x2_silent_flits++;
        if (clusters[c].vif.req_credit === 1'b1 || clusters[c].vif.rspu_credit === 1'b1 ||
            clusters[c].vif.datu_credit === 1'b1)
          x2_silent_credits++;
        if (ctl.irq_fence === 1'b1) x2_silent_irq++;
      end
    endtask

    // The cluster stops with a slow read open in slice 1, so slice 1 fences it when the CompAck runs
    // out and slice 0 follows as peer. Both slices then sweep.
    task automatic x2_stop_with_read(int c, output line_t open_line);
      eh_tb_cl_req request;
      int unsigned prior, seen;

      open_line = fresh_line_at(1);
      memory.latency_of[open_line] = 400;
      request = clusters[c].start(REQ_READ_SHARED, open_line);
      while (request.sent_cycle == 0) @(negedge ctl.clk);
      clusters[c].hang_at = HANG_NOW;

      x2_wait_fence(1, c, 4000, prior, seen);
      clusters[c].fence_seen = seen;
      x2_expect_fence(1, "own timeout", c, 1, open_line, 0);
      x2_expect_fence(0, "peer fence", c, 4, '0, 0);
      $display("x2 re-admission: cluster %0d fenced between cycles %0d and %0d", c, prior, seen);
      memory.latency_of.delete(open_line);
      x2_wait_sweeps(c);
    endtask

    // The cluster restarts as after its own reset and READMIT arms it in one slice. The reference
    // model hears of the restart only at the joint re-admission, because both slices treat the
    // cluster as fenced until then.
    task automatic x2_arm_alone(int c, int armed);
      csr_write_slices(REG_IRQ_STATUS, 32'h4);
      clusters[c].hold_datd_credits = 0;
      clusters[c].hold_rspd_credits = 0;
      clusters[c].restart();
      fork
        x2_watch_silent(c);
      join_none
      csr_write_at(armed, REG_READMIT, 32'(1) << c);
    endtask

    // Armed in one slice only, the cluster stays fenced in both, with its own link silent.
    task automatic x2_expect_armed_alone(int c, int armed, string what);
      x2_silent_watching = 0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        expect_csr_at(s, {what, ": FENCE_STATUS"}, REG_FENCE_STATUS, 32'h0101_0001 << c,
                      (s == armed ? 32'h0101_0001 : 32'h0001_0001) << c);
        expect_csr_at(s, {what, ": ERR_FENCE count"}, REG_FENCE_COUNT, 32'hFFFF, 32'd1);
        expect_csr_at(s, {what, ": IRQ_STATUS.FENCE"}, REG_IRQ_STATUS, 32'h4, 32'h0);
      end
      if (x2_silent_flits != 0 || x2_silent_credits != 0)
        fail($sformatf("%s: cluster %0d got %0d flits and %0d upstream credit pulses while armed in slice %0d only",
                       what, c, x2_silent_flits, x2_silent_credits, armed));
      if (x2_silent_irq != 0) fail($sformatf("%s: irq_fence was high for %0d cycles", what, x2_silent_irq));
      if (clusters[c].req_credits != 0 || clusters[c].grant_cycles.size() != 0)
        fail($sformatf("%s: cluster %0d holds %0d REQ credits and %0d protocol credits", what, c,
                       clusters[c].req_credits, clusters[c].grant_cycles.size()));
    endtask

    // The second READMIT, with its access phase in cycle n, arms the cluster from cycle n+2 in both
    // slices, so cycle n+3 is the first one not fenced. REQ credits are due from n+4, RSP up and DAT
    // up credits from n+5, and the cluster sends nothing in the window, so no other pulse may come.
    // FENCE_STATUS is then polled in both slices up to cycle n+160.
    localparam int unsigned X2_READMIT_WINDOW = 64;
    localparam int unsigned X2_REFENCE_WINDOW = 160;

    function void x2_exact_pulses(string what, int c, int unsigned seen[$], int unsigned first,
                                  int unsigned count);
      x2_expect_pulses(what, c, seen, first, count);
      if (seen.size() != count)
        fail($sformatf("cluster %0d: %0d %s credits after the re-admission, expected %0d", c, seen.size(), what,
                       count));
    endfunction

    task automatic x2_readmit_last(int c, int second);
      int unsigned access;
      logic [31:0] status;

      fork
        x2_watch_release(cycle + 1 - reset_cycle + X2_READMIT_WINDOW);
      join_none
      csr_write_at(second, REG_READMIT, 32'(1) << c);
      access = last_setup + 1;
      eh_ref_readmit(c);
      wait_cycles(X2_READMIT_WINDOW + 4);
      x2_exact_pulses("REQ", c, x2_req_credit_at[c], access + 4, REQ_CREDITS);
      x2_exact_pulses("RSP up", c, x2_rspu_credit_at[c], access + 5, RSP_UP_CREDITS);
      x2_exact_pulses("DAT up", c, x2_datu_credit_at[c], access + 5, DAT_UP_CREDITS);
      if (clusters[c].awaiting_home) fail($sformatf("cluster %0d saw no credit after the re-admission", c));
      $display("x2 re-admission: READMIT access phase in cycle %0d, first REQ, RSP up and DAT up credits in cycles %0d, %0d, %0d",
               access, x2_req_credit_at[c].size() ? x2_req_credit_at[c][0] : 0,
               x2_rspu_credit_at[c].size() ? x2_rspu_credit_at[c][0] : 0,
               x2_datu_credit_at[c].size() ? x2_datu_credit_at[c][0] : 0);

      // no fence after the joint re-admission
      while (cycle + 1 - reset_cycle < access + X2_REFENCE_WINDOW)
        for (int s = 0; s < NUM_SLICES; s++) begin
          csr_read_at(s, REG_FENCE_STATUS, status);
          if (status & (32'h0101_0101 << c))
            fail($sformatf("FENCE_STATUS 0x%08h of slice %0d, read %0d cycles after the READMIT", status, s,
                           last_setup - access));
        end
      for (int s = 0; s < NUM_SLICES; s++) begin
        expect_csr_at(s, "after the re-admission: ERR_FENCE count", REG_FENCE_COUNT, 32'hFFFF, 32'd1);
        expect_csr_at(s, "after the re-admission: IRQ_STATUS.FENCE", REG_IRQ_STATUS, 32'h4, 32'h0);
      end
      if (ctl.irq_fence !== 1'b0) fail("irq_fence is high after the re-admission");
    endtask

    // The re-admitted cluster reads, upgrades and writes lines of both slices.
    task automatic x2_readmitted_traffic(int c);
      eh_tb_cl_req request;
      for (int i = 0; i < 8; i++) begin
        int    s = i % NUM_SLICES;
        line_t line = fresh_line_at(s);
        op(c, i / 2 % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line, request);
        if (!request.done) begin
          fail($sformatf("re-admitted cluster %0d got no answer from slice %0d", c, s));
          continue;
        end
        if (slice_of_htid(request.htid) != s)
          fail($sformatf("re-admitted cluster %0d: read of slice %0d answered by slice %0d", c, s,
                         slice_of_htid(request.htid)));
        void'(clusters[c].load(line));
        if (i / 2 % 2) clusters[c].store(line, i % BEATS);
      end
      wait_quiet();
    endtask

    // Re-admission of a cluster that both slices have fenced, armed for 200 cycles in the first slice
    // alone.
    task automatic x2_readmit_joint(int c, int first);
      x2_wait_sweeps(c);
      x2_arm_alone(c, first);
      wait_cycles(200);
      x2_expect_armed_alone(c, first, $sformatf("armed in slice %0d only", first));
      x2_readmit_last(c, NUM_SLICES - 1 - first);
    endtask

    // T-A/B: credits restart only with the joint re-admission. Other clusters run traffic in both
    // slices while the cluster is armed in slice 0 alone.
    // T-C: as above, and an ERR-way broadcast in the armed slice must leave the cluster out.
    // T-D: READMIT in slice 1 first, and no fence may follow the joint re-admission.
    task automatic x2_readmit_case(int variant);
      int          c = 2;
      int          first = variant == 2 ? 1 : 0;
      line_t       open_line;
      eh_tb_cl_req request;

      for (int k = 0; k < num_clusters; k++) clusters[k].log_snoops = 1;
      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      csr_write_slices(REG_TIMEOUT, X2_TIMEOUT);
      for (int i = 0; i < 8; i++) begin
        op(c, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line_at(i % NUM_SLICES), request);
        op(5, REQ_READ_SHARED, fresh_line_at(i % NUM_SLICES), request);
      end
      wait_quiet();
      x2_clear_records();

      x2_stop_with_read(c, open_line);
      x2_arm_alone(c, first);

      // the armed slice alone
      if (variant == 1) begin
        int unsigned set = urand_range(0, NUM_SETS - 1);
        line_t       kick_line = line_in_slice_set(0, set, 1);
        line_t       x = line_in_slice_set(0, set, 2);
        int unsigned unique_before;
        op(3, REQ_READ_SHARED, x, request);
        op(1, REQ_READ_SHARED, kick_line, request);
        x2_flip_every_way(0, set, kick_line, 1, 4);
        unique_before = x2_unique_snoops_of(x);
        op(6, REQ_READ_SHARED, x, request);
        if (!request.done) fail($sformatf("read of line 0x%07h after the ERR ways got no answer", x));
        else void'(clusters[6].load(x));
        if (x2_unique_snoops_of(x) - unique_before != num_clusters - 2)
          fail($sformatf("line 0x%07h read with %0d SnpUnique, expected a broadcast to the %0d clusters other than the requester and the armed one",
                         x, x2_unique_snoops_of(x) - unique_before, num_clusters - 2));
        $display("x2_readmit_armed_err: broadcast for line 0x%07h in set 0x%03h of slice 0 while cluster %0d was armed",
                 x, set, c);
      end else begin
        for (int i = 0; i < 8; i++) begin
          op(5, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line_at(i % NUM_SLICES), request);
          if (!request.done) fail($sformatf("read %0d of cluster 5 got no answer while cluster %0d was armed", i, c));
        end
      end
      wait_cycles(200);
      if (x2_silent_snoops != 0) fail($sformatf("cluster %0d got %0d snoops while armed", c, x2_silent_snoops));
      x2_expect_armed_alone(c, first, $sformatf("armed in slice %0d only", first));

      // joint re-admission
      x2_readmit_last(c, NUM_SLICES - 1 - first);
      x2_readmitted_traffic(c);
      if (variant == 1) x2_clear_err_ways(0);
      final_check();
    endtask

    task automatic test_x2_readmit_credit();
      x2_readmit_case(0);
    endtask

    task automatic test_x2_readmit_armed_err();
      x2_readmit_case(1);
    endtask

    task automatic test_x2_readmit_no_refence();
      x2_readmit_case(2);
    endtask

    // ATOMICDATA WAITING FOR A WITHHELD CREDIT
    // The cluster spends its DAT down credits on reads and returns none. One aligned atomic per slice
    // leaves its AtomicData waiting in the link split, which ends its transaction and runs no timer,
    // so the cluster must not be fenced while every other cluster's traffic completes. The credits
    // then return and each AtomicData must carry the old value.
    task automatic test_x2_atomic_credit_wait();
      int             c = 5;
      line_t          lines[NUM_SLICES];
      logic    [63:0] old_value[NUM_SLICES];
      logic    [63:0] operand[NUM_SLICES];
      int unsigned    offset[NUM_SLICES];
      eh_tb_cl_atomic atomics[NUM_SLICES];
      eh_tb_cl_req    request, others[$];

      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      csr_write_slices(REG_TIMEOUT, X2_TIMEOUT);
      clusters[c].hold_datd_credits = 1;
      for (int i = 0; i < 2; i++) op(c, REQ_READ_SHARED, fresh_line_at(i % NUM_SLICES), request);
      wait_quiet();
      if (clusters[c].datd_home_credits != 0)
        fail($sformatf("the home still holds %0d DAT down credits of cluster %0d", clusters[c].datd_home_credits, c));
      x2_clear_records();

      // one atomic per slice
      for (int s = 0; s < NUM_SLICES; s++) begin
        lines[s]     = fresh_line_at(s);
        offset[s]    = 8 * urand_range(0, 7);
        operand[s]   = {$urandom, $urandom};
        old_value[s] = golden.bytes_at(lines[s], offset[s], 8);
        atomics[s]   = start_atomic_at(c, lines[s], offset[s], ATOM_ADD, 8, operand[s], '0);
      end

      // everyone else, for longer than the timeout bound
      for (int k = 0; k < num_clusters; k++) begin
        if (k == c) continue;
        for (int i = 0; i < 6; i++)
          others.push_back(clusters[k].start(i % 3 == 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line_at(i % NUM_SLICES)));
      end
      foreach (others[i]) wait_done(others[i], "read of another cluster while the AtomicData waits");
      wait_cycles(4 * X2_TIMEOUT);
      for (int s = 0; s < NUM_SLICES; s++) begin
        expect_csr_at(s, "AtomicData waiting: FENCE_STATUS", REG_FENCE_STATUS, 32'hFF, 32'h0);
        expect_csr_at(s, "AtomicData waiting: ERR_FENCE count", REG_FENCE_COUNT, 32'hFFFF, 32'd0);
        if (atomics[s].answered)
          fail($sformatf("AtomicData of slice %0d reached cluster %0d without a DAT down credit", s, c));
      end
      if (ctl.irq_fence !== 1'b0) fail("irq_fence is high while only AtomicData waits for a credit");

      // the credits come back
      clusters[c].hold_datd_credits = 0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        wait_done(atomics[s], $sformatf("atomic of slice %0d", s));
        if (!atomics[s].answered || atomics[s].err) begin
          fail($sformatf("atomic of slice %0d: answered %0d, err %0d", s, atomics[s].answered, atomics[s].err));
          continue;
        end
        if (slice_of_htid(atomics[s].htid) != s)
          fail($sformatf("atomic of slice %0d answered by slice %0d", s, slice_of_htid(atomics[s].htid)));
        if (atomics[s].returned[63:0] !== old_value[s])
          fail($sformatf("atomic of slice %0d on line 0x%07h offset %0d returned %h, expected %h", s, lines[s],
                         offset[s], atomics[s].returned[63:0], old_value[s]));
        if (golden.bytes_at(lines[s], offset[s], 8) !== old_value[s] + operand[s])
          fail($sformatf("golden line 0x%07h holds %h after the add, expected %h", lines[s],
                         golden.bytes_at(lines[s], offset[s], 8), old_value[s] + operand[s]));
      end
      for (int s = 0; s < NUM_SLICES; s++)
        expect_csr_at(s, "after the credits: ERR_FENCE count", REG_FENCE_COUNT, 32'hFFFF, 32'd0);
      final_check();
    endtask

    // EACH INTERRUPT OUTPUT IS THE OR OF THE SLICES
    function logic x2_irq(int index);
      case (index)
        0:       return ctl.irq_ce;
        1:       return ctl.irq_ue;
        default: return ctl.irq_fence;
      endcase
    endfunction

    task automatic x2_expect_irq_or(int index, string name, int first);
      int          second = NUM_SLICES - 1 - first;
      logic [31:0] status_bit = 32'(1) << index;
      wait_cycles(2);
      if (x2_irq(index) !== 1'b1) fail($sformatf("%s is low with its IRQ_STATUS bit set in both slices", name));
      csr_write_at(first, REG_IRQ_STATUS, status_bit);
      wait_cycles(3);
      expect_csr_at(first, {name, ": IRQ_STATUS after its clear"}, REG_IRQ_STATUS, status_bit, 32'h0);
      if (x2_irq(index) !== 1'b1)
        fail($sformatf("%s fell when slice %0d cleared its bit and slice %0d kept it", name, first, second));
      csr_write_at(second, REG_IRQ_STATUS, status_bit);
      wait_cycles(3);
      if (x2_irq(index) !== 1'b0) fail($sformatf("%s is still high with its IRQ_STATUS bit clear in both slices", name));
    endtask

    // A correctable filter error and a poisoned memory beat in each slice.
    task automatic x2_irq_both_slices();
      eh_tb_cl_req request;
      x2_clear_records();
      wait_cycles(3);
      if (ctl.irq_ce !== 1'b0 || ctl.irq_ue !== 1'b0) fail("irq_ce or irq_ue is high with IRQ_STATUS clear in both slices");
      for (int s = 0; s < NUM_SLICES; s++) begin
        int unsigned set = urand_range(0, NUM_SETS - 1);
        line_t       poisoned = fresh_line_at(s);
        line_t       lines[3];
        bit          applied;

        foreach (lines[n]) begin
          lines[n] = line_in_slice_set(s, set, 8 + n);
          op(n, REQ_READ_SHARED, lines[n], request);
        end
        x2_arm_filter(s, set, 2, 0);
        op(num_clusters - 1, REQ_READ_SHARED, lines[0], request);
        for (int poll = 0; poll < 20 && !applied; poll++) x2_arm_applied(s, applied);
        if (!applied) fail($sformatf("slice %0d: the correctable flip was never applied", s));
        op(num_clusters - 1, REQ_READ_SHARED, lines[1], request);
        op(num_clusters - 1, REQ_READ_SHARED, lines[2], request);

        memory.inject[poisoned] = 4'b0010;
        golden.poison[poisoned] = 4'b0010;
        golden.touch(poisoned);
        op(0, REQ_READ_SHARED, poisoned, request);
        void'(clusters[0].load(poisoned));
        expect_csr_at(s, "IRQ_STATUS after a correctable error and a poisoned beat", REG_IRQ_STATUS, 32'h3, 32'h3);
        if (ctl.irq_ce !== 1'b1 || ctl.irq_ue !== 1'b1)
          fail($sformatf("slice %0d: irq_ce %b and irq_ue %b with IRQ_STATUS.CE and UE set", s, ctl.irq_ce,
                         ctl.irq_ue));
      end
      x2_expect_irq_or(0, "irq_ce", 0);
      x2_expect_irq_or(1, "irq_ue", NUM_SLICES - 1);
    endtask
