    // ONE-CYCLE RESETS
    // rst_n is low for one rising edge at points where the home holds history: a fence a few cycles
    // old, a sweep in progress, traffic in flight, the filter initialization and another reset two cycles
    // earlier. After each reset every register must read its reset value, nothing may be fenced, and every
    // cluster, the fenced one included, must be served. +reset_case=N runs one case alone.
    localparam int unsigned FENCE_GAPS[4] = '{4, 5, 17, 60};  // FENCE_FORCE access phase to reset
    localparam int unsigned SWEEP_LEAD = 3000;  // SWEEP_BUSY seen to reset, well inside a pass

    int unsigned short_resets;

    // REGISTER MAP RESET VALUES
    function automatic logic [31:0] reset_value(logic [11:0] address, int slice);
      if (address == X2_REG_ID) return 32'h4548_4E00;
      if (address == X2_REG_VERSION) return 32'h0000_0102;
      if (address == X2_REG_BUILD) return num_clusters == 4 ? 32'h0020_0604 : 32'h0020_0208;
      if (address == REG_SLICE_ID) return NUM_SLICES > 1 ? 32'h0000_0200 | 32'(slice) : 32'h0000_0100;
      if (address == REG_TIMEOUT) return 32'h0000_0400;
      if (address == REG_SCRUB_CTRL) return 32'h0000_0001;
      if (address == REG_SCRUB_PERIOD) return NUM_SLICES > 1 ? 32'h0000_0048 : 32'h0000_0024;
      if (address >= REG_CNT_SEL && address < REG_CNT_LO) return 32'h03FF_0000;
      return 32'h0;
    endfunction

    // Every address of the register summary. STATUS is left to the callers, because INIT_DONE depends on
    // the cycle of the read.
    function automatic void mapped_registers(ref logic [11:0] addresses[$]);
      logic [11:0] singles[] = '{X2_REG_ID, X2_REG_VERSION, X2_REG_BUILD, REG_SLICE_ID, X2_REG_CTRL, REG_IRQ_STATUS,
                                 REG_IRQ_ENABLE, REG_TIMEOUT, REG_SCRUB_CTRL, REG_SCRUB_PERIOD,
                                 REG_SCRUB_STATUS, REG_ERR_WAY_CLEAR, REG_ERR_WAY_STATUS, REG_FENCE_STATUS,
                                 REG_FENCE_FORCE, REG_READMIT, REG_ERR_CLEAR, REG_INJ_FILT_TARGET,
                                 REG_INJ_FILT_BITS, REG_INJ_LB_TARGET, REG_INJ_LB_BITS, REG_INJ_CTRL,
                                 REG_CNT_CTRL, REG_CNT_CLEAR, REG_CNT_OVERFLOW};
      addresses = {};
      foreach (singles[i]) addresses.push_back(singles[i]);
      for (logic [11:0] record = 12'h110; record <= 12'h158; record += 12'h4)
        if (record < 12'h138 || record >= 12'h140) addresses.push_back(record);
      for (logic [11:0] counter = REG_CNT_SEL; counter < REG_CNT_LO + 12'h40; counter += 12'h4)
        addresses.push_back(counter);
    endfunction

    // Values other than the reset values, so that a register the reset missed is seen.
    task automatic unsettle_registers(int round);
      for (int s = 0; s < NUM_SLICES; s++) begin
        csr_write_at(s, X2_REG_CTRL, 32'h5A5A_0000 | 32'(round));
        csr_write_at(s, REG_IRQ_ENABLE, 32'h7);
        csr_write_at(s, REG_TIMEOUT, 32'h0000_0800);
        csr_write_at(s, REG_SCRUB_CTRL, 32'h0);
        csr_write_at(s, REG_SCRUB_PERIOD, 32'h0000_0030);
        csr_write_at(s, REG_INJ_FILT_TARGET, 32'h0000_1123);
        csr_write_at(s, REG_INJ_FILT_BITS, 32'h0001_0305);
        csr_write_at(s, REG_INJ_LB_TARGET, 32'h0000_0105);
        csr_write_at(s, REG_INJ_LB_BITS, 32'h0001_0203);
        for (int n = 0; n < 8; n++) csr_write_at(s, REG_CNT_SEL + 12'(4 * n), 32'h0003_0000 | 32'(n));
        csr_write_at(s, REG_CNT_CTRL, 32'h0000_00FF);
      end
      expect_csr_at(0, "CTRL before the reset", X2_REG_CTRL, '1, 32'h5A5A_0000 | 32'(round));
      expect_csr_at(0, "TIMEOUT before the reset", REG_TIMEOUT, '1, 32'h0000_0800);
      expect_csr_at(0, "SCRUB_PERIOD before the reset", REG_SCRUB_PERIOD, '1, 32'h0000_0030);
      expect_csr_at(0, "CNT0_SEL before the reset", REG_CNT_SEL, '1, 32'h0003_0000);
    endtask

    task automatic expect_reset_values(string what);
      logic [11:0] addresses[$];
      mapped_registers(addresses);
      for (int s = 0; s < NUM_SLICES; s++) begin
        foreach (addresses[i])
          expect_csr_at(s, $sformatf("%s: reset value", what), addresses[i], '1, reset_value(addresses[i], s));
        expect_csr_at(s, $sformatf("%s: STATUS after the initialization", what), X2_REG_STATUS, '1, 32'h1);
      end
    endtask

    // RESET PULSE
    // Called at a falling edge. The models reset themselves on the low edge, and the golden memory takes
    // the memory image, because the home dropped every transaction. A hang ends with the reset too.
    task automatic pulse_reset();
      ctl.rst_n <= 1'b0;
      @(negedge ctl.clk);
      short_resets++;
      golden.reset_to(memory.image, memory.image_poison);
      golden.poison_bytes = memory.poison_bytes;
      golden.uncertain.delete();
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].hung       = 0;
        clusters[c].hang_at    = HANG_NONE;
        clusters[c].fence_seen = 0;
        clusters[c].lost_lines.delete();
        clusters[c].lost_beats.delete();
        clusters[c].maybe_lost.delete();
      end
    endtask

    // FIRST CYCLE AFTER THE RESET
    // Releases the reset and reads FENCE_STATUS of each slice from cycle 1.
    task automatic release_with_reads(string what);
      logic [31:0] value;
      int unsigned setup, waits;
      bit          unused_error;
      apb_lock.get(1);
      ctl.rst_n <= 1'b1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        x2_apb_now(s, REG_FENCE_STATUS, 0, '0, '0, value, unused_error, setup, waits);
        if (setup != 1 + 2 * s || waits != 0 || value !== 32'h0)
          fail($sformatf("%s: FENCE_STATUS of slice %0d with setup in cycle %0d took %0d wait states and read 0x%08h",
                         what, s, setup, waits, value));
      end
      apb_lock.put(1);
    endtask

    // Releases the reset with a read queued at every cluster and an AR at every port. Then waits for the
    // initialization and checks the registers, the queued requests and one request of every cluster.
    task automatic release_and_check(string what, int fenced);
      eh_tb_cl_req requests[$];
      eh_tb_io_txn reads[$];

      for (int c = 0; c < num_clusters; c++)
        requests.push_back(clusters[c].start(c % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line_at(c % NUM_SLICES)));
      for (int p = 0; p < num_io; p++) reads.push_back(masters[p].start_read(fresh_line_at(p % NUM_SLICES), p));
      release_with_reads(what);

      wait_init();
      wait fork;
      stop = 0;
      for (int s = 0; s < NUM_SLICES; s++)
        expect_csr_at(s, {what, ": FENCE_STATUS after the initialization"}, REG_FENCE_STATUS, '1, 32'h0);
      expect_reset_values(what);
      foreach (requests[i]) begin
        wait_done(requests[i], $sformatf("%s: request of cluster %0d queued at the release", what, i));
        if (requests[i].done) void'(clusters[i].load(requests[i].line));
      end
      foreach (reads[i]) wait_io(reads[i], $sformatf("%s: read of I/O port %0d queued at the release", what, i));
      serve_every_cluster(what, fenced);
      $display("%s: reset %0d served %0d clusters after it", what, short_resets, num_clusters);
    endtask

    // Each cluster takes a line unique and dirties it, the next cluster reads it through a forward, and a
    // port reads it. The cluster that was fenced goes first.
    task automatic serve_every_cluster(string what, int fenced);
      line_t pool[$];
      for (int i = 0; i < num_clusters; i++) begin
        int c = (fenced + i) % num_clusters;
        int reader = (c + 1) % num_clusters;
        line_t line = fresh_line_at(i % NUM_SLICES);
        eh_tb_cl_req request;
        op(c, REQ_READ_UNIQUE, line, request);
        if (!request.done) begin
          fail($sformatf("%s: cluster %0d was not served", what, c));
          continue;
        end
        void'(clusters[c].load(line));
        clusters[c].store(line, i % BEATS);
        op(reader, REQ_READ_SHARED, line, request);
        void'(clusters[reader].load(line));
        io_read(i % num_io, line);
        pool.push_back(line);
      end
      for (int i = 0; i < 8; i++) pool.push_back(fresh_line_at(i % NUM_SLICES));
      all_traffic(24, 8, pool, 30, 2);
      wait_quiet();
    endtask

    // CLUSTER STATE BEFORE A FENCE
    // The cluster to be fenced holds dirty unique lines, so the sweep has reclaims to run, and shares a
    // line with another cluster.
    task automatic load_cluster(int c);
      eh_tb_cl_req request;
      for (int i = 0; i < 4; i++) begin
        line_t line = fresh_line_at(i % NUM_SLICES);
        op(c, REQ_READ_UNIQUE, line, request);
        clusters[c].store(line, i % BEATS);
      end
      begin
        line_t line = fresh_line();
        op(c, REQ_READ_SHARED, line, request);
        op((c + 1) % num_clusters, REQ_READ_SHARED, line, request);
      end
      wait_quiet();
    endtask

    // Stops the cluster and fences it. Returns at the falling edge after the access phase.
    task automatic stop_and_fence(int c, output int unsigned access);
      clusters[c].hang_at = HANG_NOW;
      wait_cycles(4);
      csr_write(REG_FENCE_FORCE, 32'(1) << c);
      access = last_setup + reset_cycle + 1;
    endtask

    // CASES
    task automatic reset_after_fence(int round, int unsigned gap);
      string what = $sformatf("reset %0d cycles after a fence", gap);
      int c = round % num_clusters;
      int unsigned access;
      unsettle_registers(round);
      load_cluster(c);
      stop_and_fence(c, access);
      wait_cycles(gap - 1);
      if (cycle != access + gap - 1) fail($sformatf("%s: FENCE_FORCE access phase misplaced", what));
      $display("%s: cluster %0d, FENCE_FORCE access phase in cycle %0d, rst_n low in cycle %0d", what, c, access,
               cycle + 1);
      pulse_reset();
      release_and_check(what, c);
    endtask

    task automatic reset_in_sweep(int round);
      string what = "reset during a sweep";
      int c = round % num_clusters;
      int unsigned access, seen;
      logic [31:0] status;
      unsettle_registers(round);
      load_cluster(c);
      stop_and_fence(c, access);
      wait_fenced(c, 200, seen);
      wait_csr("sweep running", REG_FENCE_STATUS, 32'h100, 32'h100, 200);
      wait_cycles(SWEEP_LEAD);
      for (int s = 0; s < NUM_SLICES; s++) begin
        csr_read_at(s, REG_FENCE_STATUS, status);
        if (!status[8] || status[16 + c])
          fail($sformatf("%s: FENCE_STATUS of slice %0d reads 0x%08h, the sweep should still run", what, s, status));
      end
      $display("%s: cluster %0d fenced in cycle %0d, rst_n low in cycle %0d", what, c, access, cycle + 1);
      pulse_reset();
      release_and_check(what, c);
    endtask

    task automatic reset_in_traffic(int round);
      string what = "reset in mid-traffic";
      line_t pool[$];
      unsettle_registers(round);
      for (int i = 0; i < 12; i++) pool.push_back(fresh_line_at(i % NUM_SLICES));
      for (int tag = 1; tag <= 10; tag++) pool.push_back(line_in_slice_set(tag % NUM_SLICES, 12'h2A5, tag));
      fork
        all_traffic(100000, 100000, pool, 30, 2);
      join_none
      wait_cycles(1500 + urand_range(0, 63));
      stop = 1;
      $display("%s: rst_n low in cycle %0d", what, cycle + 1);
      pulse_reset();
      release_and_check(what, round % num_clusters);
    endtask

    task automatic reset_in_init(int round);
      string what = "reset during the initialization";
      unsettle_registers(round);
      pulse_reset();

      // requests queued for the first initialization, which the second reset discards
      for (int c = 0; c < num_clusters; c++) void'(clusters[c].start(REQ_READ_SHARED, fresh_line_at(c % NUM_SLICES)));
      for (int p = 0; p < num_io; p++) void'(masters[p].start_read(fresh_line_at(p % NUM_SLICES), p));
      release_with_reads(what);
      wait_cycles(ROWS / 2 - 2 * NUM_SLICES);
      if (ctl.init_done) fail($sformatf("%s: the home accepted before its initialization ended", what));
      $display("%s: rst_n low in cycle %0d, %0d cycles after the last", what, cycle + 1, cycle + 1 - reset_cycle);
      pulse_reset();
      release_and_check(what, round % num_clusters);
    endtask

    task automatic reset_twice(int round);
      string what = "resets two cycles apart";
      int c = round % num_clusters;
      int unsigned access;
      unsettle_registers(round);
      load_cluster(c);
      stop_and_fence(c, access);
      wait_cycles(8);
      $display("%s: cluster %0d fenced in cycle %0d, rst_n low in cycles %0d and %0d", what, c, access, cycle + 1,
               cycle + 3);
      pulse_reset();
      ctl.rst_n <= 1'b1;
      @(negedge ctl.clk);
      pulse_reset();
      release_and_check(what, c);
    endtask

    task automatic test_reset_short();
      int only;
      int round = 0;
      if (!$value$plusargs("reset_case=%d", only)) only = -1;
      start_up();
      foreach (FENCE_GAPS[i]) begin
        if (only < 0 || only == i) reset_after_fence(round, FENCE_GAPS[i]);
        round++;
      end
      if (only < 0 || only == 4) reset_in_sweep(round++);
      if (only < 0 || only == 5) reset_in_traffic(round++);
      if (only < 0 || only == 6) reset_in_init(round++);
      if (only < 0 || only == 7) reset_twice(round++);
      if (short_resets == 0) fail($sformatf("no reset case numbered %0d", only));
      final_check();
    endtask
