    // REGISTERS
    localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
    localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
    localparam logic [11:0] REG_TIMEOUT = 12'h040;
    localparam logic [11:0] REG_SCRUB_CTRL = 12'h044;
    localparam logic [11:0] REG_SCRUB_PERIOD = 12'h048;
    localparam logic [11:0] REG_SCRUB_STATUS = 12'h04C;
    localparam logic [11:0] REG_ERR_WAY_CLEAR = 12'h060;
    localparam logic [11:0] REG_ERR_WAY_STATUS = 12'h064;
    localparam logic [11:0] REG_FENCE_STATUS = 12'h080;
    localparam logic [11:0] REG_FENCE_FORCE = 12'h084;
    localparam logic [11:0] REG_READMIT = 12'h088;
    localparam logic [11:0] REG_ERR_CLEAR = 12'h100;
    localparam logic [11:0] REG_FILT_CE_COUNT = 12'h110;
    localparam logic [11:0] REG_FILT_CE_FIRST = 12'h114;
    localparam logic [11:0] REG_FILT_UE_COUNT = 12'h118;
    localparam logic [11:0] REG_FILT_UE_FIRST = 12'h11C;
    localparam logic [11:0] REG_POISON_COUNT = 12'h130;
    localparam logic [11:0] REG_FENCE_COUNT = 12'h148;
    localparam logic [11:0] REG_FENCE_FIRST = 12'h14C;
    localparam logic [11:0] REG_FENCE_LINE = 12'h150;
    localparam logic [11:0] REG_LOST_COUNT = 12'h154;
    localparam logic [11:0] REG_LOST_FIRST = 12'h158;
    localparam logic [11:0] REG_INJ_FILT_TARGET = 12'h180;
    localparam logic [11:0] REG_INJ_FILT_BITS = 12'h184;
    localparam logic [11:0] REG_INJ_LB_TARGET = 12'h188;
    localparam logic [11:0] REG_INJ_LB_BITS = 12'h18C;
    localparam logic [11:0] REG_INJ_CTRL = 12'h190;
    localparam logic [11:0] REG_LB_UE_COUNT = 12'h128;
    localparam logic [11:0] REG_LB_CE_COUNT = 12'h140;
    localparam logic [11:0] REG_LB_CE_FIRST = 12'h144;

    localparam int unsigned IRQ_BIT_CE = 0;
    localparam int unsigned IRQ_BIT_UE = 1;
    localparam int unsigned IRQ_BIT_FENCE = 2;

    // APB ACCESSES
    // A register poll may run beside a sequence that writes registers, so transfers take turns.
    semaphore apb_lock = new(1);
    int unsigned last_setup;  // setup cycle of the last transfer, counted from reset

    task automatic csr_transfer(logic [11:0] address, bit write, logic [31:0] value,
                                output logic [31:0] read_value, output bit error);
      int unsigned waited = 0;
      apb_lock.get(1);
      @(negedge ctl.clk);
      last_setup = cycle + 1 - reset_cycle;
      ctl.psel    <= 1'b1;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= write;
      ctl.paddr   <= address;
      ctl.pwdata  <= value;
      ctl.pstrb   <= write ? 4'hF : 4'h0;
      ctl.pprot   <= '0;
      @(negedge ctl.clk);
      ctl.penable <= 1'b1;
      forever begin
        @(posedge ctl.clk);
        if (ctl.pready === 1'b1 || waited == 16) break;
        waited++;
      end
      read_value = ctl.prdata;
      error = ctl.pslverr === 1'b1 || waited == 16;
      @(negedge ctl.clk);
      ctl.psel    <= 1'b0;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= 1'b0;
      apb_lock.put(1);
    endtask

    task automatic csr_write(logic [11:0] address, logic [31:0] value);
      logic [31:0] ignored;
      bit error;
      csr_transfer(address, 1, value, ignored, error);
      if (error) fail($sformatf("APB write of 0x%08h to 0x%03h failed", value, address));
    endtask

    int unsigned csr_errors;

    // A register that is missing fails every poll of it, so only the first few are reported.
    task automatic csr_read(logic [11:0] address, output logic [31:0] value);
      bit error;
      csr_transfer(address, 0, '0, value, error);
      if (error && csr_errors++ < 8) fail($sformatf("APB read of 0x%03h failed", address));
      else if (error) errors++;
    endtask

    task automatic expect_csr(string what, logic [11:0] address, logic [31:0] mask,
                              logic [31:0] expected);
      logic [31:0] value;
      csr_read(address, value);
      if ((value & mask) !== (expected & mask))
        fail($sformatf("%s: register 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what,
                       address, value, expected, mask));
    endtask

    task automatic wait_csr(string what, logic [11:0] address, logic [31:0] mask,
                            logic [31:0] expected, int unsigned limit);
      logic [31:0] value;
      int unsigned start = cycle;
      do begin
        csr_read(address, value);
        if ((value & mask) === (expected & mask)) return;
      end while (cycle - start < limit);
      fail($sformatf("%s: register 0x%03h reads 0x%08h, not 0x%08h under mask 0x%08h after %0d cycles",
                     what, address, value, expected, mask, limit));
    endtask

    task automatic clear_records();
      csr_write(REG_ERR_CLEAR, 32'hFFFF_FFFF);
      csr_write(REG_IRQ_STATUS, 32'h7);
    endtask

    // FILTER INJECTION
    // The flip is applied at the next write of the set, so a lookup that writes the set must follow.
    task automatic arm_filter(int unsigned set, int unsigned way, bit two);
      csr_write(REG_INJ_FILT_TARGET, 32'(set) | 32'(way) << 12);
      csr_write(REG_INJ_FILT_BITS, two ? (32'd3 | 32'd17 << 8 | 32'd1 << 16) : 32'd5);
      csr_write(REG_INJ_CTRL, 32'd1);
    endtask

    task automatic arm_applied(output bit applied);
      logic [31:0] value;
      csr_read(REG_INJ_CTRL, value);
      applied = !value[0];
    endtask

    // One write of the set that keeps a copy of the kick line cached at all times. A kick that
    // misses in a set with an ERR way is recovered by the other holder's answer, so it never needs
    // a free way and never chooses a victim.
    task automatic kick(line_t line, int first, int second);
      eh_tb_cl_req request;
      bit first_holds = clusters[first].state_of(line) != CST_I;
      bit second_holds = clusters[second].state_of(line) != CST_I;
      if (first_holds && second_holds) op(second, REQ_EVICT, line, request);
      else if (first_holds) op(second, REQ_READ_SHARED, line, request);
      else op(first, REQ_READ_SHARED, line, request);
    endtask

    // Flips two bits of every way of the set in turn. Every line of the set that the kicks do not
    // touch is lost with its way, and at least seven ways end ERR.
    task automatic flip_every_way(int unsigned set, line_t kick_line, int first, int second);
      eh_ref_err_set(set);
      for (int way = 0; way < NUM_WAYS; way++) begin
        bit applied;
        arm_filter(set, way, 1);
        for (int attempt = 0; attempt < 4 && !applied; attempt++) begin
          kick(kick_line, first, second);
          arm_applied(applied);
        end
        if (!applied) fail($sformatf("injection into set 0x%03h way %0d was never applied", set, way));
      end
      kick(kick_line, first, second);
    endtask

    // SOFTWARE ERR CLEAR
    // Every cluster writes back or evicts what it holds, then one clear pass turns the ERR ways into I.
    task automatic flush_caches();
      eh_tb_cl_req requests[$];
      for (int c = 0; c < num_clusters; c++) begin
        line_t lines[$];
        if (clusters[c].hung) continue;
        foreach (clusters[c].state[line]) lines.push_back(line);
        foreach (lines[i]) begin
          eh_tb_cl_req request;
          while (clusters[c].outstanding() >= 8) @(negedge ctl.clk);
          if (clusters[c].busy(lines[i]) || !clusters[c].state.exists(lines[i])) continue;
          request = clusters[c].start(
              clusters[c].state[lines[i]] == CST_UD ? REQ_WRITE_BACK : REQ_EVICT, lines[i]);
          requests.push_back(request);
        end
      end
      foreach (requests[i]) wait_done(requests[i], "flush before the ERR clear");
    endtask

    // A new uncorrectable error during the flush may stand for a line the flush missed, so the
    // sequence is repeated until FILT_UE stays still.
    task automatic clear_err_ways();
      logic [31:0] count_before, count_after;
      for (int round = 0; round < 4; round++) begin
        csr_read(REG_FILT_UE_COUNT, count_before);
        flush_caches();
        csr_write(REG_ERR_WAY_CLEAR, 32'd1);
        wait_cycles(4);
        wait_csr("ERR-way clear pass", REG_ERR_WAY_STATUS, 32'h1, 32'h0, 60000);
        csr_read(REG_FILT_UE_COUNT, count_after);
        if (count_after == count_before) break;
      end
      eh_ref_err_clear();
    endtask

    // TRACKING BROADCASTS
    function int unsigned unique_snoops();
      return total_snoops(SNP_UNIQUE);
    endfunction

    // CORRECTABLE FILTER ERRORS
    // A single-bit flip found by a lookup, then one found by the scrubber alone. Each is counted
    // once, names its set and way, and sets IRQ_STATUS.CE.
    task automatic test_err_ce();
      eh_tb_cl_req request;
      line_t lines[$];
      int unsigned set = 12'h2d4;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write(REG_SCRUB_CTRL, 32'd0);
      for (int tag = 1; tag <= 3; tag++) lines.push_back(line_in_set(set, tag));
      foreach (lines[i]) op(i % num_clusters, REQ_READ_SHARED, lines[i], request);

      // found by a lookup
      clear_records();
      arm_filter(set, 2, 0);
      op((num_clusters - 1), REQ_READ_SHARED, lines[0], request);
      wait_csr("injection applied", REG_INJ_CTRL, 32'h1, 32'h0, 200);
      op((num_clusters - 1), REQ_READ_SHARED, lines[1], request);
      op((num_clusters - 1), REQ_READ_SHARED, lines[2], request);
      expect_csr("FILT_CE count after a lookup", REG_FILT_CE_COUNT, 32'hFFFF, 32'd1);
      expect_csr("FILT_CE first after a lookup", REG_FILT_CE_FIRST, 32'h8000_7FFF,
                 32'h8000_0000 | 32'(set) | 32'd2 << 12);
      expect_csr("IRQ_STATUS.CE after a lookup", REG_IRQ_STATUS, 32'h3, 32'h1);
      for (int c = 0; c < num_clusters - 1; c++)
        foreach (lines[i]) if (clusters[c].state_of(lines[i]) != CST_I) void'(clusters[c].load(lines[i]));

      // fixed in place: further lookups find nothing
      op(0, REQ_EVICT, lines[0], request);
      op(0, REQ_READ_SHARED, lines[0], request);
      expect_csr("FILT_CE count after further lookups", REG_FILT_CE_COUNT, 32'hFFFF, 32'd1);

      // found by the scrubber
      clear_records();
      csr_write(REG_SCRUB_PERIOD, 32'd8);
      arm_filter(set, 5, 0);
      op(1, REQ_EVICT, lines[1], request);
      wait_csr("injection applied", REG_INJ_CTRL, 32'h1, 32'h0, 200);
      csr_write(REG_SCRUB_CTRL, 32'd1);
      wait_csr("scrubber found the flip", REG_FILT_CE_COUNT, 32'hFFFF, 32'd1, 3 * 8 * ROWS);
      expect_csr("FILT_CE first from the scrubber", REG_FILT_CE_FIRST, 32'h8000_7FFF,
                 32'h8000_0000 | 32'(set) | 32'd5 << 12);
      expect_csr("IRQ_STATUS.CE from the scrubber", REG_IRQ_STATUS, 32'h3, 32'h1);
      wait_cycles(2 * 8 * ROWS);
      expect_csr("FILT_CE count a pass later", REG_FILT_CE_COUNT, 32'hFFFF, 32'd1);
      expect_csr("no uncorrectable error", REG_FILT_UE_COUNT, 32'hFFFF, 32'd0);
      op(2, REQ_READ_UNIQUE, lines[1], request);
      clusters[2].store(lines[1], 1);
      expect_csr("FILT_CE count after a lookup of the scrubbed set", REG_FILT_CE_COUNT, 32'hFFFF,
                 32'd1);
      final_check();
    endtask

    // UNCORRECTABLE FILTER ERRORS
    // Each round holds two dirty and two shared lines in one set, loses every way of the set to
    // double-bit flips, and reads the lines back from other agents. Every read must come back by
    // the broadcast with the golden value.
    task automatic test_err_ue();
      eh_tb_cl_req request;
      int unsigned dirty_recovered, clean_recovered;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      for (int round = 0; round < 2; round++) begin
        automatic int unsigned set = 12'h31a + round * 12'h101;
        automatic line_t kick_line = line_in_set(set, 1);
        automatic int owner = 0;
        automatic int sharer = 1;
        automatic int first = 2;
        automatic int second = 3;
        line_t dirty[$], clean[$];
        for (int i = 0; i < 2; i++) begin
          dirty.push_back(line_in_set(set, 2 + i));
          clean.push_back(line_in_set(set, 4 + i));
        end
        foreach (dirty[i]) begin
          op(owner, REQ_READ_UNIQUE, dirty[i], request);
          clusters[owner].store(dirty[i], i);
        end
        foreach (clean[i]) begin
          op(sharer, REQ_READ_SHARED, clean[i], request);
          op(owner, REQ_READ_SHARED, clean[i], request);
        end
        op(first, REQ_READ_SHARED, kick_line, request);
        clear_records();
        flip_every_way(set, kick_line, first, second);
        expect_csr("FILT_UE record", REG_FILT_UE_FIRST, 32'h8000_0FFF, 32'h8000_0000 | 32'(set));
        expect_csr("IRQ_STATUS.UE", REG_IRQ_STATUS, 32'h2, 32'h2);

        // the dirty copies come back from the owner, the clean ones from memory
        foreach (dirty[i]) begin
          int unsigned previous = unique_snoops();
          if (i == 0) op(second, REQ_READ_SHARED, dirty[i], request);
          else io_read(0, dirty[i]);
          if (unique_snoops() == previous)
            fail($sformatf("round %0d: dirty line 0x%07h was read without a broadcast", round,
                           dirty[i]));
          else dirty_recovered++;
        end
        foreach (clean[i]) begin
          int unsigned previous = unique_snoops();
          if (i == 0) op(second, REQ_READ_UNIQUE, clean[i], request);
          else io_read(num_io - 1, clean[i]);
          if (unique_snoops() == previous)
            fail($sformatf("round %0d: shared line 0x%07h was read without a broadcast", round,
                           clean[i]));
          else clean_recovered++;
        end

        // every later read matches the golden memory
        foreach (dirty[i]) op((first + i) % num_clusters, REQ_READ_SHARED, dirty[i], request);
        foreach (clean[i]) op(owner, REQ_READ_SHARED, clean[i], request);
        for (int c = 0; c < num_clusters; c++)
          foreach (clusters[c].state[line]) void'(clusters[c].load(line));
        clear_err_ways();
      end
      $display("err_ue: %0d dirty and %0d shared lines recovered by broadcasts", dirty_recovered,
               clean_recovered);
      final_check();
    endtask

    // CORNER CASES OF THE BROADCAST
    task automatic test_err_corner();
      eh_tb_cl_req request;
      int unsigned set = 12'h0c7;
      line_t kick_line = line_in_set(set, 1);
      line_t shared_line = line_in_set(set, 2);
      line_t written = line_in_set(set, 3);
      line_t evicted = line_in_set(set, 4);
      line_t later = line_in_set(set, 5);
      int unsigned previous, snooped;
      int requester = 1;
      int sharer = 0;
      int owner = num_clusters - 1;
      int leaver = 3 % num_clusters;
      start_up();
      op(sharer, REQ_READ_SHARED, shared_line, request);
      op(requester, REQ_READ_SHARED, shared_line, request);
      op(owner, REQ_READ_UNIQUE, written, request);
      clusters[owner].store(written, 3);
      op(2, REQ_READ_SHARED, kick_line, request);
      flip_every_way(set, kick_line, 2, 3 % num_clusters);

      // CleanUnique of a line lost with its way is answered with CompData
      previous = unique_snoops();
      snooped = snoops_of(requester, SNP_UNIQUE);
      op(requester, REQ_CLEAN_UNIQUE, shared_line, request);
      expect_grant("CleanUnique in an ERR set", request, CST_UC, 0, 1);
      if (snoops_of(requester, SNP_UNIQUE) == snooped)
        fail("the CleanUnique's broadcast did not include its requester");
      if (unique_snoops() - previous < num_clusters)
        fail($sformatf("CleanUnique broadcast reached %0d clusters", unique_snoops() - previous));
      clusters[requester].store(shared_line, 0);

      // WriteBack that misses in the set writes its data and releases no ERR way
      previous = memory.writes_of.exists(written) ? memory.writes_of[written] : 0;
      op(owner, REQ_WRITE_BACK, written, request);
      wait_quiet();
      if ((memory.writes_of.exists(written) ? memory.writes_of[written] : 0) != previous + 1)
        fail("the WriteBack into the ERR set did not write memory");
      previous = unique_snoops();
      op(2, REQ_READ_SHARED, written, request);
      if (unique_snoops() == previous) fail("a miss after the WriteBack found no ERR way");
      void'(clusters[2].load(written));

      // Evict still in the eviction buffer answers not held and releases nothing. The leaver sees
      // its RSP down messages 400 cycles late, so the home has closed the Evict long before.
      op(leaver, REQ_READ_UNIQUE, evicted, request);
      begin
        eh_tb_cl_req evict, reading;
        clusters[leaver].rspd_delay = 400;
        evict = clusters[leaver].start(REQ_EVICT, evicted);
        wait_cycles(60);
        snooped = snoops_of(leaver, SNP_UNIQUE);
        reading = clusters[requester].start(REQ_READ_SHARED, evicted);
        wait_done(reading, "read of a line in an Evict buffer");
        if (snoops_of(leaver, SNP_UNIQUE) == snooped || evict.done)
          fail("the broadcast did not meet the Evict in its eviction buffer");
        clusters[leaver].rspd_delay = 0;
        wait_done(evict, "Evict held in its buffer");
        void'(clusters[requester].load(evicted));
      end
      previous = unique_snoops();
      op(2, REQ_READ_SHARED, later, request);
      if (unique_snoops() == previous) fail("an answer from an Evict buffer released an ERR way");
      clear_err_ways();
      final_check();
    endtask

    // EVERY FREE WAY OF A SET ERR
    // Seven misses hold seven ways of a set with ERR ways behind 30,000-cycle memory reads, so the
    // last ERR way is the only way not busy. Two more misses broadcast, find no holder and park
    // until the software clear sequence frees them, long before the held reads return.
    task automatic test_err_allway();
      eh_tb_cl_req request;
      eh_tb_cl_req holding[$], parked[$];
      int unsigned set = 12'h5e3;
      line_t kick_line = line_in_set(set, 1);
      logic [31:0] value;
      quiet_limit = 40000;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      op(0, REQ_READ_SHARED, kick_line, request);
      flip_every_way(set, kick_line, 0, 1);
      clear_records();
      for (int i = 0; i < NUM_WAYS - 1; i++) begin
        line_t line = line_in_set(set, 10 + i);
        memory.latency_of[line] = 30000;
        holding.push_back(clusters[(2 + i) % num_clusters].start(REQ_READ_UNIQUE, line));
        wait_cycles(60);
      end
      for (int i = 0; i < 2; i++)
        parked.push_back(clusters[i].start(REQ_READ_SHARED, line_in_set(set, 20 + i)));
      wait_cycles(600);
      foreach (parked[i]) if (parked[i].done) fail("a miss completed with only the last ERR way free");
      expect_csr("ERR_WAY_STATUS.PARKED", REG_ERR_WAY_STATUS, 32'h2, 32'h2);
      expect_csr("IRQ_STATUS.UE", REG_IRQ_STATUS, 32'h2, 32'h2);

      // the documented sequence: flush, clear, wait for the pass, repeat while FILT_UE moves
      clear_err_ways();
      foreach (parked[i]) wait_done(parked[i], "lookup parked on the last ERR way");
      foreach (holding[i])
        if (holding[i].done) fail("the parked misses went on only after a held read closed");
      csr_read(REG_ERR_WAY_STATUS, value);
      if (value[1]) fail("ERR_WAY_STATUS.PARKED still set after the clear");
      foreach (parked[i])
        if (clusters[i].state_of(line_in_set(set, 20 + i)) != CST_I)
          void'(clusters[i].load(line_in_set(set, 20 + i)));
      foreach (holding[i]) wait_done(holding[i], "read held behind a long memory access");
      for (int i = 0; i < NUM_WAYS - 1; i++) begin
        line_t line = line_in_set(set, 10 + i);
        memory.latency_of.delete(line);
        clusters[(2 + i) % num_clusters].store(line, i % BEATS);
      end
      final_check();
    endtask

    // RANDOM TRAFFIC WITH FILTER ERRORS
    // Correctable and uncorrectable flips go into the traffic's sets at a steady rate. A miss
    // that parks on an all-ERR set is released by the software clear after each burst.
    task automatic test_err_random();
      line_t pool[$];
      int unsigned sets[$];
      int unsigned injected_ue, injected_ce, broadcasts;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = urand_range(2, 6);
        clusters[c].capacity = urand_range(8, 24);
      end
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write(REG_SCRUB_PERIOD, 32'd8);
      for (int i = 0; i < 8; i++) sets.push_back(urand_range(0, NUM_SETS - 1));
      foreach (sets[i]) for (int tag = 1; tag <= 4; tag++) pool.push_back(line_in_set(sets[i], tag));
      for (int burst = 0; burst < 4; burst++) begin
        fork
          all_traffic(120, 30, pool, 30, 3);
          begin
            while (!stop && injected_ue + injected_ce < 8 * (burst + 1)) begin
              int unsigned set = sets[urand_range(0, sets.size() - 1)];
              bit two = chance(40);
              bit applied;
              wait_cycles(urand_range(200, 600));
              arm_filter(set, urand_range(0, NUM_WAYS - 1), two);
              if (two) eh_ref_err_set(set);
              for (int poll = 0; poll < 40 && !applied; poll++) begin
                wait_cycles(50);
                arm_applied(applied);
              end
              if (two) injected_ue++;
              else injected_ce++;
            end
          end
        join
        wait_quiet();
        clear_err_ways();
        broadcasts = unique_snoops();
      end
      $display("err_random: %0d correctable and %0d uncorrectable flips armed, %0d SnpUnique sent",
               injected_ce, injected_ue, broadcasts);
      if (injected_ue == 0 || broadcasts == 0) fail("no broadcast recovery was exercised");
      final_check();
    endtask

    // BACK-INVALIDATION OF A DIRTY LINE WHILE A READ WAITS
    // Every way of the set holds a dirty line whose owner answers snoops 300 cycles late, so the
    // victim of the next miss is dirty and slow. The miss must not wait for the victim's snoop, and
    // a read of the victim's line must get the written-back data.
    task automatic test_victim_dirty();
      eh_tb_cl_req request, reading, victim_read;
      int unsigned set = 12'h4b2;
      line_t lines[$];
      int owner_of[line_t];
      int unsigned fast, rounds_seen;
      start_up();
      for (int round = 0; round < 4; round++) begin
        automatic line_t fresh = line_in_set(set, 40 + round);
        automatic int reader = round % num_clusters;
        line_t victim;
        bit found;
        for (int i = lines.size() - 1; i >= 0; i--)
          if (clusters[owner_of[lines[i]]].state_of(lines[i]) != CST_UD) lines.delete(i);
        for (int way = lines.size(); way < NUM_WAYS; way++) begin
          automatic line_t line = line_in_set(set, 1 + round * NUM_WAYS + way);
          automatic int owner = 1 + way % (num_clusters - 1);
          if (owner == reader) owner = (owner + 1) % num_clusters;
          op(owner, REQ_READ_UNIQUE, line, request);
          clusters[owner].store(line, way % BEATS);
          lines.push_back(line);
          owner_of[line] = owner;
        end
        for (int c = 0; c < num_clusters; c++) clusters[c].snoop_wait = 300;
        reading = clusters[reader].start(REQ_READ_SHARED, fresh);
        wait_done(reading, "read that needs a victim");
        if (reading.done && reading.done_cycle - reading.sent_cycle < 200) fast++;
        for (int c = 0; c < num_clusters; c++) clusters[c].snoop_wait = 0;
        wait_quiet();
        foreach (lines[i])
          if (clusters[owner_of[lines[i]]].state_of(lines[i]) == CST_I && !found) begin
            victim = lines[i];
            found  = 1;
            lines.delete(i);
          end
        if (!found) begin
          fail($sformatf("round %0d: no line of the full set was back-invalidated", round));
          continue;
        end
        rounds_seen++;
        victim_read = clusters[(reader + 1) % num_clusters].start(REQ_READ_SHARED, victim);
        wait_done(victim_read, "read of the victim's line");
        void'(clusters[(reader + 1) % num_clusters].load(victim));
        void'(clusters[reader].load(fresh));
        op(reader, REQ_EVICT, fresh, request);
        op((reader + 1) % num_clusters, REQ_EVICT, victim, request);
        wait_quiet();
      end
      $display("victim_dirty: %0d of %0d misses done before the dirty victim's slow snoop answer",
               fast, rounds_seen);
      if (fast != rounds_seen) fail("a miss waited for its dirty victim's snoop answer");
      final_check();
    endtask

    // FENCING
    function bit [7:0] fenced_mask(logic [31:0] status);
      return status[7:0];
    endfunction

    task automatic wait_fenced(int cluster, int unsigned limit, output int unsigned seen);
      logic [31:0] status;
      int unsigned start = cycle;
      seen = 0;
      do begin
        csr_read(REG_FENCE_STATUS, status);
        if (status[cluster]) begin
          seen = cycle;
          if (clusters[cluster].hung) clusters[cluster].fence_seen = seen;
          return;
        end
      end while (cycle - start < limit);
      fail($sformatf("cluster %0d was not fenced within %0d cycles", cluster, limit));
    endtask

    task automatic expect_fence_record(string what, int cluster, int cause);
      logic [31:0] status;
      csr_read(REG_FENCE_STATUS, status);
      if (fenced_mask(status) != 8'(1 << cluster))
        fail($sformatf("%s: FENCE_STATUS.FENCED 0x%02h, expected only cluster %0d", what,
                       fenced_mask(status), cluster));
      expect_csr({what, ": ERR_FENCE count"}, REG_FENCE_COUNT, 32'hFFFF, 32'd1);
      expect_csr({what, ": ERR_FENCE first"}, REG_FENCE_FIRST, cause < 0 ? 32'h8000_0007 : 32'h8000_0077,
                 32'h8000_0000 | 32'(cluster) | 32'(cause) << 4);
      expect_csr({what, ": IRQ_STATUS.FENCE"}, REG_IRQ_STATUS, 32'h4, 32'h4);
    endtask

    // The sweep must be done before the cluster comes back with an empty cache. The cluster model
    // restarts before the write, so no credit the home returns on re-admission is missed.
    task automatic readmit_cluster(int cluster, output int unsigned swept);
      logic [31:0] status;
      // every slice sweeps on its own, and READMIT only arms the cluster until every slice has it
      for (int slice = 0; slice < NUM_SLICES; slice++)
        wait_csr_at(slice, "sweep done", REG_FENCE_STATUS, 32'(1) << (16 + cluster),
                    32'(1) << (16 + cluster), 60000);
      swept = cycle;
      clusters[cluster].readmit();
      csr_write_slices(REG_READMIT, 32'(1) << cluster);
      wait_cycles(64);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        csr_read_at(slice, REG_FENCE_STATUS, status);
        if (status[cluster])
          fail($sformatf("cluster %0d still fenced in slice %0d after READMIT", cluster, slice));
      end
    endtask

    task automatic readmitted_traffic(int cluster);
      eh_tb_cl_req request;
      for (int i = 0; i < 4; i++) begin
        line_t line = fresh_line();
        op(cluster, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line, request);
        if (!request.done) fail($sformatf("re-admitted cluster %0d got no answer", cluster));
        else void'(clusters[cluster].load(line));
        if (i % 2) clusters[cluster].store(line, 0);
      end
    endtask

    // The test knows that a request's lookup made the hung cluster the owner, so the line is lost.
    function void settle_lost(int cluster, line_t line);
      if (!clusters[cluster].maybe_lost.exists(line)) return;
      clusters[cluster].maybe_lost.delete(line);
      golden.set_line(line, golden.get(line), 4'hF);
    endfunction

    // One Evict of a clean unique line, with the cluster stopped as the REQ leaves and a forced fence
    // whose first cycle is lead + 1 cycles after the REQ handshake in a quiet home. The fence may drop
    // the REQ, fall between its allocation and its lookup, or come after the lookup. Only a lookup
    // after the fence writes the line poisoned at once, because the sweep reaches set 0xE00 and above
    // only after 10,000 cycles or more.
    task automatic evict_across_fence(int hung, int healthy, int unsigned lead, output bit looked_up_after);
      eh_tb_cl_req request, evict;
      line_t line = line_in_set(12'hE00 + lead, 14'h1E5);
      int unsigned fence_cycle, poisoned_cycle = 0;
      op(hung, REQ_READ_UNIQUE, line, request);
      wait_quiet();
      clear_records();
      fork
        begin
          wait_cycles(2);
          evict = clusters[hung].start(REQ_EVICT, line);
          while (evict.sent_cycle == 0) @(negedge ctl.clk);
          clusters[hung].hang_at = HANG_NOW;
        end
        begin
          wait_cycles(lead);
          csr_write(REG_FENCE_FORCE, 32'(1) << hung);
          fence_cycle = last_setup + reset_cycle + 3;
        end
      join
      while (cycle < fence_cycle + 300) begin
        if (poisoned_cycle == 0 && memory.poison_of_image(line) == 4'hF) poisoned_cycle = cycle;
        @(negedge ctl.clk);
      end
      looked_up_after = poisoned_cycle != 0;
      $display("fence_hang case 7: Evict REQ in cycle %0d, first fenced cycle %0d, %s", evict.sent_cycle,
               fence_cycle, looked_up_after ? $sformatf("line written poisoned in cycle %0d", poisoned_cycle) :
               "no poisoned write within 300 cycles");

      // the golden memory settles the line at the first sight of it
      wait_fenced(hung, 200, fence_cycle);
      wait_csr("sweep done", REG_FENCE_STATUS, 32'(1) << (16 + hung), 32'(1) << (16 + hung), 60000);
      op(healthy, REQ_READ_SHARED, line, request);
      void'(clusters[healthy].load(line));
      op(healthy, REQ_EVICT, line, request);
    endtask

    // HUNG CLUSTERS, ONE CASE AT A TIME
    // Each case hangs one cluster at one point. Only that cluster may be fenced, with the expected
    // cause, and every healthy request must complete. The cluster is re-admitted after each case.
    task automatic test_fence_hang();
      int only;
      int unsigned seen, swept;
      if (!$value$plusargs("fence_case=%d", only)) only = -1;
      clusters[0].rspd_buffers = 1;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write(REG_TIMEOUT, 32'd512);
      for (int index = 0; index < 8; index++) begin
        eh_tb_cl_req request, first, second;
        line_t line = fresh_line();
        line_t other = fresh_line();
        int hung = 1 + index % (num_clusters - 1);
        int healthy = (hung + 1) % num_clusters;
        int third = (hung + 2) % num_clusters;
        int cause;
        if (only >= 0 && index != only) continue;
        clear_records();
        case (index)
          // sharer hangs while a CleanUnique and a ReadUnique wait for its InvAck
          0: begin
            cause = 0;
            op(hung, REQ_READ_SHARED, line, request);
            op(healthy, REQ_READ_SHARED, line, request);
            op(third, REQ_READ_SHARED, line, request);
            op(hung, REQ_READ_SHARED, other, request);
            clusters[hung].hang_at = HANG_SNOOP;
            first  = clusters[healthy].start(REQ_CLEAN_UNIQUE, line);
            second = clusters[third].start(REQ_READ_UNIQUE, other);
            wait_done(first, "CleanUnique waiting for a hung sharer");
            wait_done(second, "ReadUnique waiting for a hung sharer");
            clusters[healthy].store(line, 1);
            clusters[third].store(other, 2);
          end

          // owner hangs after two beats of its FwdData
          1: begin
            cause = 0;
            op(hung, REQ_READ_UNIQUE, line, request);
            clusters[hung].store(line, 3);
            clusters[hung].forward_order = 1;
            clusters[hung].hang_beats = 2;
            clusters[hung].hang_at = HANG_FORWARD;
            op(healthy, REQ_READ_SHARED, line, first);
            if (first.poison != 4'b1100)
              fail($sformatf("forward cut after two beats delivered poison %b", first.poison));
            clusters[hung].forward_order = 0;
          end

          // requester hangs before its CompAck, and a reader of its line waits behind it
          2: begin
            cause = 1;
            op(third, REQ_READ_SHARED, line, request);
            clusters[hung].hang_at = HANG_COMP_ACK;
            first = clusters[hung].start(REQ_READ_UNIQUE, line);
            wait_cycles(200);
            second = clusters[healthy].start(REQ_READ_SHARED, line);
            wait_done(second, "read behind a requester that never sends CompAck");
          end

          // requester hangs with its one RSP down buffer full while three sharers answer
          3: begin
            cause = 2;
            hung = 0;
            for (int c = 1; c < 4; c++) op(c, REQ_READ_SHARED, line, request);
            first = clusters[hung].start(REQ_READ_UNIQUE, line);
            while (first.sent_cycle == 0) @(negedge ctl.clk);
            clusters[hung].hang_at = HANG_NOW;
            wait_cycles(100);
            for (int c = 1; c < 4; c++)
              if (!clusters[c].answer_sent.exists(line))
                fail($sformatf("sharer %0d did not answer while the requester hung", c));
            settle_lost(hung, line);
            op(1, REQ_READ_SHARED, other, request);
            wait_fenced(hung, 8000, seen);
            second = clusters[2].start(REQ_READ_SHARED, line);
            wait_done(second, "read of the hung requester's line");
          end

          // WriteBack whose data never comes
          4: begin
            cause = 1;
            op(hung, REQ_READ_UNIQUE, line, request);
            clusters[hung].store(line, 1);
            clusters[hung].hang_at = HANG_WRITE_DATA;
            first = clusters[hung].start(REQ_WRITE_BACK, line);
            wait_cycles(100);
            second = clusters[healthy].start(REQ_READ_SHARED, line);
            wait_done(second, "read behind a WriteBack without data");
          end

          // retried requester hangs after its PCrdGrant, so only its reservation waits on it
          5: begin
            eh_tb_cl_req reads[$];
            int unsigned start = cycle;
            cause = -1;
            memory.read_latency = 600;
            clusters[hung].resend_hold = 1000000;
            for (int c = 0; c < num_clusters; c++)
              if (c != hung)
                for (int i = 0; i < 32 / (num_clusters - 1) + 2; i++)
                  reads.push_back(clusters[c].start(REQ_READ_SHARED, fresh_line()));
            wait_cycles(20);
            for (int i = 0; i < 4; i++) void'(clusters[hung].start(REQ_READ_SHARED, fresh_line()));
            while (clusters[hung].grant_cycles.size() == 0 && cycle - start < 20000)
              @(negedge ctl.clk);
            if (clusters[hung].grant_cycles.size() == 0)
              fail("the retried requester was never granted a credit");
            clusters[hung].hang_at = HANG_NOW;
            foreach (reads[i]) wait_done(reads[i], "read while a reservation is held by a hung cluster");
            memory.read_latency = 24;
            clusters[hung].resend_hold = 0;
          end

          // Atomic granted but its operand never sent. The snoops still go out and the owner's dirty
          // line is written as it was, with no operation, while others use the line and other lines.
          6: begin
            eh_tb_cl_req others[$];
            logic [31:0] value;
            int unsigned start = cycle;
            cause = 1;
            op(healthy, REQ_READ_UNIQUE, line, request);
            clusters[healthy].store(line, 0);
            clusters[hung].hang_at = HANG_OPERAND;
            first = clusters[hung].start_atomic(line, 8, ATOM_ADD, 1, 128'(64'h0123_4567_89AB_CDEF));
            while (!clusters[hung].hung && cycle - start < 4000) @(negedge ctl.clk);
            if (!clusters[hung].hung) fail("the atomic was never granted, so its requester never hung");
            second = clusters[third].start(REQ_READ_SHARED, line);
            for (int c = 0; c < num_clusters; c++)
              if (c != hung)
                for (int i = 0; i < 3; i++)
                  others.push_back(clusters[c].start(i == 1 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line()));
            wait_fenced(hung, 8000, seen);
            csr_read(REG_FENCE_LINE, value);
            if (value[25:0] != line)
              fail($sformatf("ERR_FENCE_LINE 0x%07h, expected the atomic's line 0x%07h", value[25:0], line));
            wait_done(second, "read of the line behind an atomic without its operand");
            foreach (others[i]) wait_done(others[i], "request of another line while an operand is withheld");
            expect_state("atomic without its operand", healthy, line, CST_I);
            if (memory.line_of_image(line) !== golden.get(line))
              fail("memory does not hold the owner's line after the atomic without its operand");
            op(healthy, REQ_READ_UNIQUE, line, request);
            clusters[healthy].store(line, 1);
            io_read(0, line);
          end

          // A hung cluster's Evict looked up after its fence writes the line poisoned. The fence is
          // forced at a range of leads, and at least one must fall between allocation and lookup.
          7: begin
            int unsigned hits = 0;
            bit after;
            cause = 3;
            for (int unsigned lead = 0; lead < 8; lead++) begin
              evict_across_fence(hung, healthy, lead, after);
              hits += after;
              if (lead < 7) readmit_cluster(hung, swept);
            end
            if (hits == 0) fail("no Evict of a hung cluster was looked up after its fence");
          end
        endcase
        wait_fenced(hung, 8000, seen);
        if (!clusters[hung].hung) fail($sformatf("case %0d: cluster %0d never hung", index, hung));
        expect_fence_record($sformatf("case %0d", index), hung, cause);
        $display("fence_hang case %0d: cluster %0d hung in cycle %0d, fenced by cycle %0d, %0d flits after the hang",
                 index, hung, clusters[hung].hang_cycle, seen, clusters[hung].down_after_hang);
        for (int c = 0; c < num_clusters; c++)
          if (c != hung) foreach (clusters[c].state[held]) void'(clusters[c].load(held));
        readmit_cluster(hung, swept);
        readmitted_traffic(hung);
        csr_write(REG_IRQ_STATUS, 32'h7);
      end
      final_check();
    endtask

    // A FENCED CLUSTER WITH DIRTY LINES
    task automatic test_fence_dirty();
      eh_tb_cl_req request;
      line_t unique_lines[$], shared_lines[$], others[$];
      int fenced = 2 % num_clusters;
      int reader = 0;
      int unsigned seen, swept;
      logic [31:0] value;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write(REG_TIMEOUT, 32'd256);
      for (int i = 0; i < 14; i++) begin
        line_t line = fresh_line();
        op(fenced, REQ_READ_UNIQUE, line, request);
        if (i < 10) clusters[fenced].store(line, i % BEATS);
        unique_lines.push_back(line);
      end
      for (int i = 0; i < 4; i++) begin
        line_t line = fresh_line();
        op(fenced, REQ_READ_SHARED, line, request);
        op(1, REQ_READ_SHARED, line, request);
        shared_lines.push_back(line);
      end
      for (int i = 0; i < 6; i++) begin
        line_t line = fresh_line();
        op(1 + i % (num_clusters - 1) == fenced ? 1 : 1 + i % (num_clusters - 1), REQ_READ_UNIQUE,
           line, request);
        others.push_back(line);
      end
      for (int c = 0; c < num_clusters; c++)
        foreach (clusters[c].state[line])
          if (clusters[c].state[line] inside {CST_UC, CST_UD} && c != fenced) clusters[c].store(line, 1);
      clear_records();
      clusters[fenced].hang_at = HANG_NOW;
      wait_cycles(4);
      if (clusters[fenced].lost_lines.num() != unique_lines.size())
        fail($sformatf("%0d lines marked lost, expected %0d", clusters[fenced].lost_lines.num(),
                       unique_lines.size()));

      // the first read waits on the hung owner until the fence
      op(reader, REQ_READ_SHARED, unique_lines[0], request);
      wait_fenced(fenced, 4000, seen);
      expect_fence_record("fence_dirty", fenced, 0);
      if (request.poison != 4'hF) fail("read of a lost line was not poisoned");
      for (int i = 1; i < 7; i++) op(reader, REQ_READ_SHARED, unique_lines[i], request);
      readmit_cluster(fenced, swept);
      for (int i = 7; i < unique_lines.size(); i++) io_read(0, unique_lines[i]);
      foreach (shared_lines[i]) op(reader, REQ_READ_UNIQUE, shared_lines[i], request);
      foreach (others[i]) op(reader, REQ_READ_SHARED, others[i], request);
      for (int c = 0; c < num_clusters; c++) foreach (clusters[c].state[held]) void'(clusters[c].load(held));
      expect_csr("ERR_LOST count", REG_LOST_COUNT, 32'hFFFF, unique_lines.size());
      csr_read(REG_LOST_COUNT + 12'h4, value);
      if (value[25:0] != unique_lines[0]) fail($sformatf("ERR_LOST first line 0x%07h, expected 0x%07h",
                                                         value[25:0], unique_lines[0]));
      $display("fence_dirty: %0d lines lost, sweep done %0d cycles after the fence", unique_lines.size(),
               swept - seen);
      readmitted_traffic(fenced);
      foreach (unique_lines[i]) op(fenced, REQ_READ_SHARED, unique_lines[i], request);
      final_check();
    endtask

    // RANDOM TRAFFIC WITH A CLUSTER HANGING
    // Traffic skips lines whose fate the hang left open until the sweep has settled them.
    bit blocked[line_t];

    task automatic guarded_traffic(int c, int unsigned count, line_t pool[$], int unsigned gap);
      eh_tb_cluster cluster = clusters[c];
      for (int unsigned n = 0; n < count && !stop && !cluster.hung; n++) begin
        line_t line;
        cache_state_e current;
        int unsigned roll;
        wait_cycles(urand_range(1, gap + 1));
        while (cluster.outstanding() >= cluster.max_outstanding && !stop && !cluster.hung)
          @(negedge ctl.clk);
        if (stop || cluster.hung) break;
        if (cluster.held_lines() > cluster.capacity && make_room(c)) continue;
        line = pool[urand_range(0, pool.size()-1)];
        if (cluster.busy(line) || blocked.exists(line)) continue;
        current = cluster.state_of(line);
        roll = urand_range(0, 99);
        case (current)
          CST_I: void'(cluster.start(roll < 50 ? REQ_READ_SHARED : REQ_READ_UNIQUE, line));
          CST_SC: begin
            if (roll < 40) void'(cluster.load(line));
            else if (roll < 65) void'(cluster.start(REQ_CLEAN_UNIQUE, line));
            else if (roll < 75) void'(cluster.start(REQ_READ_UNIQUE, line));
            else drop_shared(c, line);
          end
          CST_UC: begin
            if (cluster.poison[line] != 0 || roll < 10) void'(cluster.load(line));
            else if (roll < 70) cluster.store(line, urand_range(0, BEATS - 1));
            else void'(cluster.start(REQ_EVICT, line));
          end
          default: begin
            if (roll < 10) void'(cluster.load(line));
            else if (roll < 50) cluster.store(line, urand_range(0, BEATS - 1));
            else void'(cluster.start(REQ_WRITE_BACK, line));
          end
        endcase
      end
    endtask

    task automatic guarded_io(int p, int unsigned count, line_t pool[$], int unsigned gap);
      eh_tb_io_master master = masters[p];
      for (int unsigned n = 0; n < count && !stop; n++) begin
        line_t line;
        wait_cycles(urand_range(1, gap + 1));
        while (master.open_count >= master.max_outstanding && !stop) @(negedge ctl.clk);
        if (stop) break;
        line = pool[urand_range(0, pool.size()-1)];
        if (blocked.exists(line)) continue;
        if (chance(30) && master.can_write(line) && golden.get_poison(line) == 0)
          void'(master.start_write(line, urand_range(0, 15)));
        else void'(master.start_read(line, urand_range(0, 15)));
      end
    endtask

    task automatic guarded_all(int unsigned cluster_ops, int unsigned io_ops, line_t pool[$]);
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          guarded_traffic(index, cluster_ops, pool, 3);
        join_none
      end
      for (int p = 0; p < num_io; p++) begin
        automatic int index = p;
        fork
          guarded_io(index, io_ops, pool, 6);
        join_none
      end
      wait fork;
    endtask

    task automatic wait_healthy_quiet(int skip);
      int unsigned start = cycle;
      int calm = 0;
      while (calm < 32 && cycle - start < quiet_limit) begin
        bit idle = memory.idle();
        @(negedge ctl.clk);
        for (int c = 0; c < num_clusters; c++) if (c != skip && !clusters[c].idle()) idle = 0;
        for (int p = 0; p < num_io; p++) if (!masters[p].idle()) idle = 0;
        calm = idle ? calm + 1 : 0;
      end
      if (calm < 32) begin
        fail($sformatf("healthy traffic did not drain in %0d cycles", quiet_limit));
        report_open();
      end
    endtask

    task automatic test_fence_random();
      line_t pool[$];
      int hung = urand_range(0, num_clusters - 1);
      hang_point_e points[4] = '{HANG_NOW, HANG_SNOOP, HANG_COMP_ACK, HANG_FORWARD};
      int unsigned seen, swept, start;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = urand_range(2, 6);
        clusters[c].capacity = urand_range(6, 20);
      end
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write(REG_TIMEOUT, 32'd300);
      for (int i = 0; i < 40; i++) pool.push_back(random_line());
      for (int tag = 1; tag <= 10; tag++) pool.push_back(line_in_set(12'h6a9, tag));
      fork
        guarded_all(300, 60, pool);
        begin
          wait_cycles(urand_range(2000, 4000));
          clusters[hung].hang_beats = urand_range(0, BEATS - 1);
          clusters[hung].hang_at = points[urand_range(0, 3)];
          $display("fence_random: cluster %0d armed to hang at %s", hung,
                   clusters[hung].hang_at.name());
          start = cycle;
          while (!clusters[hung].hung && cycle - start < 5000) @(negedge ctl.clk);
          if (!clusters[hung].hung) clusters[hung].hang_at = HANG_NOW;
          @(negedge ctl.clk);
          foreach (clusters[hung].maybe_lost[line]) blocked[line] = 1;
        end
      join
      wait_healthy_quiet(hung);

      // a hung cluster that nothing waits on is fenced by software
      begin
        logic [31:0] status;
        csr_read(REG_FENCE_STATUS, status);
        if (!status[hung]) begin
          $display("fence_random: nothing waited on cluster %0d, fencing it by register", hung);
          csr_write(REG_FENCE_FORCE, 32'(1) << hung);
        end
      end
      wait_fenced(hung, 8000, seen);
      readmit_cluster(hung, swept);

      // lines left open by the hang are settled by what the sweep wrote
      foreach (blocked[line]) begin
        if (memory.poison_of_image(line) == 4'hF) golden.set_line(line, golden.get(line), 4'hF);
        golden.uncertain.delete(line);
      end
      blocked.delete();
      guarded_all(200, 40, pool);
      readmitted_traffic(hung);
      final_check();
    endtask

    // AN ERR WAY AND A FENCED OWNER
    // The owner's dirty line is lost with its way, then the owner hangs. Until the software clear,
    // every miss in the set that no live cluster answers must be served poisoned.
    task automatic test_fence_err();
      eh_tb_cl_req request;
      int unsigned set = 12'h7d1;
      line_t kick_line = line_in_set(set, 1);
      line_t dirty = line_in_set(set, 2);
      line_t untouched = line_in_set(set, 3);
      line_t after = line_in_set(set, 4);
      int owner = 1;
      int unsigned seen, swept;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      csr_write(REG_TIMEOUT, 32'd256);
      op(owner, REQ_READ_UNIQUE, dirty, request);
      clusters[owner].store(dirty, 2);
      op(2, REQ_READ_SHARED, kick_line, request);
      flip_every_way(set, kick_line, 2, 3 % num_clusters);
      clusters[owner].hang_at = HANG_NOW;
      wait_cycles(4);
      if (!clusters[owner].lost_lines.exists(dirty)) fail("the owner's dirty line was not marked lost");

      op(0, REQ_READ_SHARED, dirty, request);
      wait_fenced(owner, 4000, seen);
      if (request.poison != 4'hF) fail("read of the dirty line lost with its ERR way was not poisoned");
      golden.set_line(untouched, golden.get(untouched), 4'hF);
      op(0, REQ_READ_SHARED, untouched, request);
      if (request.poison != 4'hF) fail("a miss in the ERR set after the fence was not poisoned");
      readmit_cluster(owner, swept);
      clear_err_ways();
      op(0, REQ_READ_SHARED, after, request);
      if (request.poison != 0) fail("a miss after the ERR clear was poisoned");
      readmitted_traffic(owner);
      final_check();
    endtask

    // FENCE BOUND
    // Every agent tracker waits for a hung sharer's InvAck. From the fence, the hung cluster's
    // snoops and every tracker that waited on it must be done within 2,000 cycles.
    task automatic test_fence_bound();
      eh_tb_cl_req waiting[$];
      eh_tb_io_txn writes[$];
      line_t lines[$];
      eh_tb_cl_req request;
      int hung = num_clusters - 1;
      int per_cluster = 32 / (num_clusters - 1) + 1;
      int unsigned fenced_at, swept, last_done, hang_at, quiet_at, polled, held_up;
      logic [31:0] value;
      for (int c = 0; c < num_clusters; c++) clusters[c].max_outstanding = 32;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);
      for (int i = 0; i < per_cluster * (num_clusters - 1) + 2 * num_io; i++) begin
        line_t line = fresh_line();
        op(hung, REQ_READ_SHARED, line, request);
        lines.push_back(line);
      end
      clear_records();
      clusters[hung].hang_at = HANG_SNOOP;
      for (int c = 0; c < num_clusters - 1; c++)
        for (int i = 0; i < per_cluster; i++)
          waiting.push_back(clusters[c].start(REQ_READ_UNIQUE, lines[c * per_cluster + i]));
      for (int p = 0; p < num_io; p++)
        for (int i = 0; i < 2; i++)
          writes.push_back(masters[p].start_write(lines[(num_clusters - 1) * per_cluster + p * 2 + i], i));
      while (!clusters[hung].hung && !waiting[0].done) @(negedge ctl.clk);
      if (!clusters[hung].hung) fail("the sharer was never snooped, so it never hung");
      hang_at = clusters[hung].hang_cycle;

      // the fence, as close as the register port shows it
      do begin
        csr_read(REG_IRQ_STATUS, value);
        polled++;
      end while (!value[IRQ_BIT_FENCE] && cycle - hang_at < 20000);
      fenced_at = cycle;
      if (!value[IRQ_BIT_FENCE]) fail("the hung sharer was never fenced");

      // the snoop timer and the credit timer of the hung sharer race, so either cause is right
      expect_fence_record("fence_bound", hung, -1);

      foreach (waiting[i]) wait_done(waiting[i], "request waiting on the hung sharer");
      foreach (writes[i]) wait_io(writes[i], "I/O write waiting on the hung sharer");
      wait_healthy_quiet(hung);
      foreach (writes[i]) begin
        held_up++;
        if (writes[i].done_cycle > last_done) last_done = writes[i].done_cycle;
      end
      foreach (waiting[i])
        if (waiting[i].resend_cycle == 0) begin
          held_up++;
          if (waiting[i].done_cycle > last_done) last_done = waiting[i].done_cycle;
        end
      quiet_at = clusters[hung].last_down_cycle + 1;
      readmit_cluster(hung, swept);
      $display("MEASURE fence_bound: hang %0d, fence seen %0d, last flit to the cluster %0d, last waiting request done %0d",
               hang_at, fenced_at, quiet_at - 1, last_done);
      $display("MEASURE fence_bound: %0d cycles from the fence to the last of %0d waiting requests (requirement 2000)",
               last_done - (fenced_at - 4), held_up);
      $display("MEASURE fence_sweep: %0d cycles from the fence to the end of the sweep", swept - fenced_at);
      if (last_done - (fenced_at - 4) > 2000) fail("the fenced cluster's work took more than 2,000 cycles");
      readmitted_traffic(hung);
      final_check();
    endtask

    // TIMEOUT WRITTEN WHILE WAITS RUN
    // A snoop answer waited on across one TIMEOUT write runs out no earlier than the smaller of the two
    // limits and no later than 1.25 times the larger plus 16 cycles. Each wait below spans exactly one
    // write.
    localparam int unsigned SWEEP_HIGH = 512;
    localparam int unsigned SWEEP_LOW = 128;
    localparam int unsigned SWEEP_ANSWER = 110;  // snoop_wait of the slow cluster, answer before SWEEP_LOW
    localparam int unsigned WIDE_HIGH = 4096;
    localparam int unsigned WIDE_LOW = 1024;
    localparam int unsigned WIDE_ANSWER = 900;

    function int unsigned snoop_latest(int unsigned limit);
      return limit + limit / 4 + 16;
    endfunction

    // Cycle the snoop of the line was on the slow cluster's link.
    task automatic wait_snoop(int slow, line_t line, output int unsigned start);
      int unsigned begin_cycle = cycle;
      start = 0;
      while (start == 0 && cycle - begin_cycle < 400) begin
        @(negedge ctl.clk);
        foreach (clusters[slow].snoops[i])
          if (clusters[slow].snoops[i].line == line) start = clusters[slow].snoops[i].arrival;
      end
      if (start == 0) fail($sformatf("no snoop of line 0x%07h reached cluster %0d", line, slow));
    endtask

    task automatic wait_until(int unsigned target, string what);
      if (cycle > target) fail($sformatf("%s: cycle %0d already passed, now %0d", what, target, cycle));
      while (cycle < target) @(negedge ctl.clk);
    endtask

    // Back-to-back FENCE_STATUS reads until the cluster shows fenced or the cycle limit passes. The
    // first fenced cycle is after the setup of the last read that missed it, and no later than the
    // setup of the first read that saw it.
    task automatic poll_fence(int cluster, int unsigned deadline, output int unsigned prior,
                              output int unsigned seen);
      logic [31:0] value;
      bit          error;
      int unsigned setup;
      prior = cycle;
      seen  = 0;
      apb_lock.get(1);
      @(negedge ctl.clk);
      while (cycle < deadline) begin
        apb_read(REG_FENCE_STATUS, value, error, setup);
        if (value[cluster]) begin
          seen = setup;
          break;
        end
        prior = setup;
      end
      apb_lock.put(1);
    endtask

    // A healthy cluster fenced by mistake is stopped in the model too and brought back, so the rest of
    // the test still runs.
    task automatic expect_no_fence(string what, output bit fenced);
      logic [31:0] status;
      int unsigned swept;
      csr_read(REG_FENCE_STATUS, status);
      fenced = fenced_mask(status) != 0;
      if (!fenced) return;
      fail($sformatf("%s: FENCE_STATUS.FENCED 0x%02h, no cluster should be fenced", what,
                     fenced_mask(status)));
      for (int c = 0; c < num_clusters; c++) if (status[c]) clusters[c].hang_at = HANG_NOW;
      wait_cycles(4);
      for (int c = 0; c < num_clusters; c++) if (status[c]) readmit_cluster(c, swept);
      clear_records();
    endtask

    // The slow answer must reach the home before the smaller limit, or the trial shows nothing.
    task automatic healthy_answer(string what, int slow, line_t line, int unsigned start,
                                  int unsigned smaller);
      int unsigned took;
      if (!clusters[slow].answer_sent.exists(line)) begin
        fail($sformatf("%s: cluster %0d never answered its snoop", what, slow));
        return;
      end
      took = clusters[slow].answer_sent[line] - start;
      if (took >= smaller)
        fail($sformatf("%s: the answer came %0d cycles after the snoop, not before the limit %0d", what,
                       took, smaller));
    endtask

    // A cluster hung at a snoop and a slow one both wait across one TIMEOUT write, while other clusters
    // and the I/O ports run traffic. Only the hung cluster may be fenced, within the bounds.
    task automatic fence_across_write(int hung, int slow, int reader, int unsigned old_limit,
                                      int unsigned new_limit, int unsigned delay);
      eh_tb_cl_req request, held, answered;
      line_t       hung_line = fresh_line();
      line_t       slow_line = fresh_line();
      int unsigned hung_start, slow_start, written, prior, seen, swept;
      int unsigned smaller = old_limit < new_limit ? old_limit : new_limit;
      int unsigned larger = old_limit < new_limit ? new_limit : old_limit;
      string       what = $sformatf("TIMEOUT %0d to %0d, %0d cycles into the wait", old_limit,
                                    new_limit, delay);
      csr_write(REG_TIMEOUT, old_limit);
      op(hung, REQ_READ_SHARED, hung_line, request);
      op(slow, REQ_READ_SHARED, slow_line, request);
      clear_records();
      clusters[slow].snoop_wait = WIDE_ANSWER;
      clusters[hung].hang_at = HANG_SNOOP;
      answered = clusters[reader].start(REQ_READ_UNIQUE, slow_line);
      wait_snoop(slow, slow_line, slow_start);
      held = clusters[reader].start(REQ_READ_UNIQUE, hung_line);
      wait_snoop(hung, hung_line, hung_start);
      wait_until(hung_start + delay, what);
      csr_write(REG_TIMEOUT, new_limit);
      written = last_setup + reset_cycle + 1;
      poll_fence(hung, hung_start + snoop_latest(larger) + 400, prior, seen);

      // the expiry is the cycle before the first fenced one
      if (seen == 0)
        fail($sformatf("%s: the hung cluster was not fenced within %0d cycles of its snoop", what,
                       cycle - hung_start));
      else begin
        $display("MEASURE timeout_write %s: write in cycle %0d, wait from %0d, expiry %0d to %0d cycles after the wait started (bounds %0d to %0d)",
                 what, written, hung_start, prior - hung_start, seen - 1 - hung_start, smaller,
                 snoop_latest(larger));
        if (seen - 1 < hung_start + smaller)
          fail($sformatf("%s: the hung cluster's snoop ran out at most %0d cycles after it was sent, before the limit %0d",
                         what, seen - 1 - hung_start, smaller));
        if (prior > hung_start + snoop_latest(larger))
          fail($sformatf("%s: the hung cluster's snoop ran out at least %0d cycles after it was sent, after %0d",
                         what, prior - hung_start, snoop_latest(larger)));
      end
      wait_done(answered, "ReadUnique waiting on the slow cluster");
      wait_done(held, "ReadUnique waiting on the hung cluster");
      healthy_answer(what, slow, slow_line, slow_start, smaller);
      if (seen != 0) begin
        expect_fence_record(what, hung, 0);
        readmit_cluster(hung, swept);
      end
      clusters[slow].snoop_wait = 0;
    endtask

    task automatic test_timeout_write();
      int          slow = num_clusters - 2;
      int          other_slow = num_clusters - 1;
      int unsigned slot, trials, mistakes;
      line_t       pool[$];
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);

      // Fine sweep. Every trial lowers TIMEOUT a few cycles into one slow snoop and raises it again
      // during a second one, and both answer before the smaller limit. Trials start 640 cycles apart,
      // a multiple of the tick period before the lowering, and the snoop goes one cycle later in each,
      // so the writes meet every phase of the tick whether it runs from reset or from a write.
      clusters[slow].snoop_wait = SWEEP_ANSWER;
      clusters[other_slow].snoop_wait = SWEEP_ANSWER;
      csr_write(REG_TIMEOUT, SWEEP_HIGH);
      slot = cycle + 200;
      for (int i = 0; i < SWEEP_HIGH / 4 && mistakes < 3; i++) begin
        eh_tb_cl_req request, first, second;
        line_t       first_line = fresh_line();
        line_t       second_line = fresh_line();
        int unsigned first_start, second_start, lowered, raised;
        string       what = $sformatf("sweep trial %0d", i);
        bit          fenced;
        op(slow, REQ_READ_SHARED, first_line, request);
        op(other_slow, REQ_READ_SHARED, second_line, request);
        while (slot < cycle + 100) slot += 640;
        wait_until(slot, what);
        csr_write(REG_TIMEOUT, SWEEP_HIGH);
        wait_until(slot + 16 + i, what);
        first = clusters[0].start(REQ_READ_UNIQUE, first_line);
        wait_snoop(slow, first_line, first_start);
        csr_write(REG_TIMEOUT, SWEEP_LOW);
        lowered = last_setup + reset_cycle + 1;
        wait_done(first, "ReadUnique across a lowered TIMEOUT");
        healthy_answer({what, ", lowered"}, slow, first_line, first_start, SWEEP_LOW);
        wait_cycles(i % 32);
        second = clusters[1].start(REQ_READ_UNIQUE, second_line);
        wait_snoop(other_slow, second_line, second_start);
        csr_write(REG_TIMEOUT, SWEEP_HIGH);
        raised = last_setup + reset_cycle + 1;
        wait_done(second, "ReadUnique across a raised TIMEOUT");
        healthy_answer({what, ", raised"}, other_slow, second_line, second_start, SWEEP_LOW);
        expect_no_fence($sformatf("%s, cluster %0d snooped in cycle %0d, TIMEOUT %0d to %0d with its access phase in cycle %0d, cluster %0d snooped in cycle %0d, back to %0d in cycle %0d, each answer due %0d cycles after its snoop",
                                  what, slow, first_start, SWEEP_HIGH, SWEEP_LOW, lowered, other_slow,
                                  second_start, SWEEP_HIGH, raised, SWEEP_ANSWER + 1), fenced);
        mistakes += fenced;
        trials++;
        slot += 640;
      end
      clusters[slow].snoop_wait = 0;
      clusters[other_slow].snoop_wait = 0;
      $display("timeout_write: %0d of %0d sweep trials run, TIMEOUT %0d to %0d and back, %0d fenced a healthy cluster%s",
               trials, SWEEP_HIGH / 4, SWEEP_HIGH, SWEEP_LOW, mistakes,
               mistakes < 3 ? "" : ", sweep stopped after the third");

      // Wide limits. A 900-cycle answer across a drop from 4,096 to 1,024 at spread phases.
      clusters[slow].snoop_wait = WIDE_ANSWER;
      slot = cycle + 200;
      for (int j = 0; j < 8; j++) begin
        eh_tb_cl_req request, reading;
        line_t       line = fresh_line();
        int unsigned start, lowered;
        string       what = $sformatf("wide trial %0d", j);
        bit          fenced;
        op(slow, REQ_READ_SHARED, line, request);
        while (slot < cycle + 100) slot += 2 * WIDE_HIGH;
        wait_until(slot, what);
        csr_write(REG_TIMEOUT, WIDE_HIGH);
        wait_until(slot + 16 + 131 * j, what);
        reading = clusters[0].start(REQ_READ_UNIQUE, line);
        wait_snoop(slow, line, start);
        wait_cycles(j % 4 * 40);
        csr_write(REG_TIMEOUT, WIDE_LOW);
        lowered = last_setup + reset_cycle + 1;
        wait_done(reading, "ReadUnique across a lowered TIMEOUT");
        healthy_answer(what, slow, line, start, WIDE_LOW);
        expect_no_fence($sformatf("%s, cluster %0d snooped in cycle %0d, TIMEOUT %0d to %0d with its access phase in cycle %0d, answer due %0d cycles after the snoop",
                                  what, slow, start, WIDE_HIGH, WIDE_LOW, lowered, WIDE_ANSWER + 1), fenced);
        slot += 2 * WIDE_HIGH;
      end
      clusters[slow].snoop_wait = 0;

      // A hung cluster fenced within the bounds, with traffic of the other clusters around it
      for (int i = 0; i < 40; i++) pool.push_back(fresh_line());
      for (int c = 1; c < num_clusters - 2; c++) begin
        automatic int index = c;
        fork
          guarded_traffic(index, 100000, pool, 80);
        join_none
      end
      for (int p = 0; p < num_io; p++) begin
        automatic int index = p;
        fork
          guarded_io(index, 100000, pool, 160);
        join_none
      end
      fence_across_write(other_slow, slow, 0, WIDE_HIGH, WIDE_LOW, 600);
      fence_across_write(other_slow, slow, 0, WIDE_LOW, WIDE_HIGH, 400);
      stop = 1;
      wait fork;
      stop = 0;
      readmitted_traffic(other_slow);
      final_check();
    endtask

    // ERR-WAY CLEARS AROUND A RE-ADMISSION
    // A clear pass that starts while a cluster is fenced leaves the fence poison rule in force, even
    // when the cluster is re-admitted during it. A pass queued behind it, which starts with no cluster
    // fenced and sees no fence, ends the rule. Each outcome is judged by a miss with no live holder in
    // a set whose ERR way was made after the clears.
    task automatic fence_idle(int cluster);
      int unsigned seen;
      clusters[cluster].hang_at = HANG_NOW;
      wait_cycles(4);
      csr_write(REG_FENCE_FORCE, 32'(1) << cluster);
      wait_fenced(cluster, 200, seen);
      wait_csr("sweep done", REG_FENCE_STATUS, 32'(1) << (16 + cluster), 32'(1) << (16 + cluster),
               60000);
    endtask

    // A double-bit flip into the last way of the set, found by the next lookup of the set.
    task automatic make_err_way(int unsigned set, line_t kick_line, int first, int second);
      logic [31:0] count_before, count_after;
      bit          applied;
      csr_read(REG_FILT_UE_COUNT, count_before);
      eh_ref_err_set(set);
      arm_filter(set, NUM_WAYS - 1, 1);
      for (int attempt = 0; attempt < 4 && !applied; attempt++) begin
        kick(kick_line, first, second);
        arm_applied(applied);
      end
      if (!applied) fail($sformatf("injection into set 0x%03h was never applied", set));
      kick(kick_line, first, second);
      csr_read(REG_FILT_UE_COUNT, count_after);
      if (count_after[15:0] == count_before[15:0])
        fail($sformatf("no uncorrectable error was found in set 0x%03h", set));
    endtask

    task automatic miss_without_holder(string what, line_t line, int reader, bit poisoned);
      eh_tb_cl_req request;
      logic [31:0] lost_before, lost_after;
      int unsigned previous = unique_snoops();
      csr_read(REG_LOST_COUNT, lost_before);
      if (poisoned) golden.set_line(line, golden.get(line), 4'hF);
      op(reader, REQ_READ_SHARED, line, request);
      wait_quiet();
      csr_read(REG_LOST_COUNT, lost_after);
      $display("clear_twice %s: line 0x%07h read with poison %b, ERR_LOST_COUNT %0d to %0d", what, line,
               request.poison, lost_before[15:0], lost_after[15:0]);
      if (unique_snoops() == previous) fail($sformatf("%s: the miss did not broadcast", what));
      if (request.poison != (poisoned ? 4'hF : 4'h0))
        fail($sformatf("%s: the miss returned poison %b, expected %b", what, request.poison,
                       poisoned ? 4'hF : 4'h0));
      if (lost_after[15:0] - lost_before[15:0] != 16'(poisoned))
        fail($sformatf("%s: ERR_LOST_COUNT went from %0d to %0d, expected %0d more", what,
                       lost_before[15:0], lost_after[15:0], poisoned));
    endtask

    task automatic expect_clear_busy(string what);
      expect_csr({what, ": ERR_WAY_STATUS.BUSY"}, REG_ERR_WAY_STATUS, 32'h1, 32'h1);
    endtask

    task automatic test_clear_twice();
      int          fenced = 1;
      int          reader = 0;
      int          first = num_clusters - 1;
      int          second = num_clusters - 2;
      int unsigned swept, started;
      start_up();
      csr_write(REG_IRQ_ENABLE, 32'h7);

      // one clear, started while F is fenced, with F re-admitted during the pass
      fence_idle(fenced);
      flush_caches();
      csr_write(REG_ERR_WAY_CLEAR, 32'd1);
      eh_ref_err_clear();
      expect_clear_busy("clear started while fenced");
      readmit_cluster(fenced, swept);
      expect_clear_busy("re-admission during the clear");
      wait_csr("single clear pass", REG_ERR_WAY_STATUS, 32'h1, 32'h0, 60000);
      make_err_way(12'h3c5, line_in_set(12'h3c5, 1), first, second);
      miss_without_holder("after one clear started while fenced", line_in_set(12'h3c5, 2), reader, 1);

      // the same, with a second START after the re-admission
      fence_idle(fenced);
      flush_caches();
      csr_write(REG_ERR_WAY_CLEAR, 32'd1);
      started = cycle;
      eh_ref_err_clear();
      expect_clear_busy("first clear started while fenced");
      readmit_cluster(fenced, swept);
      expect_clear_busy("re-admission during the first clear");
      csr_write(REG_ERR_WAY_CLEAR, 32'd1);
      expect_clear_busy("second START during the first pass");
      wait_csr("two clear passes", REG_ERR_WAY_STATUS, 32'h1, 32'h0, 80000);
      $display("clear_twice: ERR_WAY_STATUS.BUSY fell %0d cycles after the first START", cycle - started);
      if (cycle - started < 2 * NUM_SETS * 3)
        fail($sformatf("BUSY fell %0d cycles after the first START, too soon for two passes",
                       cycle - started));
      eh_ref_err_clear();
      make_err_way(12'h6e2, line_in_set(12'h6e2, 1), first, second);
      miss_without_holder("after a second clear started with no cluster fenced", line_in_set(12'h6e2, 2),
                          reader, 0);
      readmitted_traffic(fenced);
      final_check();
    endtask

    // LINE BUFFER ERROR BURSTS
    // Reads are held in their slots while single-bit flips are put into chosen beats, then released
    // together. Every flipped beat is read exactly once, so LB_CE must count each of them.
    function int memory_read_id(line_t line);
      foreach (memory.reads[i]) if (memory.reads[i].line == line) return memory.reads[i].id;
      if (memory.r_current != null && memory.r_current.line == line) return memory.r_current.id;
      return -1;
    endfunction

    task automatic wait_read_id(line_t line, output int id);
      int unsigned start = cycle;
      id = memory_read_id(line);
      while (id < 0 && cycle - start < 2000) begin
        @(negedge ctl.clk);
        id = memory_read_id(line);
      end
      if (id < 0) fail($sformatf("line 0x%07h was never read from memory", line));
    endtask

    // One flip into a slot beat, waited for until the beat has been written.
    task automatic flip_slot_beat(int trk, int beat, int unsigned bit_index, ref int unsigned flipped);
      logic [31:0] value;
      int unsigned start = cycle;
      csr_write(REG_INJ_LB_TARGET, 32'(trk) | 32'(beat) << 8);
      csr_write(REG_INJ_LB_BITS, 32'(bit_index));
      csr_write(REG_INJ_CTRL, 32'd2);
      do csr_read(REG_INJ_CTRL, value); while (value[1] && cycle - start < 2000);
      if (value[1]) fail($sformatf("line buffer injection into slot %0d beat %0d was never applied", trk, beat));
      else flipped++;
    endtask

    task automatic expect_lb_count(string what, int unsigned flipped, int trackers[$]);
      logic [31:0] count, first, ue;
      wait_cycles(8);
      csr_read(REG_LB_CE_COUNT, count);
      csr_read(REG_LB_CE_FIRST, first);
      csr_read(REG_LB_UE_COUNT, ue);
      $display("MEASURE lb_ce_burst %s: ERR_LB_CE_COUNT %0d of %0d flips read, FIRST 0x%08h, ERR_LB_UE_COUNT %0d",
               what, count[15:0], flipped, first, ue[15:0]);
      if (count[15:0] != flipped)
        fail($sformatf("%s: ERR_LB_CE_COUNT %0d, expected %0d", what, count[15:0], flipped));
      if (ue[15:0] != 0) fail($sformatf("%s: ERR_LB_UE_COUNT %0d after single-bit flips", what, ue[15:0]));
      if (!first[31] || first[30] != (flipped > 1))
        fail($sformatf("%s: ERR_LB_CE_FIRST 0x%08h, expected VALID and OVERFLOW %0d", what, first, flipped > 1));
      if (!(int'(first[4:0]) inside {trackers}))
        fail($sformatf("%s: ERR_LB_CE_FIRST names tracker %0d, which had no flip", what, first[4:0]));
    endtask

    // Port cycles of the DAT down beats of one tracker and of the AXI R beats of every port, so the
    // log shows how close together the flipped beats left the line buffer.
    task automatic record_beats(int trk, int unsigned cycles, ref int unsigned dat_cycles[$],
                                ref int unsigned r_cycles[$]);
      repeat (cycles) begin
        @(posedge ctl.clk);
        for (int c = 0; c < num_clusters; c++)
          if (clusters[c].vif.datd_valid === 1'b1 && clusters[c].vif.datd_htid == trk) dat_cycles.push_back(cycle);
        for (int p = 0; p < num_io; p++)
          if (masters[p].vif.rvalid === 1'b1 && masters[p].vif.rready === 1'b1) r_cycles.push_back(cycle);
      end
    endtask

    task automatic test_lb_ce_burst();
      eh_tb_cl_req requests[$];
      eh_tb_io_txn reads[$];
      int          trackers[$];
      int unsigned flipped;
      int          last = num_clusters - 1;
      int          held;
      for (int c = 0; c < num_clusters; c++) clusters[c].hold_datd_credits = 1;
      start_up();
      csr_write(REG_TIMEOUT, 32'hFFFF);
      csr_write(REG_ERR_CLEAR, 32'hFFFF_FFFF);
      memory.read_latency = 80;

      // eight lines read by every cluster but the last, one flip each in a different beat
      for (int i = 0; i < 8; i++) begin
        line_t line = fresh_line();
        int id;
        requests.push_back(clusters[i % last].start(REQ_READ_SHARED, line));
        wait_read_id(line, id);
        if (id < 0) break;
        flip_slot_beat(id, i % BEATS, (37 * i) % 144, flipped);
        trackers.push_back(id);
      end
      for (int c = 0; c < last; c++) clusters[c].hold_datd_credits = 0;
      foreach (requests[i]) wait_done(requests[i], "read with a flipped slot beat");
      expect_lb_count("eight clusters' reads", flipped, trackers);

      // Every beat of the last cluster's line and of two I/O reads, one of them in the other bank, is
      // flipped. The I/O reads wait behind a plain read that fills their port's 4-beat R buffer, so
      // their beats leave the slot only once RREADY rises. The cluster's credits are let go from 4
      // cycles before RREADY to 11 after it, so that in some round DAT down and AXI R read flipped
      // beats of both banks in the same cycles.
      for (int offset = -4; offset < 12; offset++) begin
        eh_tb_cl_req plain;
        int unsigned dat_cycles[$], r_cycles[$];
        int          port = (offset + 4) % num_io;
        bit          other_bank;
        csr_write(REG_ERR_CLEAR, 32'hFFFF_FFFF);
        requests.delete();
        reads.delete();
        trackers.delete();
        flipped = 0;

        // Two plain reads take the eight DAT down credits that the home got back in the last round.
        // The cluster has held them since reset before the first.
        clusters[last].hold_datd_credits = 1;
        if (offset > -4) for (int i = 0; i < 2; i++) op(last, REQ_READ_SHARED, fresh_line(), plain);
        for (int p = 0; p < num_io; p++) masters[p].ready_low = 100;
        reads.push_back(masters[port].start_read(fresh_line(), 0));
        begin
          line_t line = fresh_line();
          int id;
          memory.beat_gap_of[line] = 40;
          requests.push_back(clusters[last].start(REQ_READ_SHARED, line));
          wait_read_id(line, id);
          for (int beat = 0; beat < BEATS && id >= 0; beat++) flip_slot_beat(id, beat, 5 + 40 * beat, flipped);
          trackers.push_back(id);
          held = id;
        end
        for (int k = 1; k <= 2; k++) begin
          line_t line = fresh_line();
          int id;
          memory.beat_gap_of[line] = 40;
          reads.push_back(masters[port].start_read(line, k));
          wait_read_id(line, id);
          if (id < 0) break;
          for (int beat = 0; beat < BEATS; beat++) flip_slot_beat(id, beat, 130 + 4 * k + beat, flipped);
          trackers.push_back(id);
          if (id % 2 != held % 2) other_bank = 1;
        end
        if (!other_bank) fail("neither I/O read was given a slot in the other bank");
        wait_cycles(100);

        @(negedge ctl.clk);
        fork
          record_beats(held, 48, dat_cycles, r_cycles);
          begin
            wait_cycles(offset < 0 ? -offset : 0);
            for (int p = 0; p < num_io; p++) masters[p].ready_low = 0;
          end
          begin
            wait_cycles(offset > 0 ? offset : 0);
            clusters[last].hold_datd_credits = 0;
          end
        join
        $display("lb_ce_burst: credits %0d cycles after RREADY, DAT down beats of slot %0d in cycles %p, AXI R beats in cycles %p",
                 offset, held, dat_cycles, r_cycles);
        foreach (requests[i]) wait_done(requests[i], "read with four flipped slot beats");
        foreach (reads[i]) wait_io(reads[i], "I/O read with four flipped slot beats");
        expect_lb_count($sformatf("three slots of four flipped beats, credits %0d cycles after RREADY", offset), flipped,
                        trackers);
      end
      memory.read_latency = 24;
      final_check();
    endtask
