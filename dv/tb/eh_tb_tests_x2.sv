    // LONE READ AGAINST THE SCRUB GRID
    // A lone filter-miss read is sent at every phase of the scrub period, in every bank, into the row the
    // scrubber reads next. Some phase puts its F0 on the scrub read of its own set, and even there the
    // read must reach ARVALID within the budget of 6 cycles. Every slice scrubs the same row at the same
    // time, so row_count steps by the number of slices at each row.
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
          int unsigned seen = eh_tb_walk_pkg::row_count;
          int unsigned row;
          line_t       line;

          while (eh_tb_walk_pkg::row_count == seen) @(negedge ctl.clk);
          row = eh_tb_walk_pkg::row_count / NUM_SLICES;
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
