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
