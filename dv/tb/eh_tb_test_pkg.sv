// Test sequences for the home node, selected by name.
package eh_tb_test_pkg;
  import eh_pkg::*;
  import eh_tb_pkg::*;
  import eh_tb_cluster_pkg::*;
  import eh_tb_axi_pkg::*;
  import eh_tb_env_pkg::*;

  class eh_tb_tests extends eh_tb_env;
    int unsigned mark_reads;
    int unsigned mark_writes;
    int unsigned mark_snoops [MAX_CLUSTERS] [5];
    bit          used_lines  [      line_t];

    task automatic run(string test);
      case (test)
        "init_reset":     test_init_reset();
        "smoke":          test_smoke();
        "flows":          test_flows();
        "same_line":      test_same_line();
        "same_set":       test_same_set();
        "fwd_wb_cross":   test_fwd_wb_cross();
        "fwd_order":      test_fwd_order();
        "backpressure":   test_backpressure();
        "reset_mid":      test_reset_mid();
        "retry":          test_retry();
        "poison":         test_poison();
        "random":         test_random();
        "lat_miss":       test_lat_miss();
        "mem_occupancy":  test_mem_occupancy();
        "io_order":       test_io_order();
        "poison_fwd":     test_poison_fwd();
        "reserve_starve": test_reserve_starve();
        "victim_busy":    test_victim_busy();
        "fwd_wait":       test_fwd_wait();
        "io_uclean":      test_io_uclean();
        "relay_stall":    test_relay_stall();
        "wb_stale":       test_wb_stale();
        "lat_pair":       test_lat_pair();
        "scrub_rate":     test_scrub_rate();
        "io_partial":     test_io_partial();
        "io_bandwidth":   test_io_bandwidth();
        "atomic_random":  test_atomic_random();
        "atomic_corner":  test_atomic_corner();
        "atomic_counter": test_atomic_counter();
        "io_random":      test_io_random();
        "io_dma":         test_io_dma();
        "io_rules":       test_io_rules();
        "mem_occupancy_rw": test_mem_occupancy_rw();
        "regs_counters":  test_regs_counters();
        "atomic_basic":   test_atomic_basic();
        "err_ce":         test_err_ce();
        "err_ue":         test_err_ue();
        "err_corner":     test_err_corner();
        "err_allway":     test_err_allway();
        "err_random":     test_err_random();
        "victim_dirty":   test_victim_dirty();
        "fence_hang":     test_fence_hang();
        "fence_dirty":    test_fence_dirty();
        "fence_random":   test_fence_random();
        "fence_err":      test_fence_err();
        "fence_bound":    test_fence_bound();
        "timeout_write":  test_timeout_write();
        "clear_twice":    test_clear_twice();
        "io_part_poison": test_io_part_poison();
        "scrub_corr":     test_scrub_corr();
        "scrub_starve":   test_scrub_starve();
        "scrub_catchup":  test_scrub_catchup();
        "lb_ce_burst":    test_lb_ce_burst();
        "cover_points":   test_cover_points();
        "model_readmit_poison": test_model_readmit_poison();
        "regs_slices":    test_regs_slices();
        "fence_slices":   test_fence_slices();
        "scrub_lone":     test_scrub_lone();
        "x2_hash_pages":  test_x2_hash_pages();
        "x2_io_alternate": test_x2_io_alternate();
        "x2_dr15":        test_x2_dr15();
        "x2_slice_id":    test_x2_slice_id();
        "x2_fence_joint": test_x2_fence_joint();
        "x2_retry_split": test_x2_retry_split();
        "x2_io_rule_order": test_x2_io_rule_order();
        "x2_atomic_dirty": test_x2_atomic_dirty();
        "x2_err_slices":  test_x2_err_slices();
        "x2_fence_timeout": test_x2_fence_timeout();
        "x2_fence_credit": test_x2_fence_credit();
        "x2_reset_access": test_x2_reset_access();
        "x2_init_credits": test_x2_init_credits();
        "x2_apb_slices":  test_x2_apb_slices();
        "x2_readmit_credit": test_x2_readmit_credit();
        "x2_readmit_armed_err": test_x2_readmit_armed_err();
        "x2_readmit_no_refence": test_x2_readmit_no_refence();
        "x2_atomic_credit_wait": test_x2_atomic_credit_wait();
        "x2_merge_order": test_x2_merge_order();
        "x2_dr21":        test_x2_dr21();
        "req_no_credit":  test_req_no_credit();
        "scrub_starve_pass": test_scrub_starve_pass();
        "fwd_stall":      test_fwd_stall();
        "reset_short":    test_reset_short();
        "fence_cut_answers": test_fence_cut_answers();
        default:          fail($sformatf("no test named %s", test));
      endcase
    endtask

    task automatic start_up();
      reset_dut(8);
      wait_init();
    endtask

    // STEP CHECKS
    function void mark();
      mark_reads  = memory.read_count;
      mark_writes = memory.write_count;
      for (int c = 0; c < num_clusters; c++)
      for (int kind = 0; kind < 5; kind++) mark_snoops[c][kind] = snoops_of(c, snp_op_e'(kind));
    endfunction

    // Compares the memory traffic and the snoops since mark() with a step of the flow table.
    // Up to two clusters may expect one snoop each; every other count must stay unchanged.
    task automatic expect_step(string step, int reads, int writes, int first = -1,
                               snp_op_e first_op = SNP_INV, int second = -1,
                               snp_op_e second_op = SNP_INV);
      int errors_before = errors;
      wait_quiet();
      expect_value({step, ": memory reads"}, memory.read_count - mark_reads, reads);
      expect_value({step, ": memory writes"}, memory.write_count - mark_writes, writes);
      for (int c = 0; c < num_clusters; c++)
        for (int kind = 0; kind < 5; kind++) begin
          snp_op_e snoop_op = snp_op_e'(kind);
          int expected = (c == first && kind == first_op) + (c == second && kind == second_op);
          expect_value($sformatf("%s: cluster %0d %s snoops", step, c, snoop_op.name()), snoops_of(
                       c, snoop_op) - mark_snoops[c][kind], expected);
        end
      $display("step %s: %s", step, errors == errors_before ? "ok" : "FAILED");
      mark();
    endtask

    function void expect_grant(string step, eh_tb_cl_req request, cache_state_e state,
                               int ack_count, bit with_data);
      if (request == null) return;
      if (request.have_data != with_data)
        fail($sformatf("%s: completed %s data", step, request.have_data ? "with" : "without"));
      if (with_data && request.granted != state)
        fail($sformatf("%s: granted %s, expected %s", step, request.granted.name(), state.name()));
      expect_value({step, ": ack count"}, request.ack_count, ack_count);
    endfunction

    function void expect_state(string step, int c, line_t line, cache_state_e state);
      if (clusters[c].state_of(line) != state)
        fail($sformatf(
             "%s: cluster %0d holds line 0x%07h %s, expected %s",
             step,
             c,
             line,
             clusters[c].state_of(
                 line
             ).name(),
             state.name()
             ));
    endfunction

    function line_t random_line();
      line_t line;
      do line = line_t'($urandom); while (used_lines.exists(line));
      used_lines[line] = 1;
      return line;
    endfunction

    // INITIALIZATION AND FIRST ACCESS
    // Requests and AXI addresses are presented while the filter initializes. The checker in
    // tb_eh fails any credit or READY in the first 1,024 cycles, and the queued requests go out
    // in the first cycle a credit allows.
    task automatic apb_access(logic [11:0] address, output bit answered);
      int unsigned waited = 0;
      ctl.psel    <= 1'b1;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= 1'b0;
      ctl.paddr   <= address;
      ctl.pwdata  <= '0;
      ctl.pstrb   <= '0;
      ctl.pprot   <= '0;
      @(negedge ctl.clk);
      ctl.penable <= 1'b1;
      answered = 0;
      while (waited < 16) begin
        @(posedge ctl.clk);
        if (ctl.pready === 1'b1) begin
          answered = 1;
          break;
        end
        waited++;
      end
      @(negedge ctl.clk);
      ctl.psel    <= 1'b0;
      ctl.penable <= 1'b0;
    endtask

    task automatic test_init_reset();
      for (int round = 0; round < 2; round++) begin
        eh_tb_cl_req requests [$];
        eh_tb_io_txn transfers[$];
        bit          answered;

        @(negedge ctl.clk);
        ctl.rst_n <= 1'b0;
        wait_cycles(round == 0 ? 8 : 1);
        for (int c = 0; c < num_clusters; c++)
        requests.push_back(clusters[c].start(c % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line()
                           ));
        for (int p = 0; p < num_io; p++) begin
          transfers.push_back(masters[p].start_read(fresh_line(), p));
          transfers.push_back(masters[p].start_write(fresh_line(), p));
        end
        ctl.rst_n <= 1'b1;
        @(negedge ctl.clk);
        apb_access(12'h000, answered);
        if (!answered) fail("APB access in the first cycle after reset got no PREADY in 16 cycles");
        foreach (requests[i])
        wait_done(requests[i], $sformatf("request of cluster %0d after reset", i));
        foreach (transfers[i]) wait_io(transfers[i], "I/O transfer after reset");
        $display("round %0d: first credit or READY %0d cycles after reset release", round,
                 ctl.init_cycles);
        for (int c = 0; c < num_clusters; c++) void'(clusters[c].load(requests[c].line));
      end
      final_check();
    endtask

    // SMOKE
    task automatic test_smoke();
      eh_tb_cl_req request;
      line_t first = fresh_line();
      line_t second = fresh_line();
      start_up();
      op(0, REQ_READ_SHARED, first, request);
      void'(clusters[0].load(first));
      op(1, REQ_READ_UNIQUE, second, request);
      clusters[1].store(second, 2);
      op(1, REQ_WRITE_BACK, second, request);
      io_read(0, second);
      io_write(num_io - 1, first);
      final_check();
    endtask

    // FLOW TABLE, ONE STEP AT A TIME
    task automatic test_flows();
      eh_tb_cl_req request;
      line_t line[14];
      int    last_io = num_io - 1;
      foreach (line[i]) line[i] = fresh_line();
      start_up();
      mark();

      op(0, REQ_READ_SHARED, line[0], request);
      expect_grant("ReadShared from I", request, CST_SC, 0, 1);
      expect_step("ReadShared from I", 1, 0);
      op(1, REQ_READ_SHARED, line[0], request);
      expect_grant("ReadShared from S", request, CST_SC, 0, 1);
      expect_step("ReadShared from S", 1, 0);
      op(2, REQ_READ_UNIQUE, line[0], request);
      expect_grant("ReadUnique from S", request, CST_UC, 2, 1);
      expect_step("ReadUnique from S", 1, 0, 0, SNP_INV, 1, SNP_INV);
      expect_state("ReadUnique from S", 0, line[0], CST_I);
      clusters[2].store(line[0], 1);

      op(3, REQ_READ_SHARED, line[0], request);
      expect_grant("ReadShared from U dirty", request, CST_SC, 0, 1);
      expect_step("ReadShared from U dirty", 0, 1, 2, SNP_FWD_SHARED);
      expect_state("ReadShared from U dirty", 2, line[0], CST_SC);
      op(3, REQ_READ_UNIQUE, line[0], request);
      expect_grant("ReadUnique from S by a sharer", request, CST_UC, 1, 1);
      expect_step("ReadUnique from S by a sharer", 1, 0, 2, SNP_INV);
      op(0, REQ_READ_UNIQUE, line[0], request);
      expect_grant("ReadUnique from U clean", request, CST_UC, 0, 1);
      expect_step("ReadUnique from U clean", 0, 0, 3, SNP_FWD_UNIQUE);
      clusters[0].store(line[0], 3);
      op(1, REQ_READ_UNIQUE, line[0], request);
      expect_grant("ReadUnique from U dirty", request, CST_UD, 0, 1);
      expect_step("ReadUnique from U dirty", 0, 0, 0, SNP_FWD_UNIQUE);
      void'(clusters[1].load(line[0]));

      op(0, REQ_READ_UNIQUE, line[1], request);
      expect_step("ReadUnique from I", 1, 0);
      op(1, REQ_READ_SHARED, line[1], request);
      expect_grant("ReadShared from U clean", request, CST_SC, 0, 1);
      expect_step("ReadShared from U clean", 0, 0, 0, SNP_FWD_SHARED);

      op(0, REQ_READ_SHARED, line[2], request);
      op(1, REQ_READ_SHARED, line[2], request);
      op(2, REQ_READ_SHARED, line[2], request);
      mark();
      op(0, REQ_CLEAN_UNIQUE, line[2], request);
      expect_grant("CleanUnique with a copy", request, CST_UC, 2, 0);
      expect_step("CleanUnique with a copy", 0, 0, 1, SNP_INV, 2, SNP_INV);
      clusters[0].store(line[2], 0);

      op(1, REQ_CLEAN_UNIQUE, line[3], request);
      expect_grant("CleanUnique without a copy, line I", request, CST_UC, 0, 1);
      expect_step("CleanUnique without a copy, line I", 1, 0);
      op(2, REQ_READ_SHARED, line[4], request);
      mark();
      op(3, REQ_CLEAN_UNIQUE, line[4], request);
      expect_grant("CleanUnique without a copy, line S", request, CST_UC, 1, 1);
      expect_step("CleanUnique without a copy, line S", 1, 0, 2, SNP_INV);

      op(0, REQ_WRITE_BACK, line[2], request);
      expect_step("WriteBack", 0, 1);
      op(2, REQ_READ_SHARED, line[2], request);
      expect_step("ReadShared after WriteBack", 1, 0);
      op(1, REQ_EVICT, line[3], request);
      expect_step("Evict of UC", 0, 0);
      op(2, REQ_READ_UNIQUE, line[3], request);
      expect_grant("ReadUnique after Evict", request, CST_UC, 0, 1);
      expect_step("ReadUnique after Evict", 1, 0);
      op(2, REQ_READ_SHARED, line[5], request);
      op(3, REQ_READ_SHARED, line[5], request);
      mark();
      op(2, REQ_EVICT, line[5], request);
      expect_step("Evict of SC", 0, 0);
      op(0, REQ_READ_UNIQUE, line[5], request);
      expect_grant("ReadUnique after Evict of a sharer", request, CST_UC, 1, 1);
      expect_step("ReadUnique after Evict of a sharer", 1, 0, 3, SNP_INV);

      op(0, REQ_READ_UNIQUE, line[6], request);
      mark();
      io_read(0, line[6]);
      expect_step("I/O read of U clean", 1, 0, 0, SNP_SHARED);
      expect_state("I/O read of U clean", 0, line[6], CST_SC);
      op(1, REQ_READ_UNIQUE, line[6], request);
      expect_grant("ReadUnique after I/O read", request, CST_UC, 1, 1);
      expect_step("ReadUnique after I/O read", 1, 0, 0, SNP_INV);

      op(1, REQ_READ_UNIQUE, line[7], request);
      clusters[1].store(line[7], 2);
      mark();
      io_read(last_io, line[7]);
      expect_step("I/O read of U dirty", 0, 1, 1, SNP_SHARED);
      expect_state("I/O read of U dirty", 1, line[7], CST_SC);
      op(2, REQ_READ_UNIQUE, line[7], request);
      expect_grant("ReadUnique after I/O read of dirty", request, CST_UC, 1, 1);
      expect_step("ReadUnique after I/O read of dirty", 1, 0, 1, SNP_INV);

      io_read(0, line[8]);
      expect_step("I/O read of I", 1, 0);
      op(2, REQ_READ_SHARED, line[9], request);
      mark();
      io_read(0, line[9]);
      expect_step("I/O read of S", 1, 0);
      op(3, REQ_READ_UNIQUE, line[9], request);
      expect_grant("ReadUnique after I/O read of S", request, CST_UC, 1, 1);
      expect_step("ReadUnique after I/O read of S", 1, 0, 2, SNP_INV);

      op(0, REQ_READ_UNIQUE, line[10], request);
      clusters[0].store(line[10], 1);
      mark();
      io_write(0, line[10]);
      expect_step("I/O write of U dirty", 0, 1, 0, SNP_INV);
      expect_state("I/O write of U dirty", 0, line[10], CST_I);
      op(1, REQ_READ_SHARED, line[10], request);
      expect_step("ReadShared after I/O write", 1, 0);
      op(2, REQ_READ_SHARED, line[11], request);
      op(3, REQ_READ_SHARED, line[11], request);
      mark();
      io_write(last_io, line[11]);
      expect_step("I/O write of S", 0, 1, 2, SNP_INV, 3, SNP_INV);
      io_write(0, line[12]);
      expect_step("I/O write of I", 0, 1);

      final_check();
    endtask

    // CONTENTION ON ONE LINE
    task automatic test_same_line();
      line_t pool[$];
      start_up();
      pool.push_back(fresh_line());
      pool.push_back(fresh_line());
      for (int c = 0; c < num_clusters; c++) clusters[c].max_outstanding = 2;
      all_traffic(250, 60, pool, 30, 3);
      final_check();
    endtask

    // CONTENTION ON ONE SET
    // Twenty lines share set 0x2a5 of slice 0, so the eight ways overflow and victims back-invalidate.
    // The filter is inclusive, so the lines of the set held at once may exceed eight only by
    // the victims still in flight.
    task automatic test_same_set();
      line_t pool[$];
      int    most_held;
      start_up();
      for (int tag = 1; tag <= 20; tag++) pool.push_back(line_in_slice_set(0, 12'h2a5, tag));

      // nine lines first, so that a victim is needed whatever the random traffic does
      for (int tag = 1; tag <= NUM_WAYS + 1; tag++) begin
        eh_tb_cl_req request;
        op(tag % num_clusters, REQ_READ_SHARED, line_in_slice_set(0, 12'h2a5, tag), request);
      end
      fork
        all_traffic(300, 60, pool, 20, 3);
        while (!stop) begin
          bit held[line_t];
          @(negedge ctl.clk);
          for (int c = 0; c < num_clusters; c++)
          foreach (clusters[c].state[line]) if (clusters[c].state[line] != CST_I) held[line] = 1;
          if (held.num() > most_held) most_held = held.num();
          if (held.num() > NUM_WAYS + INTERNAL_TRK) begin
            fail($sformatf("%0d lines of one set are held at once", held.num()));
            stop = 1;
          end
          if (all_idle() && cycle > 5000 && held.num() == 0) break;
        end
      join_any
      stop = 0;
      disable fork;
      wait_quiet();
      $display("same set: at most %0d lines of the set held at once", most_held);
      if (most_held < NUM_WAYS) fail("the set never filled, so no victim was needed");
      final_check();
    endtask

    // WRITEBACK AND EVICT CROSSING A FORWARD
    task automatic test_fwd_wb_cross();
      int unsigned stale;
      start_up();
      for (int round = 0; round < 48; round++) begin
        automatic int owner = round % num_clusters;
        automatic
        int
        requester = (owner + 1 + (round / num_clusters) % (num_clusters - 1)) % num_clusters;
        automatic line_t line = fresh_line();
        automatic bit dirty = round % 4 != 3;
        eh_tb_cl_req request, leaving, reading;
        op(owner, REQ_READ_UNIQUE, line, request);
        if (dirty) clusters[owner].store(line, round % BEATS);
        fork
          begin
            wait_cycles(urand_range(0, 3));
            leaving = clusters[owner].start(dirty ? REQ_WRITE_BACK : REQ_EVICT, line);
          end
          begin
            wait_cycles(urand_range(0, 3));
            reading =
                clusters[requester].start(round % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
          end
        join
        wait_done(leaving, "WriteBack or Evict crossing a forward");
        wait_done(reading, "request crossing a WriteBack or Evict");
        void'(clusters[requester].load(line));
      end
      wait_quiet();
      for (int c = 0; c < num_clusters; c++) stale += clusters[c].stale_writebacks;
      $display("crossings: %0d WriteBacks were overtaken by a snoop", stale);
      if (stale == 0) fail("no WriteBack was overtaken by a snoop, so no crossing was exercised");
      final_check();
    endtask

    // FORWARDED LINE AND SNPRESP IN EITHER ORDER
    task automatic test_fwd_order();
      line_t pool[$];
      start_up();
      for (int order = 1; order <= 2; order++) begin
        for (int c = 0; c < num_clusters; c++) clusters[c].forward_order = order;
        for (int round = 0; round < 24; round++) begin
          automatic int owner = round % num_clusters;
          automatic int requester = (owner + 1) % num_clusters;
          automatic line_t line = fresh_line();
          eh_tb_cl_req request;
          op(owner, REQ_READ_UNIQUE, line, request);
          if (round % 2) clusters[owner].store(line, 0);
          op(requester, round % 3 ? REQ_READ_SHARED : REQ_READ_UNIQUE, line, request);
          void'(clusters[requester].load(line));
        end
      end
      for (int c = 0; c < num_clusters; c++) clusters[c].forward_order = 0;
      for (int i = 0; i < 6; i++) pool.push_back(fresh_line());
      all_traffic(150, 0, pool, 0, 2);
      $display("forwards: %0d with the data first, %0d with the response first",
               forwards_data_first, forwards_resp_first);
      if (forwards_data_first == 0 || forwards_resp_first == 0)
        fail("a forward order was not exercised");
      final_check();
    endtask

    // BACKPRESSURE ON EVERY CHANNEL
    task automatic test_backpressure();
      line_t pool[$];
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].credit_delay   = 12;
        clusters[c].snoop_delay    = 6;
        clusters[c].snp_buffers    = 1 + c % 2;
        clusters[c].rspd_buffers   = 1 + c % 3;
        clusters[c].datd_buffers   = 1 + c % 4;
        clusters[c].max_outstanding = 6;
        clusters[c].evict_shared   = c % 2;
      end
      for (int p = 0; p < num_io; p++) begin
        masters[p].valid_delay = 6;
        masters[p].ready_low   = 40;
      end
      memory.ready_low     = 35;
      memory.out_of_order  = 1;
      memory.write_latency = 20;
      start_up();
      for (int i = 0; i < 12; i++) pool.push_back(fresh_line());
      for (int tag = 1; tag <= 12; tag++) pool.push_back(line_in_set(12'h3c1, tag));
      all_traffic(300, 80, pool, 30, 2);
      final_check();
    endtask

    // RESET IN MID-TRAFFIC
    task automatic test_reset_mid();
      line_t pool[$];
      eh_tb_cl_req first[$];
      start_up();
      for (int i = 0; i < 16; i++) pool.push_back(fresh_line());
      for (int tag = 1; tag <= 10; tag++) pool.push_back(line_in_set(12'h155, tag));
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
      for (int c = 0; c < num_clusters; c++)
        first.push_back(clusters[c].start(REQ_READ_SHARED, pool[c]));
      ctl.rst_n <= 1'b1;
      foreach (first[i]) wait_done(first[i], "first request after the reset");
      for (int c = 0; c < num_clusters; c++) void'(clusters[c].load(pool[c]));
      all_traffic(200, 50, pool, 30, 2);
      final_check();
    endtask

    // RETRY AND PROTOCOL CREDITS
    // Slow memory keeps trackers busy, so more requests arrive than 28 trackers can take.
    task automatic test_retry();
      line_t pool[$];
      memory.read_latency = 300;
      quiet_limit = 60000;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 16;
        clusters[c].capacity = 8;
      end
      start_up();
      for (int i = 0; i < 2000; i++) pool.push_back(random_line());
      all_traffic(120, 20, pool, 20, 0);
      $display("retry: %0d RetryAcks, %0d PCrdGrants", retries, credit_grants);
      if (retries == 0) fail("no request was retried");
      final_check();
    endtask

    // POISON FROM MEMORY
    task automatic test_poison();
      eh_tb_cl_req request;
      line_t poisoned[4];
      line_t pool[$];
      logic [3:0] masks[4] = '{4'b0101, 4'b0010, 4'b1000, 4'b1111};
      start_up();
      foreach (poisoned[i]) begin
        poisoned[i] = fresh_line();
        memory.inject[poisoned[i]] = masks[i];
        golden.poison[poisoned[i]] = masks[i];
        golden.touch(poisoned[i]);
      end
      op(0, REQ_READ_SHARED, poisoned[0], request);
      void'(clusters[0].load(poisoned[0]));
      op(1, REQ_READ_UNIQUE, poisoned[1], request);
      op(2, REQ_READ_SHARED, poisoned[1], request);
      void'(clusters[2].load(poisoned[1]));
      op(3, REQ_READ_UNIQUE, poisoned[1], request);
      io_read(0, poisoned[2]);
      io_read(num_io - 1, poisoned[3]);
      op(1, REQ_READ_UNIQUE, poisoned[3], request);
      io_read(0, poisoned[3]);
      foreach (poisoned[i]) pool.push_back(poisoned[i]);
      for (int i = 0; i < 4; i++) pool.push_back(fresh_line());
      all_traffic(80, 20, pool, 20, 2);
      final_check();
    endtask

    // RANDOM TRAFFIC
    task automatic test_random();
      line_t pool[$];
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = urand_range(1, 8);
        clusters[c].evict_shared    = chance(50);
        clusters[c].credit_delay    = urand_range(0, 4);
        clusters[c].capacity        = urand_range(4, 32);
      end
      memory.out_of_order = chance(50);
      memory.ready_low    = urand_range(0, 20);
      start_up();
      for (int i = 0; i < 40; i++) pool.push_back(random_line());
      for (int set = 0; set < 4; set++)
        for (int tag = 1; tag <= 6; tag++) pool.push_back(line_in_set(12'h800 + set * 12'h40, tag));
      all_traffic(400, 100, pool, 30, 3);
      final_check();
    endtask

    // MEASUREMENT: FILTER-MISS READ TO ARVALID
    task automatic test_lat_miss();
      int unsigned alone   [           $];
      line_t       pools   [MAX_CLUSTERS] [$];
      eh_tb_cl_req request;
      start_up();
      for (int i = 0; i < 16; i++) begin
        miss_latency.delete();
        op(i % num_clusters, i % 3 == 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, random_line_at(i % NUM_SLICES),
           request);
        wait_quiet();
        if (miss_latency.size() != 1)
          fail($sformatf("read %0d gave %0d ARVALID samples", i, miss_latency.size()));
        else alone.push_back(miss_latency[0]);
      end
      report_latency("alone", alone);
      if (alone.size() == 0 || alone.max() [0] > 6)
        fail("a filter-miss read alone took more than 6 cycles from REQ to ARVALID");
      lat_miss_io();

      miss_latency.delete();
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 6;
        clusters[c].capacity = 8;
        for (int i = 0; i < 120; i++) pools[c].push_back(random_line());
      end
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          fresh_reads(index, pools[index]);
        join_none
      end
      wait fork;
      wait_quiet();
      report_latency("under load", miss_latency);
      final_check();
    endtask

    // One beat and one whole line from every I/O port to each slice, each read alone.
    task automatic lat_miss_io();
      int unsigned alone[$];
      int          lengths[2] = '{0, BEATS - 1};
      for (int p = 0; p < num_io; p++)
      for (int slice = 0; slice < NUM_SLICES; slice++)
      foreach (lengths[i]) begin
        line_t line = random_line_at(slice);
        int    latency;
        io_miss_latency(p, line, lengths[i], latency);
        if (latency < 0) continue;
        alone.push_back(latency);
        if (latency > 6)
          fail($sformatf("I/O read miss on port %0d, line 0x%07h, ARLEN %0d: %0d cycles from AR to ARVALID, above 6",
                         p, line, lengths[i], latency));
      end
      report_latency("I/O alone", alone);
    endtask

    // The AR handshake goes into req_sent_cycle as a cluster's REQ does, and the memory model
    // measures both alike.
    task automatic io_miss_latency(int p, line_t line, int len, output int latency);
      eh_tb_io_txn txn = new();
      int unsigned start;
      bit          accepted;
      latency  = -1;
      txn.addr = {line, 6'b0};
      txn.len  = len;
      txn.size = 4;
      txn.id   = 1;
      miss_latency.delete();

      // random phase of the scrub grid
      wait_cycles(urand_range(1, 72));
      void'(masters[p].start(txn));
      start = cycle;
      while (!accepted && cycle - start < quiet_limit) begin
        @(negedge ctl.clk);
        if (masters[p].vif.arvalid === 1'b1 && masters[p].vif.arready === 1'b1) begin
          req_sent_cycle[line] = cycle + 1;
          accepted = 1;
        end
      end
      wait_io(txn, $sformatf("I/O port %0d read of line 0x%07h", p, line));
      wait_quiet();
      req_sent_cycle.delete(line);
      if (!accepted || miss_latency.size() != 1)
        fail($sformatf("I/O read of line 0x%07h on port %0d gave %0d ARVALID samples", line, p, miss_latency.size()));
      else latency = miss_latency[0];
    endtask

    function void report_latency(string label, int unsigned samples[$]);
      int unsigned total;
      if (samples.size() == 0) begin
        fail($sformatf("no miss latency samples %s", label));
        return;
      end
      foreach (samples[i]) total += samples[i];
      $display(
          "MEASURE miss_latency %s: min %0d mean %0.2f max %0d cycles over %0d reads (requirement 6)",
          label, samples.min() [0], real'(total) / samples.size(), samples.max() [0],
          samples.size());
    endfunction

    // Each line of the pool is read once, and the clean copies leave by Evict.
    task automatic fresh_reads(int c, line_t pool[$]);
      foreach (pool[i]) begin
        if (stop) break;
        while (clusters[c].outstanding() >= clusters[c].max_outstanding) @(negedge ctl.clk);
        if (clusters[c].held_lines() > clusters[c].capacity) void'(make_room(c));
        void'(clusters[c].start(REQ_READ_SHARED, pool[i]));
        @(negedge ctl.clk);
      end
    endtask

    // MEASUREMENT: MEMORY READ CHANNEL OCCUPANCY
    task automatic test_mem_occupancy();
      line_t pools[MAX_CLUSTERS][$];
      real occupancy;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 32 / num_clusters + 2;
        clusters[c].capacity = 4;
        for (int i = 0; i < 6000; i++) pools[c].push_back(random_line());
      end
      start_up();
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          fresh_reads(index, pools[index]);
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
          "MEASURE mem_r_occupancy: %0.1f %% (%0d of %0d cycles with RVALID, %0d beats taken, %0d clusters, requirement 85 %%)",
          occupancy, memory.r_busy_cycles, memory.measured_cycles, memory.r_beats, num_clusters);
      if (occupancy < 85.0) fail("memory R channel occupancy is below 85 %");
      final_check();
    endtask

    // WRITES OF ONE AXI ID SEEN IN ORDER
    // The observer holds D shared. The first write (D) is held up, in even rounds behind a read of
    // D whose CompAck is late, in odd rounds by a late snoop answer of the observer. The second
    // write of the same ID goes to the flag line G. Once the observer reads the new G it must
    // no longer hold the old D.
    task automatic test_io_order();
      int          observer = 0;
      int          holder = 1;
      int unsigned early_polls;
      start_up();
      for (int round = 0; round < 8; round++) begin
        automatic int port = round % num_io;
        automatic int id = (3 * round + 1) % 16;
        automatic bit chained = round % 2 == 0;
        automatic line_t d = fresh_line();
        automatic line_t g = fresh_line();
        automatic int unsigned start;
        eh_tb_cl_req request;
        eh_tb_io_txn first, second;
        bit seen_new;

        op(observer, REQ_READ_SHARED, d, request);
        if (chained) begin
          clusters[holder].ack_delay = 800;
          op(holder, REQ_READ_SHARED, d, request);
          clusters[holder].ack_delay = 0;
        end else begin
          clusters[observer].snoop_wait = 800;
        end
        @(negedge ctl.clk);
        first  = masters[port].start_write(d, id);
        second = masters[port].start_write(g, id);
        start  = cycle;

        while (!seen_new && cycle - start < 8000) begin
          op(observer, REQ_READ_SHARED, g, request);
          if (request.data === second.data) begin
            seen_new = 1;
          end else begin
            early_polls++;
            op(observer, REQ_EVICT, g, request);
          end
        end
        if (!seen_new)
          fail($sformatf("round %0d: the observer never read the new flag line", round));
        if (clusters[observer].state_of(d) != CST_I)
          fail($sformatf(
               "round %0d: the observer read the new line 0x%07h while still holding 0x%07h %s",
               round,
               g,
               d,
               clusters[observer].state_of(
                   d
               ).name()
               ));
        else begin
          op(observer, REQ_READ_SHARED, d, request);
          if (request.data !== first.data)
            fail($sformatf(
                 "round %0d: the observer read the new line 0x%07h and then the old 0x%07h",
                 round,
                 g,
                 d
                 ));
        end
        wait_io(first, "first write of the ID");
        wait_io(second, "second write of the ID");
        clusters[observer].snoop_wait = 0;

        // B only after every snoop of the write is answered
        if (!clusters[observer].answer_sent.exists(d))
          fail($sformatf("round %0d: the observer was never snooped for line 0x%07h", round, d));
        else if (first.done_cycle <= clusters[observer].answer_sent[d])
          fail($sformatf(
               "round %0d: B of line 0x%07h in cycle %0d, before the observer's answer in cycle %0d",
               round,
               d,
               first.done_cycle,
               clusters[observer].answer_sent[d]
               ));
        if (chained && clusters[holder].answer_sent.exists(
                d
            ) && first.done_cycle <= clusters[holder].answer_sent[d])
          fail($sformatf(
               "round %0d: B of line 0x%07h in cycle %0d, before the reader's answer in cycle %0d",
               round,
               d,
               first.done_cycle,
               clusters[holder].answer_sent[d]
               ));
        wait_quiet();
      end
      $display("io order: %0d reads of the old flag line while the first write was held up",
               early_polls);
      if (early_polls == 0) fail("the flag line was never read while the first write was held up");
      final_check();
    endtask

    // POISON THROUGH FORWARDS AND WRITEBACKS
    // Memory returns X with one poisoned beat. The owner takes it unique and writes another beat.
    // The poison must reach the next reader through the forward, the home's dirty write and a
    // later WriteBack.
    function void expect_memory_poison(string step, line_t line, logic [3:0] bits);
      logic [3:0] seen = memory.image_poison.exists(line) ? memory.image_poison[line] : 4'b0;
      if (seen !== bits)
        fail($sformatf(
             "%s: memory line 0x%07h written with WUSER %b, expected %b", step, line, seen, bits));
    endfunction

    function int writes_of(line_t line);
      return memory.writes_of.exists(line) ? memory.writes_of[line] : 0;
    endfunction

    function int reads_of(line_t line);
      return memory.reads_of.exists(line) ? memory.reads_of[line] : 0;
    endfunction

    task automatic test_poison_fwd();
      start_up();
      for (int round = 0; round < 6; round++) begin
        automatic int owner = round % num_clusters;
        automatic int reader = (owner + 1) % num_clusters;
        automatic int bad_beat = (round + 2) % BEATS;
        automatic int written_beat = (bad_beat + 1) % BEATS;
        automatic logic [3:0] bits = 4'b0001 << bad_beat;
        automatic line_t line = fresh_line();
        automatic int writes_before;
        eh_tb_cl_req request;

        memory.inject[line] = bits;
        golden.poison[line] = bits;
        golden.touch(line);
        op(owner, REQ_READ_UNIQUE, line, request);
        memory.inject.delete(line);
        if (request.poison !== bits)
          fail($sformatf("round %0d: owner got poison %b, expected %b", round, request.poison, bits
               ));
        clusters[owner].store(line, written_beat);
        wait_quiet();
        writes_before = writes_of(line);

        case (round % 3)
          0: begin
            op(reader, REQ_READ_SHARED, line, request);
            wait_quiet();
            expect_value($sformatf("round %0d: memory writes of the shared forward", round),
                         writes_of(line) - writes_before, 1);
            expect_memory_poison($sformatf("round %0d, shared forward", round), line, bits);
            op(reader, REQ_CLEAN_UNIQUE, line, request);
          end
          1: begin
            op(reader, REQ_READ_UNIQUE, line, request);
            wait_quiet();
            expect_value($sformatf("round %0d: memory writes of the unique forward", round),
                         writes_of(line) - writes_before, 0);
          end
          default: begin
            io_read(round % num_io, line);
            wait_quiet();
            expect_value($sformatf("round %0d: memory writes of the I/O read", round), writes_of(
                         line) - writes_before, 1);
            expect_memory_poison($sformatf("round %0d, I/O read of a dirty line", round), line,
                                 bits);
            op(reader, REQ_READ_UNIQUE, line, request);
          end
        endcase
        if (clusters[reader].poison[line] !== bits)
          fail($sformatf(
               "round %0d: reader holds poison %b, expected %b",
               round,
               clusters[reader].poison[line],
               bits
               ));

        clusters[reader].store(line, (bad_beat + 2) % BEATS);
        writes_before = writes_of(line);
        op(reader, REQ_WRITE_BACK, line, request);
        wait_quiet();
        expect_value($sformatf("round %0d: memory writes of the WriteBack", round), writes_of(line
                     ) - writes_before, 1);
        expect_memory_poison($sformatf("round %0d, WriteBack", round), line, bits);
        io_read((round + 1) % num_io, line);
      end
      final_check();
    endtask

    // RESERVATIONS UNDER A FULL TRACKER POOL
    // Slow memory keeps all agent trackers busy. The target cluster holds each granted credit for a
    // while before its re-send, so its new requests reach the head while it holds a reservation.
    // Every retried request must still be served, and every I/O transfer too.
    task automatic test_reserve_starve();
      int          target = 0;
      int unsigned bound = 5000;
      line_t       pool         [$];
      memory.read_latency = 400;
      quiet_limit = 60000;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 12;
        clusters[c].capacity = 8;
      end
      clusters[target].resend_hold = 120;
      start_up();
      for (int i = 0; i < 3000; i++) pool.push_back(random_line());
      all_traffic(160, 30, pool, 20, 0);
      wait_quiet();
      $display(
          "reserve starve: %0d retries, target sent %0d new requests holding a credit, %0d retried, %0d re-sent, longest retry to completion %0d cycles",
          retries, clusters[target].new_while_reserved, clusters[target].retried_while_reserved,
          clusters[target].resent_count, clusters[target].longest_retry_wait);
      $display("reserve starve: %0d I/O transfers open across a retry", io_during_retry);
      if (clusters[target].retried_while_reserved == 0)
        fail("no new request of the target was retried while it held a reservation");
      if (clusters[target].resent_count == 0) fail("no request of the target was re-sent");
      for (int c = 0; c < num_clusters; c++)
        if (clusters[c].longest_retry_wait > bound + clusters[c].resend_hold)
          fail($sformatf(
               "cluster %0d: a retried request took %0d cycles to complete",
               c,
               clusters[c].longest_retry_wait
               ));
      for (int p = 0; p < num_io; p++)
        if (masters[p].longest_wait > bound)
          fail($sformatf("I/O port %0d: a transfer took %0d cycles", p, masters[p].longest_wait));
      if (io_during_retry == 0) fail("no I/O transfer was open while clusters were retried");
      clusters[target].resend_hold = 0;
      final_check();
    endtask

    // NO VICTIM ON A BUSY WAY
    // A ReadUnique of V waits for slow memory while other clusters hit and miss in V's set, so
    // the pseudo-LRU passes over V's way many times. V must never be snooped as a victim, and
    // the requester must be the one forwarded to afterwards.
    task automatic test_victim_busy();
      int unsigned set = 12'h5a3;
      int          requester = 0;
      int          sharer = 1;
      line_t       victim_line = line_in_set(set, 1);
      line_t       held_lines                        [     $];
      bit          victims                           [line_t];
      eh_tb_cl_req request, waiting;
      int unsigned window_start, window_end;
      start_up();
      for (int c = 0; c < num_clusters; c++) clusters[c].log_snoops = 1;

      op(sharer, REQ_READ_SHARED, victim_line, request);
      for (int tag = 2; tag <= NUM_WAYS; tag++) begin
        line_t line = line_in_set(set, tag);
        op(1 + tag % (num_clusters - 1), REQ_READ_SHARED, line, request);
        held_lines.push_back(line);
      end
      wait_quiet();

      memory.latency_of[victim_line] = 8000;
      window_start = cycle;
      waiting = clusters[requester].start(REQ_READ_UNIQUE, victim_line);
      wait_cycles(40);
      for (int miss = 0; miss < 24; miss++) begin
        automatic int c = 1 + miss % (num_clusters - 1);
        automatic line_t line = line_in_set(set, 20 + miss);
        for (int hit = 0; hit < 2 && held_lines.size() > 0; hit++) begin
          line_t present = held_lines[urand_range(0, held_lines.size()-1)];
          int reader = 1 + (miss + hit + 1) % (num_clusters - 1);
          if (clusters[reader].state_of(present) == CST_I && !clusters[reader].busy(present))
            op(reader, REQ_READ_SHARED, present, request);
        end
        op(c, REQ_READ_SHARED, line, request);
        held_lines.push_back(line);
        if (held_lines.size() > NUM_WAYS) held_lines.delete(0);
      end
      window_end = cycle;
      if (waiting.done)
        fail("the ReadUnique of V completed before the other misses, so its way was never busy");
      wait_done(waiting, "ReadUnique of V behind slow memory");
      memory.latency_of.delete(victim_line);

      for (int c = 0; c < num_clusters; c++)
        foreach (clusters[c].snoop_log[i]) begin
          eh_tb_cl_snoop snoop = clusters[c].snoop_log[i];
          if (snoop.line == victim_line && c == requester && snoop.own_open)
            fail($sformatf(
                 "cluster %0d was snooped %s for V in cycle %0d while its ReadUnique was open",
                 c,
                 snoop.op.name(),
                 snoop.arrival
                 ));
          if (snoop.arrival < window_start || snoop.arrival > window_end) continue;
          if (snoop.line != victim_line && snoop.op inside {SNP_INV, SNP_UNIQUE})
            victims[snoop.line] = 1;
        end
      $display("victim busy: %0d victims taken in the set while V was open", victims.num());
      if (victims.num() < 16) fail("fewer than 16 victims were taken while V's way was busy");

      clusters[requester].store(victim_line, 1);
      mark();
      op(sharer, REQ_READ_SHARED, victim_line, request);
      expect_step("ReadShared of V after the busy window", 0, 1, requester, SNP_FWD_SHARED);
      for (int c = 0; c < num_clusters; c++) clusters[c].log_snoops = 0;
      final_check();
    endtask

    // FORWARD WITH ITS RESPONSE LATE AND A REQUEST WAITING
    // The owner sends the forwarded line at once and its SnpResp 400 cycles later. A ReadUnique of
    // the line waits meanwhile and must be served only after the owner's response and the dirty
    // write.
    task automatic test_fwd_wait();
      start_up();
      for (int round = 0; round < 8; round++) begin
        automatic int owner = round % num_clusters;
        automatic int reader = (owner + 1) % num_clusters;
        automatic int next = (owner + 2) % num_clusters;
        automatic line_t line = fresh_line();
        automatic bit dirty = round % 4 != 3;
        eh_tb_cl_req request, reading, waiting;

        op(owner, REQ_READ_UNIQUE, line, request);
        if (dirty) clusters[owner].store(line, round % BEATS);
        clusters[owner].forward_order  = 1;
        clusters[owner].fwd_resp_delay = 400;
        @(negedge ctl.clk);
        reading = clusters[reader].start(round % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
        while (reading.sent_cycle == 0) @(negedge ctl.clk);
        wait_cycles(3);
        waiting = clusters[next].start(REQ_READ_UNIQUE, line);
        wait_done(reading, "forwarded request");
        wait_done(waiting, "ReadUnique waiting behind a forward");
        clusters[owner].forward_order  = 0;
        clusters[owner].fwd_resp_delay = 0;

        if (!clusters[owner].answer_sent.exists(line))
          fail($sformatf("round %0d: the owner never answered a snoop", round));
        else begin
          if (waiting.sent_cycle >= clusters[owner].answer_sent[line])
            fail($sformatf("round %0d: the second request was sent after the owner's answer", round
                 ));
          if (waiting.done_cycle <= clusters[owner].answer_sent[line])
            fail($sformatf(
                 "round %0d: the waiting ReadUnique completed in cycle %0d, before the owner's SnpResp in cycle %0d",
                 round,
                 waiting.done_cycle,
                 clusters[owner].answer_sent[line]
                 ));
        end
        void'(clusters[next].load(line));
      end
      $display("forwards: %0d with the data first", forwards_data_first);
      if (forwards_data_first < 8) fail("a forward did not send its data first");
      final_check();
    endtask

    // I/O READ AND WRITE OF A LINE HELD UNIQUE CLEAN
    task automatic test_io_uclean();
      eh_tb_cl_req request;
      start_up();
      for (int round = 0; round < 2 * num_io; round++) begin
        automatic int owner = round % num_clusters;
        automatic int port = round % num_io;
        automatic line_t line = fresh_line();
        op(owner, REQ_READ_UNIQUE, line, request);
        mark();
        io_read(port, line);
        expect_step("I/O read of a U clean line", 1, 0, owner, SNP_SHARED);
        expect_state("I/O read of a U clean line", owner, line, CST_SC);
        op(owner, REQ_READ_UNIQUE, line, request);
        expect_grant("ReadUnique after the I/O read", request, CST_UC, 0, 1);
        mark();
        io_write(port, line);
        expect_step("I/O write of a U clean line", 0, 1, owner, SNP_INV);
        expect_state("I/O write of a U clean line", owner, line, CST_I);
        if (memory.line_of_image(line) !== golden.get(line))
          fail($sformatf("memory line 0x%07h does not hold the I/O write", line));
        op((owner + 1) % num_clusters, REQ_READ_SHARED, line, request);
        expect_step("ReadShared after the I/O write", 1, 0);
      end
      final_check();
    endtask

    // INVACK RELAY TO A STALLED REQUESTER
    // The requester has one RSP down buffer and returns no credit, so only one of three InvAcks
    // can reach it. The sharers' InvAcks must still be taken at once and the sharers go on.
    task automatic test_relay_stall();
      int          requester = 0;
      eh_tb_cl_req request;
      clusters[requester].rspd_buffers = 1;
      start_up();
      for (int round = 0; round < 4; round++) begin
        automatic line_t line = fresh_line();
        automatic int sharers = num_clusters > 4 ? 3 : num_clusters - 1;
        eh_tb_cl_req reading;
        for (int c = 1; c <= sharers; c++) op(c, REQ_READ_SHARED, line, request);
        wait_quiet();
        clusters[requester].hold_rspd_credits = 1;
        reading = clusters[requester].start(REQ_READ_UNIQUE, line);
        wait_cycles(200);
        if (reading.done)
          fail($sformatf("round %0d: the requester completed without its InvAcks", round));
        for (int c = 1; c <= sharers; c++) begin
          if (!clusters[c].answer_sent.exists(line) || cycle - clusters[c].answer_sent[line] < 32)
            fail($sformatf("round %0d: cluster %0d did not answer its SnpInv in time", round, c));
          else if (clusters[c].rspu_credits != RSP_UP_CREDITS)
            fail($sformatf(
                 "round %0d: cluster %0d holds %0d RSP up credits while the requester is stalled",
                 round,
                 c,
                 clusters[c].rspu_credits
                 ));
          op(c, REQ_READ_SHARED, fresh_line(), request);
        end
        if (reading.done)
          fail($sformatf("round %0d: the requester completed while stalled", round));
        clusters[requester].hold_rspd_credits = 0;
        wait_done(reading, "ReadUnique with InvAcks held up");
        expect_grant("ReadUnique with InvAcks held up", reading, CST_UC, sharers, 1);
        expect_value("InvAcks relayed", reading.inv_acks, sharers);
      end
      final_check();
    endtask

    // WRITEBACK CROSSING A FORWARD, IN A FIXED ORDER
    // Even rounds allocate the forwarded request first, so the WriteData is stale and must not be
    // written. Odd rounds allocate the WriteBack first, which writes, and the request reads memory.
    task automatic test_wb_stale();
      int unsigned stale_before;
      start_up();
      for (int round = 0; round < 16; round++) begin
        automatic int owner = round % num_clusters;
        automatic int reader = (owner + 1 + round / 2 % (num_clusters - 1)) % num_clusters;
        automatic bit forward_first = round % 2 == 0;
        automatic bit unique_read = round % 4 >= 2;
        automatic line_t line = fresh_line();
        automatic int writes_before, reads_before;
        eh_tb_cl_req request, first, second;

        op(owner, REQ_READ_UNIQUE, line, request);
        clusters[owner].store(line, round % BEATS);
        wait_quiet();
        writes_before = writes_of(line);
        reads_before  = reads_of(line);
        stale_before  = clusters[owner].stale_writebacks;
        @(negedge ctl.clk);
        if (forward_first)
          first = clusters[reader].start(unique_read ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
        else first = clusters[owner].start(REQ_WRITE_BACK, line);
        while (first.sent_cycle == 0) @(negedge ctl.clk);
        wait_cycles(2);
        if (forward_first) second = clusters[owner].start(REQ_WRITE_BACK, line);
        else second = clusters[reader].start(unique_read ? REQ_READ_UNIQUE : REQ_READ_SHARED, line);
        wait_done(first, "first of a WriteBack and a forward");
        wait_done(second, "second of a WriteBack and a forward");
        wait_quiet();

        if (forward_first) begin
          expect_value($sformatf("round %0d: stale WriteData", round),
                       clusters[owner].stale_writebacks - stale_before, 1);
          expect_value($sformatf("round %0d: memory writes", round), writes_of(line
                       ) - writes_before, unique_read ? 0 : 1);
          expect_value($sformatf("round %0d: memory reads", round), reads_of(line) - reads_before,
                       0);
        end else begin
          expect_value($sformatf("round %0d: stale WriteData", round),
                       clusters[owner].stale_writebacks - stale_before, 0);
          expect_value($sformatf("round %0d: memory writes", round), writes_of(line
                       ) - writes_before, 1);
          expect_value($sformatf("round %0d: memory reads", round), reads_of(line) - reads_before,
                       1);
        end
        void'(clusters[reader].load(line));
        if (clusters[reader].state_of(line) inside {CST_UC, CST_UD})
          clusters[reader].store(line, 0);
      end
      final_check();
    endtask

    // MISSES ARRIVING TOGETHER
    // Two or three clusters send a filter miss in the same cycle, to one bank or to different
    // banks. Each must reach ARVALID within 6 cycles of its REQ handshake.
    task automatic test_lat_pair();
      int unsigned worst;
      start_up();
      for (int round = 0; round < 24; round++) begin
        automatic int count = 2 + round % 2;
        automatic bit same_bank = round % 4 < 2;
        eh_tb_cl_req requests[$];
        miss_latency.delete();
        @(negedge ctl.clk);
        for (int i = 0; i < count; i++) begin
          line_t line = random_line();
          if (same_bank) line[BANK_W-1:0] = 2'(round);
          else line[BANK_W-1:0] = 2'(round + i);
          requests.push_back(clusters[(round+i)%num_clusters].start(
                             i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line));
        end
        foreach (requests[i]) wait_done(requests[i], "miss sent together with others");
        wait_quiet();
        if (requests[0].sent_cycle != requests[count-1].sent_cycle)
          fail($sformatf("round %0d: the misses were not sent in one cycle", round));
        if (miss_latency.size() != count)
          fail($sformatf(
               "round %0d: %0d ARVALID samples for %0d misses", round, miss_latency.size(), count));
        foreach (miss_latency[i]) if (miss_latency[i] > worst) worst = miss_latency[i];
        if (miss_latency.size() > 0 && miss_latency.max() [0] > 6)
          fail($sformatf(
               "round %0d: %0d misses sent together, one took %0d cycles to ARVALID",
               round,
               count,
               miss_latency.max() [0]
               ));
      end
      $display("MEASURE miss_latency together: max %0d cycles (requirement 6)", worst);
      final_check();
    endtask

`include "eh_tb_tests_err.sv"
`include "eh_tb_tests_scrub.sv"
`include "eh_tb_tests_io.sv"
`include "eh_tb_tests_atomic_random.sv"
`include "eh_tb_tests_axi.sv"
`include "eh_tb_tests_perf.sv"
`include "eh_tb_tests_regs.sv"
`include "eh_tb_tests_slice.sv"
`include "eh_tb_tests_atomic.sv"
`include "eh_tb_tests_cover.sv"
`include "eh_tb_tests_model.sv"
`include "eh_tb_tests_x2.sv"
`include "eh_tb_tests_cover_x2.sv"
`include "eh_tb_tests_link.sv"
`include "eh_tb_tests_fwd_stall.sv"
`include "eh_tb_tests_reset_short.sv"
`include "eh_tb_tests_fence_cut.sv"
  endclass

  eh_tb_tests tests = new();

endpackage
