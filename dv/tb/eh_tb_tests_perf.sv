    // MEMORY READ OCCUPANCY WITH WRITES
    // Half the reads are ReadUnique and their lines are stored to, so most evictions are WriteBacks
    // whose memory writes compete with the reads for the line buffer.
    task automatic test_mem_occupancy_rw();
      line_t pools[MAX_CLUSTERS][$];
      real   occupancy;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 32 / num_clusters + 2;
        clusters[c].capacity = 4;
        for (int i = 0; i < 6000; i++) pools[c].push_back(random_line());
      end
      start_up();
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          dirty_reads(index, pools[index]);
        join_none
      end
      wait_cycles(3000);
      memory.measuring = 1;
      wait_cycles(20000);
      memory.measuring = 0;
      stop = 1;
      wait fork;
      stop = 0;
      occupancy = 100.0 * memory.r_busy_cycles / memory.measured_cycles;
      $display(
          "MEASURE mem_r_occupancy_rw: %0.1f %% (%0d of %0d cycles with RVALID, %0d beats taken, %0d memory writes, %0d clusters, requirement 85 %%)",
          occupancy, memory.r_busy_cycles, memory.measured_cycles, memory.r_beats, memory.write_count,
          num_clusters);
      if (occupancy < 85.0)
        fail($sformatf("memory R channel occupancy with writes is %0.1f %%, below 85 %%", occupancy));
      final_check();
    endtask

    task automatic dirty_reads(int c, line_t pool[$]);
      eh_tb_cluster cluster = clusters[c];
      foreach (pool[i]) begin
        if (stop) break;
        while (cluster.outstanding() >= cluster.max_outstanding) @(negedge ctl.clk);
        foreach (cluster.state[line])
        if (cluster.state[line] == CST_UC && !cluster.busy(line)) cluster.store(line, i % BEATS);
        if (cluster.held_lines() > cluster.capacity) void'(make_room(c));
        void'(cluster.start(i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, pool[i]));
        @(negedge ctl.clk);
      end
    endtask
