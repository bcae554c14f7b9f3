    // MEASUREMENT: SCRUB PASS AND LOOKUP SLOTS TAKEN BY THE WALKER
    // The first pass runs idle from the end of the initialization, the second under reads from every
    // cluster. A slot counts as taken when the walker writes or keeps a lookup out of F0 that could
    // otherwise have entered.
    task automatic test_scrub_rate();
      line_t           pools[MAX_CLUSTERS][$];
      longint unsigned start;

      start_up();
      eh_tb_walk_pkg::clear();
      eh_tb_walk_pkg::measuring = 1;
      start = eh_tb_walk_pkg::now;
      while (eh_tb_walk_pkg::pass_cycle.size() < 1 && eh_tb_walk_pkg::now < start + 60000)
        wait_cycles(100);
      eh_tb_walk_pkg::measuring = 0;
      report_scrub("idle", start);

      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 32 / num_clusters + 2;
        clusters[c].capacity = 4;
        for (int i = 0; i < 12000; i++) pools[c].push_back(random_line());
      end
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          fresh_reads(index, pools[index]);
        join_none
      end
      eh_tb_walk_pkg::clear();
      eh_tb_walk_pkg::measuring = 1;
      start = eh_tb_walk_pkg::pass_cycle.size() > 0 ? eh_tb_walk_pkg::pass_cycle[0] : eh_tb_walk_pkg::now;
      while (eh_tb_walk_pkg::pass_cycle.size() < 2 && eh_tb_walk_pkg::now < start + 60000)
        wait_cycles(100);
      eh_tb_walk_pkg::measuring = 0;
      stop = 1;
      wait fork;
      stop = 0;
      wait_quiet();
      report_scrub("under load", start);
      final_check();
    endtask

    task automatic report_scrub(string label, longint unsigned start);
      int              passes;
      longint unsigned length;
      real             share;
      passes = eh_tb_walk_pkg::pass_cycle.size();
      if (passes == 0 || eh_tb_walk_pkg::pass_cycle[passes-1] <= start) begin
        fail($sformatf("no scrub pass ended %s", label));
        return;
      end
      length = eh_tb_walk_pkg::pass_cycle[passes-1] - start;
      share  = eh_tb_walk_pkg::cycles == 0 ? 0.0 :
               100.0 * eh_tb_walk_pkg::taken / eh_tb_walk_pkg::cycles;
      $display("MEASURE scrub_pass %s: %0d cycles, %0d rows of every bank (requirement 40000 cycles)",
               label, length, eh_tb_walk_pkg::pass_rows[passes-1]);
      $display(
          "MEASURE scrub_slots %s: %0.2f %% (%0d of %0d cycles, %0d walk writes, %0d lookups held, %0d cycles with a lookup ready, requirement 3 %%)",
          label, share, eh_tb_walk_pkg::taken, eh_tb_walk_pkg::cycles, eh_tb_walk_pkg::walk_writes,
          eh_tb_walk_pkg::blocked, eh_tb_walk_pkg::offered);
      if (length > 40000) fail($sformatf("scrub pass %s took more than 40000 cycles", label));
      if (eh_tb_walk_pkg::pass_rows[passes-1] != ROWS) fail($sformatf("scrub pass %s did not read %0d rows", label, ROWS));
      if (share > 3.0) fail($sformatf("walker took more than 3 %% of lookup slots %s", label));
    endtask

    // SCRUB SLOTS WITH CORRECTABLE ERRORS
    // The eight-cluster read load runs for one pass on the lower half of the sets while a single-bit
    // flip is armed every +inject_gap cycles (64 by default), each in a set of its own in the upper
    // half. A read of a fresh line in the chosen set by the last cluster writes the set and takes the
    // flip. That cluster drops its clean lines without an Evict, so no lookup reads the set again and
    // the scrubber finds and corrects every flip. After a second, idle pass every flip must have been
    // counted exactly once in FILT_CE, and none as FILT_UE or PLRU.
    localparam int unsigned INIT_CYCLES = 1024;
    localparam int unsigned SCRUB_PERIOD = 36;  // reset value of SCRUB_PERIOD

    bit inject_stop;

    task automatic inject_stream(int unsigned gap, ref int unsigned armed, ref int unsigned applied);
      int unsigned set = 12'h815;
      int reader = num_clusters - 1;
      while (!inject_stop && armed < NUM_SETS / 2) begin
        int unsigned start = cycle;
        line_t kick = line_in_set(set, 12'h3A5);
        bit fell;
        csr_write(REG_INJ_FILT_TARGET, 32'(set) | 32'(armed % NUM_WAYS) << 12);
        csr_write(REG_INJ_FILT_BITS, 32'(armed % 30));
        csr_write(REG_INJ_CTRL, 32'd1);
        armed++;
        if (!clusters[reader].busy(kick) && clusters[reader].by_txn.num() < 32)
          void'(clusters[reader].start(REQ_READ_SHARED, kick));
        while (!fell && cycle - start < 4000) begin
          wait_cycles(8);
          arm_applied(fell);
        end
        if (!fell) begin
          fail($sformatf("filter injection into set 0x%03h was never applied", set));
          return;
        end
        applied++;
        while (cycle - start < gap) @(negedge ctl.clk);
        set = NUM_SETS / 2 + (set + 37) % (NUM_SETS / 2);
      end
    endtask

    task automatic test_scrub_corr();
      line_t           pools[MAX_CLUSTERS][$];
      longint unsigned start;
      int unsigned     gap, armed, applied;
      logic     [31:0] ce_count, ue_count, plru_count, passes;
      if (!$value$plusargs("inject_gap=%d", gap)) gap = 64;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 32 / num_clusters + 2;
        clusters[c].capacity = 4;
        for (int i = 0; i < 12000; i++) begin
          line_t line;
          do line = random_line(); while (line[SET_W-1]);
          pools[c].push_back(line);
        end
      end
      clusters[num_clusters-1].evict_shared = 0;
      start_up();
      clear_records();

      eh_tb_walk_pkg::clear();
      eh_tb_walk_pkg::measuring = 1;
      start = eh_tb_walk_pkg::now;
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          fresh_reads(index, pools[index]);
        join_none
      end
      fork
        inject_stream(gap, armed, applied);
      join_none
      while (eh_tb_walk_pkg::pass_cycle.size() < 1 && eh_tb_walk_pkg::now < start + 60000)
        wait_cycles(100);
      eh_tb_walk_pkg::measuring = 0;
      inject_stop = 1;
      stop = 1;
      wait fork;
      stop = 0;
      inject_stop = 0;
      csr_read(REG_FILT_CE_COUNT, ce_count);
      report_scrub("with correctable errors", start);
      $display("MEASURE scrub_corr: %0d single-bit flips applied, one every %0d cycles, %0d counted by the end of the pass, %0d walk writes in the pass",
               applied, gap, ce_count[15:0], eh_tb_walk_pkg::walk_writes);
      if (eh_tb_walk_pkg::walk_writes == 0) fail("the scrubber made no correction write");

      // every flip found once by the end of the next pass
      wait_quiet();
      while (eh_tb_walk_pkg::pass_cycle.size() < 2 && eh_tb_walk_pkg::now < start + 120000)
        wait_cycles(100);
      if (eh_tb_walk_pkg::pass_cycle.size() < 2) fail("the second scrub pass did not end");
      wait_cycles(16);
      csr_read(REG_FILT_CE_COUNT, ce_count);
      csr_read(REG_FILT_UE_COUNT, ue_count);
      csr_read(12'h120, plru_count);
      csr_read(REG_SCRUB_STATUS, passes);
      $display("MEASURE scrub_corr: FILT_CE counts %0d of %0d flips, FILT_UE %0d, PLRU %0d, SCRUB_STATUS.PASSES %0d",
               ce_count[15:0], applied, ue_count[15:0], plru_count[15:0], passes[15:0]);
      if (ce_count[15:0] != applied) fail($sformatf("FILT_CE counts %0d events for %0d flips", ce_count[15:0], applied));
      if (ue_count[15:0] != 0 || plru_count[15:0] != 0) fail("a single-bit flip was reported as another kind");
      if (passes[15:0] < 2) fail($sformatf("SCRUB_STATUS.PASSES reads %0d after two passes", passes[15:0]));
      final_check();
    endtask

    // SCRUB CATCH-UP AFTER A STARVE
    // Every cluster reads fresh lines of bank 0 only, with fast memory and twice the usual reads
    // outstanding, for 330 scrub periods, so that lookups keep bank 0 busy. The rows due
    // are counted on the grid from the end of the initialization and compared with the rows read.
    // Once the load stops, the lag must be gone within 1,000 cycles, and the pass must still end
    // within 40,000 cycles with every row read.
    function int unsigned rows_due();
      return eh_tb_walk_pkg::now < INIT_CYCLES ? 0 : (eh_tb_walk_pkg::now - INIT_CYCLES) / SCRUB_PERIOD;
    endfunction

    function int rows_behind();
      return int'(rows_due()) - int'(eh_tb_walk_pkg::row_count);
    endfunction

    task automatic test_scrub_starve();
      line_t           pools[MAX_CLUSTERS][$];
      longint unsigned start;
      int unsigned     requests, window;
      longint unsigned offered;
      int              behind, worst;
      logic     [31:0] passes;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 64 / num_clusters;
        clusters[c].capacity = 4;
        for (int i = 0; i < 6000; i++) begin
          line_t line;
          do line = random_line(); while (line[1:0] != 2'b00);
          pools[c].push_back(line);
        end
      end
      memory.read_latency = 8;
      start_up();
      eh_tb_walk_pkg::clear();
      eh_tb_walk_pkg::measuring = 1;
      start = eh_tb_walk_pkg::now;
      for (int c = 0; c < num_clusters; c++) requests -= clusters[c].completed;
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          fresh_reads(index, pools[index]);
        join_none
      end
      window = cycle;
      while (cycle - window < 330 * SCRUB_PERIOD) begin
        wait_cycles(SCRUB_PERIOD);
        behind = rows_behind();
        if (behind > worst) worst = behind;
      end
      stop = 1;
      behind = rows_behind();
      offered = eh_tb_walk_pkg::offered;
      for (int c = 0; c < num_clusters; c++) requests += clusters[c].completed;
      window = cycle - window;
      wait fork;
      stop = 0;
      $display("MEASURE scrub_starve: %0d bank-0 cluster requests completed in %0d cycles (%0.2f a cycle), a lookup ready in %0.1f %% of the cycles, rows behind the grid at most %0d, %0d at the release",
               requests, window, real'(requests) / window, 100.0 * offered / window, worst, behind);
      if (offered < window / 4) fail("lookups wanted bank 0 in less than a quarter of the cycles");
      wait_cycles(1000);
      behind = rows_behind();
      $display("MEASURE scrub_starve: %0d rows behind the grid 1000 cycles after the release", behind);
      if (behind > 2) fail($sformatf("the scrubber is still %0d rows behind 1000 cycles after the release", behind));
      while (eh_tb_walk_pkg::pass_cycle.size() < 1 && eh_tb_walk_pkg::now < start + 60000)
        wait_cycles(100);
      eh_tb_walk_pkg::measuring = 0;
      report_scrub("after a starve of bank 0", start);
      csr_read(REG_SCRUB_STATUS, passes);
      if (passes[15:0] != 1) fail($sformatf("SCRUB_STATUS.PASSES reads %0d after one pass", passes[15:0]));
      memory.read_latency = 24;
      final_check();
    endtask
