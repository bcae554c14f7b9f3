    // SCRUB GRID
    // The last row of a pass falls due ROWS periods after the same row of the pass before, and a read
    // set up 8 cycles after that is the first to show the pass. The two-slice period resets to twice the
    // one-slice value, so that a slice's pass of half the rows takes as long as a one-slice pass.
    localparam int unsigned INIT_CYCLES = ROWS;
    localparam int unsigned SCRUB_PERIOD = NUM_SLICES > 1 ? 72 : 36;  // reset value of SCRUB_PERIOD
    localparam int unsigned PASS_CYCLES = ROWS * SCRUB_PERIOD;
    localparam int unsigned FIRST_PASSES_READ = INIT_CYCLES + PASS_CYCLES + 8;

    // MEASUREMENT: SCRUB PASS AND LOOKUP SLOTS TAKEN BY THE WALKER
    // Two passes run idle from the end of the initialization, the third under reads from every
    // cluster. A pass is timed from the end of the pass before, by the probe's pass pulses and by the
    // first SCRUB_STATUS read that shows the new count. A slot counts as taken when the walker writes
    // or keeps a lookup out of F0 that could otherwise have entered.
    int walk_slice;  // slice whose walker figures the scrub tests read

    task automatic test_scrub_rate();
      line_t           pools[MAX_CLUSTERS][$];
      int unsigned     prior, seen;
      int unsigned     edge_reads[4] = '{FIRST_PASSES_READ - 1, FIRST_PASSES_READ + 1,
                                         FIRST_PASSES_READ + PASS_CYCLES - 2, FIRST_PASSES_READ + PASS_CYCLES};
      int unsigned     edge_values[4];
      longint unsigned spacing;

      start_up();
      eh_tb_walk_pkg::clear();
      eh_tb_walk_pkg::measuring = 1;

      // Idle passes, read on both sides of each PASSES increment. Reads are two cycles apart at best,
      // so the first increment is bracketed from one side and the second from the other, and the
      // exact pass spacing ties the two together.
      foreach (edge_reads[i]) passes_at(edge_reads[i], edge_values[i]);
      eh_tb_walk_pkg::measuring = 0;
      $display("MEASURE scrub_passes idle: PASSES reads %0d, %0d, %0d, %0d in reads set up in cycles %0d, %0d, %0d, %0d (expected 0, 1, 1, 2)",
               edge_values[0], edge_values[1], edge_values[2], edge_values[3], edge_reads[0],
               edge_reads[1], edge_reads[2], edge_reads[3]);
      foreach (edge_reads[i])
        if (edge_values[i] != (i + 1) / 2)
          fail($sformatf("SCRUB_STATUS.PASSES reads %0d in a read set up in cycle %0d, expected %0d",
                         edge_values[i], edge_reads[i], (i + 1) / 2));
      for (walk_slice = 0; walk_slice < NUM_SLICES; walk_slice++) begin
        if (eh_tb_walk_pkg::pass_cycle[walk_slice].size() != 2) begin
          fail($sformatf("%0d scrub pass pulses in the first two idle passes of slice %0d",
                         eh_tb_walk_pkg::pass_cycle[walk_slice].size(), walk_slice));
          final_check();
          return;
        end
        spacing = eh_tb_walk_pkg::pass_cycle[walk_slice][1] - eh_tb_walk_pkg::pass_cycle[walk_slice][0];
        report_scrub(slice_label("idle"), spacing, 1);
      end

      // The register edges above are read in slice 0. Every other slice must count the same passes.
      for (int slice = 1; slice < NUM_SLICES; slice++) begin
        logic [31:0] value;
        csr_read_at(slice, REG_SCRUB_STATUS, value);
        if (value[15:0] != 2)
          fail($sformatf("SCRUB_STATUS.PASSES of slice %0d reads %0d after two idle passes", slice, value[15:0]));
      end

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
      passes_edge(3, FIRST_PASSES_READ + 2 * PASS_CYCLES - 1000, 6000, prior, seen);
      while (!every_slice_passed(3) && eh_tb_walk_pkg::now < FIRST_PASSES_READ + 2 * PASS_CYCLES + 8000)
        wait_cycles(100);
      eh_tb_walk_pkg::measuring = 0;
      stop = 1;
      wait fork;
      stop = 0;
      wait_quiet();
      if (seen != 0) begin
        $display("MEASURE scrub_passes under load: PASSES 3 first read in cycle %0d, last read of 2 in cycle %0d, %0d cycles after the PASSES 2 read (requirement 40000)",
                 seen, prior, seen - (FIRST_PASSES_READ + PASS_CYCLES));
        if (seen - (FIRST_PASSES_READ + PASS_CYCLES) > 40000)
          fail("PASSES took more than 40000 cycles to count the pass under load");
      end
      for (walk_slice = 0; walk_slice < NUM_SLICES; walk_slice++)
        if (eh_tb_walk_pkg::pass_cycle[walk_slice].size() < 3)
          fail($sformatf("no scrub pass of slice %0d ended under load", walk_slice));
        else
          report_scrub(slice_label("under load"),
                       eh_tb_walk_pkg::pass_cycle[walk_slice][2] - eh_tb_walk_pkg::pass_cycle[walk_slice][1], 0);
      walk_slice = 0;
      final_check();
    endtask

    function bit every_slice_passed(int unsigned count);
      for (int slice = 0; slice < NUM_SLICES; slice++)
        if (eh_tb_walk_pkg::pass_cycle[slice].size() < count) return 0;
      return 1;
    endfunction

    // The one-slice builds keep their labels.
    function string slice_label(string label);
      return label_at(label, walk_slice);
    endfunction

    function string label_at(string label, int slice);
      return NUM_SLICES > 1 ? $sformatf("%s, slice %0d", label, slice) : label;
    endfunction

    // Rows and slot share of the last pass the probe saw, and the pass length the caller measured.
    // Only an idle pass has to match the grid exactly.
    task automatic report_scrub(string label, longint unsigned length, bit exact);
      int  passes;
      real share;
      passes = eh_tb_walk_pkg::pass_cycle[walk_slice].size();
      if (passes == 0) begin
        fail($sformatf("no scrub pass ended %s", label));
        return;
      end
      share = eh_tb_walk_pkg::cycles[walk_slice] == 0 ? 0.0 :
              100.0 * eh_tb_walk_pkg::taken[walk_slice] / eh_tb_walk_pkg::cycles[walk_slice];
      $display("MEASURE scrub_pass %s: %0d cycles, %0d rows of every bank (%s)", label, length,
               eh_tb_walk_pkg::pass_rows[walk_slice][passes-1],
               exact ? $sformatf("specification %0d exactly", PASS_CYCLES) : "requirement 40000 cycles");
      $display(
          "MEASURE scrub_slots %s: %0.2f %% (%0d of %0d cycles, %0d walk writes, %0d lookups held, %0d cycles with a lookup ready, requirement 3 %%)",
          label, share, eh_tb_walk_pkg::taken[walk_slice], eh_tb_walk_pkg::cycles[walk_slice], eh_tb_walk_pkg::walk_writes[walk_slice],
          eh_tb_walk_pkg::blocked[walk_slice], eh_tb_walk_pkg::offered[walk_slice]);
      if (exact && length != PASS_CYCLES)
        fail($sformatf("idle scrub pass %s took %0d cycles, not %0d", label, length, PASS_CYCLES));
      if (length > 40000) fail($sformatf("scrub pass %s took more than 40000 cycles", label));
      if (eh_tb_walk_pkg::pass_rows[walk_slice][passes-1] != ROWS) fail($sformatf("scrub pass %s did not read %0d rows", label, ROWS));
      if (share > 3.0) fail($sformatf("walker took more than 3 %% of lookup slots %s", label));
    endtask

    // SCRUB_STATUS ON THE GRID
    // Cycles here count from reset as the specification does, the first cycle with rst_n high being 1.
    // One read of SCRUB_STATUS set up in the given cycle. Called on a falling edge, so that a read can
    // follow the one before without an idle cycle.
    task automatic passes_at(int unsigned setup, output int unsigned passes);
      logic [31:0] value;
      bit          error;
      int unsigned setup_cycle;
      passes = '1;
      while (cycle + 1 - reset_cycle < setup) @(negedge ctl.clk);
      if (cycle + 1 - reset_cycle > setup) begin
        fail($sformatf("SCRUB_STATUS read for cycle %0d could only be set up in cycle %0d", setup,
                       cycle + 1 - reset_cycle));
        return;
      end
      apb_lock.get(1);
      apb_read(REG_SCRUB_STATUS, value, error, setup_cycle);
      apb_lock.put(1);
      if (error || setup_cycle - reset_cycle != setup)
        fail($sformatf("SCRUB_STATUS read meant for cycle %0d was set up in cycle %0d", setup,
                       setup_cycle - reset_cycle));
      else passes = value[15:0];
    endtask

    // Reads of SCRUB_STATUS from cycle `from` until PASSES reaches `count`. Returns the setup cycles
    // of the last read below the count and of the first at it.
    task automatic passes_edge(int unsigned count, int unsigned from, int unsigned limit,
                               output int unsigned prior, output int unsigned seen);
      logic [31:0] value;
      prior  = 0;
      seen   = 0;
      while (cycle - reset_cycle < from) @(negedge ctl.clk);
      while (cycle - reset_cycle < from + limit) begin
        csr_read(REG_SCRUB_STATUS, value);
        if (value[15:0] >= count) begin
          seen = last_setup;
          return;
        end
        prior = last_setup;
      end
      fail($sformatf("SCRUB_STATUS.PASSES did not reach %0d by cycle %0d", count, from + limit));
    endtask

    // The same reads in every slice from `first` on, in turn, until each of them shows the count. The
    // slices below `first` are not read and return 0. One slice is read exactly as passes_edge reads it.
    // A pass never ends ahead of its grid, so a count already reached at the first read fails.
    task automatic passes_edges(int first, int unsigned count, int unsigned from, int unsigned limit,
                                output int unsigned prior[NUM_SLICES], output int unsigned seen[NUM_SLICES]);
      logic [31:0] value;
      bit          done;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        prior[slice] = 0;
        seen[slice]  = 0;
      end
      while (cycle - reset_cycle < from) @(negedge ctl.clk);
      while (cycle - reset_cycle < from + limit) begin
        done = 1;
        for (int slice = first; slice < NUM_SLICES; slice++)
          if (seen[slice] == 0) begin
            csr_read_at(slice, REG_SCRUB_STATUS, value);
            if (value[15:0] >= count) begin
              seen[slice] = last_setup;
              if (prior[slice] == 0)
                fail($sformatf("SCRUB_STATUS.PASSES of slice %0d already reads %0d in cycle %0d, before its grid allows",
                               slice, value[15:0], last_setup));
            end else begin
              prior[slice] = last_setup;
              done = 0;
            end
          end
        if (done) return;
      end
      for (int slice = first; slice < NUM_SLICES; slice++)
        if (seen[slice] == 0)
          fail($sformatf("SCRUB_STATUS.PASSES of slice %0d did not reach %0d by cycle %0d", slice, count,
                         from + limit));
    endtask

    // SCRUB SLOTS WITH CORRECTABLE ERRORS
    // The eight-cluster read load runs for one pass on the lower half of the sets while a single-bit
    // flip is armed every +inject_gap cycles (64 by default), each in a set of its own in the upper
    // half. A read of a fresh line in the chosen set by the last cluster writes the set and takes the
    // flip. That cluster drops its clean lines without an Evict, so no lookup reads the set again and
    // the scrubber finds and corrects every flip. After a second, idle pass every flip must have been
    // counted exactly once in FILT_CE, and none as FILT_UE or PLRU.
    // On two slices every slice has a stream of its own, armed through its own registers, and the read
    // load takes its lines from both slices in turn.
    bit          inject_stop;
    int unsigned inject_armed  [NUM_SLICES];
    int unsigned inject_applied[NUM_SLICES];

    // Tag 0x3A5 of the set, or 0x3A4 where the hash puts 0x3A5 in the other slice. The low tag bit is
    // address bit 17 on two slices, so it flips the slice.
    function line_t kick_line(int slice, int unsigned set);
      line_t line = line_in_set(set, 'h3A5);
      if (slice_of_line(line) != slice) line = line_in_set(set, 'h3A4);
      return line;
    endfunction

    task automatic inject_stream(int slice, int unsigned gap);
      int unsigned set = NUM_SETS / 2 + 'h15;
      int reader = num_clusters - 1;
      while (!inject_stop && inject_armed[slice] < NUM_SETS / 2) begin
        int unsigned start = cycle;
        line_t kick = kick_line(slice, set);
        logic [31:0] value;
        bit fell;
        csr_write_at(slice, REG_INJ_FILT_TARGET, 32'(set) | 32'(inject_armed[slice] % NUM_WAYS) << 12);
        csr_write_at(slice, REG_INJ_FILT_BITS, 32'(inject_armed[slice] % 30));
        csr_write_at(slice, REG_INJ_CTRL, 32'd1);
        inject_armed[slice]++;
        if (!clusters[reader].busy(kick) && clusters[reader].by_txn.num() < 32)
          void'(clusters[reader].start(REQ_READ_SHARED, kick));
        while (!fell && cycle - start < 4000) begin
          wait_cycles(8);
          csr_read_at(slice, REG_INJ_CTRL, value);
          fell = !value[0];
        end
        if (!fell) begin
          fail($sformatf("filter injection into set 0x%03h of slice %0d was never applied", set, slice));
          return;
        end
        inject_applied[slice]++;
        while (cycle - start < gap) @(negedge ctl.clk);
        set = NUM_SETS / 2 + (set + 37) % (NUM_SETS / 2);
      end
    endtask

    task automatic test_scrub_corr();
      line_t           pools[MAX_CLUSTERS][$];
      longint unsigned start;
      int unsigned     gap;
      int unsigned     prior[NUM_SLICES], seen[NUM_SLICES];
      logic     [31:0] ce_count, ue_count, plru_count, passes;
      if (!$value$plusargs("inject_gap=%d", gap)) gap = 64;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 32 / num_clusters + 2;
        clusters[c].capacity = 4;
        for (int i = 0; i < 12000; i++) begin
          line_t line;
          do line = random_line(); while (line[SET_W-1] || slice_of_line(line) != i % NUM_SLICES);
          pools[c].push_back(line);
        end
      end
      clusters[num_clusters-1].evict_shared = 0;
      start_up();
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        csr_write_at(slice, REG_ERR_CLEAR, 32'hFFFF_FFFF);
        csr_write_at(slice, REG_IRQ_STATUS, 32'h7);
        inject_armed[slice]   = 0;
        inject_applied[slice] = 0;
      end

      // LOAD AND FLIPS
      eh_tb_walk_pkg::clear();
      eh_tb_walk_pkg::measuring = 1;
      start = eh_tb_walk_pkg::now;
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          fresh_reads(index, pools[index]);
        join_none
      end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        automatic int index = slice;
        fork
          inject_stream(index, gap);
        join_none
      end
      fork
        passes_edges(0, 1, FIRST_PASSES_READ - 2000, 8000, prior, seen);
      join_none
      while (!every_slice_passed(1) && eh_tb_walk_pkg::now < start + 60000) wait_cycles(100);
      eh_tb_walk_pkg::measuring = 0;
      inject_stop = 1;
      stop = 1;
      wait fork;
      stop = 0;
      inject_stop = 0;
      for (walk_slice = 0; walk_slice < NUM_SLICES; walk_slice++) begin
        csr_read_at(walk_slice, REG_FILT_CE_COUNT, ce_count);
        $display("MEASURE scrub_passes %s: PASSES 1 first read in cycle %0d, last read of 0 in cycle %0d (idle grid %0d)",
                 slice_label("with correctable errors"), seen[walk_slice], prior[walk_slice], FIRST_PASSES_READ);
        report_scrub(slice_label("with correctable errors"), seen[walk_slice] - (INIT_CYCLES + 8), 0);
        $display("MEASURE %s: %0d single-bit flips applied, one every %0d cycles, %0d counted by the end of the pass, %0d walk writes in the pass",
                 slice_label("scrub_corr"), inject_applied[walk_slice], gap, ce_count[15:0],
                 eh_tb_walk_pkg::walk_writes[walk_slice]);
        if (eh_tb_walk_pkg::walk_writes[walk_slice] == 0)
          fail($sformatf("the scrubber of slice %0d made no correction write", walk_slice));
      end
      walk_slice = 0;

      // every flip found once by the end of the next pass
      wait_quiet();
      while (!every_slice_passed(2) && eh_tb_walk_pkg::now < start + 120000) wait_cycles(100);
      for (walk_slice = 0; walk_slice < NUM_SLICES; walk_slice++)
        if (eh_tb_walk_pkg::pass_cycle[walk_slice].size() < 2)
          fail($sformatf("the second scrub pass of slice %0d did not end", walk_slice));
        else begin
          longint unsigned length = eh_tb_walk_pkg::pass_cycle[walk_slice][1] - eh_tb_walk_pkg::pass_cycle[walk_slice][0];
          $display("MEASURE scrub_pass %s: %0d cycles from the end of the first pass (requirement 40000 cycles)",
                   slice_label("after correctable errors"), length);
          if (length > 40000) fail($sformatf("the second scrub pass of slice %0d took more than 40000 cycles", walk_slice));
        end
      walk_slice = 0;
      wait_cycles(16);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        csr_read_at(slice, REG_FILT_CE_COUNT, ce_count);
        csr_read_at(slice, REG_FILT_UE_COUNT, ue_count);
        csr_read_at(slice, 12'h120, plru_count);
        csr_read_at(slice, REG_SCRUB_STATUS, passes);
        $display("MEASURE %s: FILT_CE counts %0d of %0d flips, FILT_UE %0d, PLRU %0d, SCRUB_STATUS.PASSES %0d",
                 label_at("scrub_corr", slice), ce_count[15:0], inject_applied[slice], ue_count[15:0],
                 plru_count[15:0], passes[15:0]);
        if (ce_count[15:0] != inject_applied[slice])
          fail($sformatf("FILT_CE of slice %0d counts %0d events for %0d flips", slice, ce_count[15:0],
                         inject_applied[slice]));
        if (ue_count[15:0] != 0 || plru_count[15:0] != 0)
          fail($sformatf("a single-bit flip in slice %0d was reported as another kind", slice));
        if (passes[15:0] < 2)
          fail($sformatf("SCRUB_STATUS.PASSES of slice %0d reads %0d after two passes", slice, passes[15:0]));
      end
      final_check();
    endtask

    // SCRUB CATCH-UP AFTER A STARVE
    // Every cluster reads fresh lines of bank 0 only, with fast memory and twice the usual reads
    // outstanding, for 330 scrub periods, so that lookups keep bank 0 busy. The rows due
    // are counted on the grid from the end of the initialization and compared with the rows read.
    // Once the load stops, the lag must be gone within 1,000 cycles, and the pass must still end
    // within 40,000 cycles with every row read.
    // On two slices the slices are starved one after the other, slice s in its pass s + 1. Both share
    // the memory port, whose R channel bounds the misses, so a load split between them would give
    // each bank 0 only half the lookups of the one-slice run. The idle slice s + 1 ends its pass s + 1
    // with slice s, so both PASSES edges are read together, and the starved pass of slice s + 1 is
    // timed from its own edge.
    function int unsigned rows_due();
      return eh_tb_walk_pkg::now < INIT_CYCLES ? 0 : (eh_tb_walk_pkg::now - INIT_CYCLES) / SCRUB_PERIOD;
    endfunction

    function int rows_behind();
      return int'(rows_due()) - int'(rows_read());
    endfunction

    task automatic test_scrub_starve();
      line_t       pools[NUM_SLICES][MAX_CLUSTERS][$];
      int unsigned reference[NUM_SLICES];  // setup cycle of the read that first showed the pass before
      int unsigned prior[NUM_SLICES], seen[NUM_SLICES];
      for (int slice = 0; slice < NUM_SLICES; slice++)
        for (int c = 0; c < num_clusters; c++) begin
          clusters[c].max_outstanding = 64 / num_clusters;
          clusters[c].capacity = 4;
          for (int i = 0; i < 6000; i++) begin
            line_t line;
            do line = random_line(); while (line[1:0] != 2'b00 || slice_of_line(line) != slice);
            pools[slice][c].push_back(line);
          end
        end
      memory.read_latency = 8;
      start_up();
      reference[0] = INIT_CYCLES + 8;

      for (walk_slice = 0; walk_slice < NUM_SLICES; walk_slice++) begin
        longint unsigned start;
        int unsigned     requests, window;
        longint unsigned offered;
        int              behind, worst;
        logic     [31:0] passes;

        // LOAD
        while (eh_tb_walk_pkg::pass_cycle[walk_slice].size() < walk_slice) @(negedge ctl.clk);
        eh_tb_walk_pkg::clear();
        eh_tb_walk_pkg::measuring = 1;
        start    = eh_tb_walk_pkg::now;
        requests = 0;
        worst    = 0;
        for (int c = 0; c < num_clusters; c++) requests -= clusters[c].completed;
        for (int c = 0; c < num_clusters; c++) begin
          automatic int index = c;
          automatic int slice = walk_slice;
          fork
            fresh_reads(index, pools[slice][index]);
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
        offered = eh_tb_walk_pkg::offered[walk_slice];
        for (int c = 0; c < num_clusters; c++) requests += clusters[c].completed;
        window = cycle - window;
        wait fork;
        stop = 0;
        $display("MEASURE %s: %0d bank-0 cluster requests completed in %0d cycles (%0.2f a cycle), a lookup ready in %0.1f %% of the cycles, rows behind the grid at most %0d, %0d at the release",
                 slice_label("scrub_starve"), requests, window, real'(requests) / window, 100.0 * offered / window,
                 worst, behind);
        if (offered < window / 4)
          fail($sformatf("lookups wanted bank 0 of slice %0d in less than a quarter of the cycles", walk_slice));

        // RELEASE
        wait_cycles(1000);
        behind = rows_behind();
        $display("MEASURE %s: %0d rows behind the grid 1000 cycles after the release", slice_label("scrub_starve"),
                 behind);
        if (behind > 2)
          fail($sformatf("the scrubber of slice %0d is still %0d rows behind 1000 cycles after the release",
                         walk_slice, behind));
        passes_edges(walk_slice, walk_slice + 1, FIRST_PASSES_READ + walk_slice * PASS_CYCLES - 2000, 8000, prior,
                     seen);
        for (int next = walk_slice + 1; next < NUM_SLICES; next++) reference[next] = seen[next];
        while (eh_tb_walk_pkg::pass_cycle[walk_slice].size() < walk_slice + 1 && eh_tb_walk_pkg::now < start + 60000)
          wait_cycles(100);
        eh_tb_walk_pkg::measuring = 0;
        $display("MEASURE scrub_passes %s: PASSES %0d first read in cycle %0d, last read of %0d in cycle %0d (idle grid %0d)",
                 slice_label("after a starve of bank 0"), walk_slice + 1, seen[walk_slice], walk_slice,
                 prior[walk_slice], FIRST_PASSES_READ + walk_slice * PASS_CYCLES);
        report_scrub(slice_label("after a starve of bank 0"), seen[walk_slice] - reference[walk_slice], 0);
        csr_read_at(walk_slice, REG_SCRUB_STATUS, passes);
        if (passes[15:0] != walk_slice + 1)
          fail($sformatf("SCRUB_STATUS.PASSES of slice %0d reads %0d after %0d passes", walk_slice, passes[15:0],
                         walk_slice + 1));
      end
      walk_slice = 0;
      memory.read_latency = 24;
      final_check();
    endtask

    // STARVE OVER A WHOLE PASS
    // The scrub_starve load on bank 0 of slice 0 starts as the initialization ends and lasts a pass and a
    // quarter, so the first pass runs starved from its first row to its last. Both passes that the load
    // touches must end within 40,000 cycles with every row read, and the walker may take at most 3 % of
    // the lookup slots while the load lasts.
    localparam int unsigned STARVE_PASS_PERIODS = ROWS + ROWS / 4;

    task automatic test_scrub_starve_pass();
      line_t           pools[MAX_CLUSTERS][$];
      longint unsigned start, release_at, offered;
      int unsigned     requests;
      int              behind, worst;
      real             share;

      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 64 / num_clusters;
        clusters[c].capacity = 4;
        for (int i = 0; i < 6000; i++) begin
          line_t line;
          do line = random_line(); while (line[1:0] != 2'b00 || slice_of_line(line) != 0);
          pools[c].push_back(line);
        end
      end
      memory.read_latency = 8;
      start_up();
      walk_slice = 0;

      // LOAD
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
      while (eh_tb_walk_pkg::now - start < STARVE_PASS_PERIODS * SCRUB_PERIOD) begin
        wait_cycles(SCRUB_PERIOD);
        behind = rows_behind();
        if (behind > worst) worst = behind;
      end
      stop = 1;
      eh_tb_walk_pkg::measuring = 0;
      release_at = eh_tb_walk_pkg::now;
      offered = eh_tb_walk_pkg::offered[0];
      for (int c = 0; c < num_clusters; c++) requests += clusters[c].completed;
      wait fork;
      stop = 0;
      share = 100.0 * eh_tb_walk_pkg::taken[0] / eh_tb_walk_pkg::cycles[0];
      $display("MEASURE %s: %0d bank-0 cluster requests in %0d cycles from cycle %0d, a lookup ready in %0.1f %% of the cycles, rows behind the grid at most %0d",
               slice_label("scrub_starve_pass"), requests, release_at - start, start,
               100.0 * offered / eh_tb_walk_pkg::cycles[0], worst);
      $display("MEASURE %s: %0.2f %% of lookup slots taken by the walker during the load (%0d of %0d cycles, %0d walk writes, %0d lookups held, requirement 3 %%)",
               slice_label("scrub_starve_pass"), share, eh_tb_walk_pkg::taken[0], eh_tb_walk_pkg::cycles[0],
               eh_tb_walk_pkg::walk_writes[0], eh_tb_walk_pkg::blocked[0]);
      if (offered < eh_tb_walk_pkg::cycles[0] / 4)
        fail("lookups wanted bank 0 in less than a quarter of the cycles");
      if (share > 3.0) fail("the walker took more than 3 % of the lookup slots during a starve of a whole pass");

      // PASSES
      while (eh_tb_walk_pkg::pass_cycle[0].size() < 2 && eh_tb_walk_pkg::now < INIT_CYCLES + 2 * 40000)
        wait_cycles(100);
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned from = pass == 0 ? INIT_CYCLES : eh_tb_walk_pkg::pass_cycle[0][0];
        if (eh_tb_walk_pkg::pass_cycle[0].size() <= pass) begin
          fail($sformatf("scrub pass %0d of a starve over a whole pass did not end", pass + 1));
          continue;
        end
        $display("MEASURE %s: pass %0d took %0d cycles and read %0d rows of every bank (requirement 40000 cycles)",
                 slice_label("scrub_starve_pass"), pass + 1, eh_tb_walk_pkg::pass_cycle[0][pass] - from,
                 eh_tb_walk_pkg::pass_rows[0][pass]);
        if (eh_tb_walk_pkg::pass_cycle[0][pass] - from > 40000)
          fail($sformatf("scrub pass %0d took more than 40000 cycles under a starve over a whole pass", pass + 1));
        if (eh_tb_walk_pkg::pass_rows[0][pass] != ROWS)
          fail($sformatf("scrub pass %0d read %0d rows of every bank, not %0d", pass + 1,
                         eh_tb_walk_pkg::pass_rows[0][pass], ROWS));
      end
      memory.read_latency = 24;
      final_check();
    endtask

    // SCRUB CATCH-UP AT THE SHORTEST PERIOD
    // SCRUB_PERIOD is written to 8 after the initialization, and every agent then works on lines of
    // bank 0 only: half the clusters read fresh lines, the other half and the I/O ports read and
    // write a small shared pool, so that same-line chains add their re-issues to the misses. The
    // rows due are counted on the grid, whose interval changes at the first row due after the write.
    // On two slices the whole sequence runs on slice 0 and then on slice 1, for the reason given
    // for the starve. Only the slice under test has the short period.
    localparam int unsigned CATCHUP_PERIOD = 8;
    localparam int unsigned CATCHUP_LOAD = 30000;  // cycles

    longint unsigned catchup_switch;  // first row due at the new period

    function longint unsigned catchup_due();
      if (eh_tb_walk_pkg::now < INIT_CYCLES) return 0;
      if (eh_tb_walk_pkg::now < catchup_switch) return (eh_tb_walk_pkg::now - INIT_CYCLES) / SCRUB_PERIOD;
      return (catchup_switch - INIT_CYCLES) / SCRUB_PERIOD + 1 +
             (eh_tb_walk_pkg::now - catchup_switch) / CATCHUP_PERIOD;
    endfunction

    // rows behind the grid, and the most seen
    task automatic catchup_sample(int unsigned cycles, inout longint signed behind, inout longint signed worst);
      repeat (cycles) begin
        @(negedge ctl.clk);
        behind = longint'(catchup_due()) - longint'(rows_read());
        if (behind > worst) worst = behind;
      end
    endtask

    // rows of the slice under test read since reset
    function longint unsigned rows_read();
      longint unsigned rows = eh_tb_walk_pkg::row_count[walk_slice];
      for (int i = 0; i < eh_tb_walk_pkg::pass_rows[walk_slice].size(); i++) rows += eh_tb_walk_pkg::pass_rows[walk_slice][i];
      return rows;
    endfunction

    task automatic shared_pool_reads(int c, line_t pool[$]);
      while (!stop) begin
        line_t line = pool[urand_range(0, pool.size() - 1)];
        while (clusters[c].outstanding() >= clusters[c].max_outstanding && !stop) @(negedge ctl.clk);
        if (stop) break;
        if (clusters[c].held_lines() >= clusters[c].capacity) void'(make_room(c));
        if (!clusters[c].busy(line) && clusters[c].state_of(line) == CST_I)
          void'(clusters[c].start(REQ_READ_SHARED, line));
        @(negedge ctl.clk);
      end
    endtask

    task automatic test_scrub_catchup();
      line_t fresh[NUM_SLICES][MAX_CLUSTERS][$];
      line_t shared[NUM_SLICES][$];

      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int i = 0; i < 16; i++) begin
          line_t line;
          do line = random_line(); while (line[1:0] != 2'b00 || slice_of_line(line) != slice);
          shared[slice].push_back(line);
        end
        for (int c = 0; c < num_clusters; c++) begin
          clusters[c].max_outstanding = 64 / num_clusters;
          clusters[c].capacity = 4;
          for (int i = 0; i < 8000; i++) begin
            line_t line;
            do line = random_line(); while (line[1:0] != 2'b00 || slice_of_line(line) != slice);
            fresh[slice][c].push_back(line);
          end
        end
      end
      for (int p = 0; p < num_io; p++) masters[p].max_outstanding = 8;
      memory.read_latency = 8;
      start_up();

      for (walk_slice = 0; walk_slice < NUM_SLICES; walk_slice++) begin
        longint unsigned release_at, quiet_at, caught_at, twice, bound;  // twice: rows due twice on a full count
        longint signed   behind, worst;
        int unsigned     requests, io_done;
        longint unsigned offered;
        logic     [31:0] passes;

        // The new value is in force from the cycle after the access phase.
        csr_write_at(walk_slice, REG_SCRUB_PERIOD, CATCHUP_PERIOD);
        catchup_switch = INIT_CYCLES + SCRUB_PERIOD * ((last_setup + 2 - INIT_CYCLES + SCRUB_PERIOD - 1) / SCRUB_PERIOD);
        eh_tb_walk_pkg::clear();
        eh_tb_walk_pkg::measuring = 1;

        // LOAD
        requests = 0;
        io_done  = 0;
        for (int c = 0; c < num_clusters; c++) requests -= clusters[c].completed;
        for (int p = 0; p < num_io; p++) io_done -= masters[p].completed;
        for (int c = 0; c < num_clusters; c++) begin
          automatic int index = c;
          automatic int slice = walk_slice;
          if (c % 2 == 0)
            fork
              fresh_reads(index, fresh[slice][index]);
            join_none
          else
            fork
              shared_pool_reads(index, shared[slice]);
            join_none
        end
        for (int p = 0; p < num_io; p++) begin
          automatic int index = p;
          automatic int slice = walk_slice;
          fork
            io_traffic(index, 1000000, shared[slice], 30, 0);
          join_none
        end
        worst = 0;
        catchup_sample(CATCHUP_LOAD, behind, worst);
        stop = 1;
        release_at = eh_tb_walk_pkg::now;
        behind     = longint'(catchup_due()) - longint'(rows_read());
        offered    = eh_tb_walk_pkg::offered[walk_slice];
        for (int c = 0; c < num_clusters; c++) requests += clusters[c].completed;
        for (int p = 0; p < num_io; p++) io_done += masters[p].completed;
        $display("MEASURE %s: %0d cluster requests and %0d I/O bursts on bank 0 in %0d cycles, a lookup ready in %0.1f %% of the cycles, %0.2f %% of slots taken by the walker",
                 slice_label("scrub_catchup load"), requests, io_done, CATCHUP_LOAD,
                 100.0 * offered / eh_tb_walk_pkg::cycles[walk_slice],
                 100.0 * eh_tb_walk_pkg::taken[walk_slice] / eh_tb_walk_pkg::cycles[walk_slice]);
        $display("MEASURE %s: at most %0d rows behind the grid at period %0d, %0d at the release (count full at %0d)",
                 slice_label("scrub_catchup lag"), worst, CATCHUP_PERIOD, behind, ROWS);
        wait fork;
        fork
          wait_quiet();
          forever catchup_sample(1, behind, worst);
        join_any
        disable fork;
        stop = 0;
        eh_tb_walk_pkg::measuring = 0;

        // CATCH-UP
        // A row that falls due on a full count is the oldest row owed falling due again, so one read serves
        // both and the count of reads stays that many rows behind the grid for good. Such rows keep coming
        // while the requests still open at the release drain. From the cycle the agents are idle, bank 0 alone owes rows,
        // and the walker reads two rows in three cycles, four of them on the grid each period.
        quiet_at = eh_tb_walk_pkg::now;
        behind   = longint'(catchup_due()) - longint'(rows_read());
        if (behind > worst) worst = behind;
        twice = worst > ROWS ? worst - ROWS : 0;
        bound = (behind - twice) * CATCHUP_PERIOD * 3 / (2 * CATCHUP_PERIOD - 3 * NUM_BANKS) + 64;
        $display("MEASURE %s: %0d rows behind when the agents are idle, %0d cycles after the release, %0d rows due twice",
                 slice_label("scrub_catchup lag"), behind, quiet_at - release_at, twice);
        caught_at = 0;
        while (eh_tb_walk_pkg::now - quiet_at < 40 * ROWS) begin
          catchup_sample(1, behind, worst);
          twice = worst > ROWS ? worst - ROWS : 0;
          if (behind <= longint'(twice) + 1) begin
            caught_at = eh_tb_walk_pkg::now;
            break;
          end
        end
        if (caught_at == 0) begin
          fail($sformatf("the scrubber of slice %0d is still %0d rows behind %0d cycles after the agents went idle",
                         walk_slice, behind, 40 * ROWS));
        end else begin
          $display("MEASURE %s: back on the grid %0d cycles after the agents went idle (bound %0d), %0d rows due twice in all",
                   slice_label("scrub_catchup"), caught_at - quiet_at, bound, twice);
          if (caught_at - quiet_at > bound)
            fail($sformatf("catch-up of slice %0d took %0d cycles, bound %0d", walk_slice, caught_at - quiet_at, bound));
        end

        // PASS LENGTH AFTER THE RELEASE
        begin
          int unsigned first = eh_tb_walk_pkg::pass_cycle[walk_slice].size();
          longint unsigned spacing;
          while (eh_tb_walk_pkg::pass_cycle[walk_slice].size() < first + 2 &&
                 eh_tb_walk_pkg::now - release_at < 40 * ROWS + 3 * ROWS * CATCHUP_PERIOD)
            wait_cycles(100);
          if (eh_tb_walk_pkg::pass_cycle[walk_slice].size() < first + 2) begin
            fail($sformatf("two scrub passes of slice %0d did not end after the catch-up", walk_slice));
          end else begin
            spacing = eh_tb_walk_pkg::pass_cycle[walk_slice][first+1] - eh_tb_walk_pkg::pass_cycle[walk_slice][first];
            $display("MEASURE %s: idle pass after the catch-up %0d cycles, %0d rows of every bank (specification %0d exactly)",
                     slice_label("scrub_catchup"), spacing, eh_tb_walk_pkg::pass_rows[walk_slice][first+1],
                     ROWS * CATCHUP_PERIOD);
            if (spacing != ROWS * CATCHUP_PERIOD)
              fail($sformatf("idle scrub pass of slice %0d after the catch-up took %0d cycles, not %0d", walk_slice,
                             spacing, ROWS * CATCHUP_PERIOD));
            if (eh_tb_walk_pkg::pass_rows[walk_slice][first+1] != ROWS)
              fail($sformatf("idle scrub pass of slice %0d after the catch-up read %0d rows of every bank", walk_slice,
                             eh_tb_walk_pkg::pass_rows[walk_slice][first+1]));
          end
        end
        wait_cycles(16);
        csr_read_at(walk_slice, REG_SCRUB_STATUS, passes);
        if (passes[15:0] != eh_tb_walk_pkg::pass_cycle[walk_slice].size())
          fail($sformatf("SCRUB_STATUS.PASSES of slice %0d reads %0d after %0d pass pulses", walk_slice, passes[15:0],
                         eh_tb_walk_pkg::pass_cycle[walk_slice].size()));
        csr_write_at(walk_slice, REG_SCRUB_PERIOD, SCRUB_PERIOD);
      end
      walk_slice = 0;
      memory.read_latency = 24;
      final_check();
    endtask
