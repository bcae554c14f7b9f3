    // LONE READ AGAINST THE SCRUB GRID
    // A lone filter-miss read is sent at every phase of the scrub period, in every bank, into the row the
    // scrubber reads next. Some phase puts its F0 on the scrub read of its own set, and even there the
    // read must reach ARVALID within the budget of 6 cycles. Every slice scrubs the same row at the same
    // time, so slice 0's row count names the row for both.
    localparam int unsigned LONE_SCRUB_PERIOD = 36;  // reset value of SCRUB_PERIOD
    localparam int unsigned LONE_BUDGET = 6;

    task automatic test_scrub_lone();
      int unsigned latencies[int unsigned];
      int unsigned attempts = 0;
      int unsigned over = 0;
      eh_tb_cl_req request;

      start_up();
      for (int phase = 0; phase < LONE_SCRUB_PERIOD; phase++) begin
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
