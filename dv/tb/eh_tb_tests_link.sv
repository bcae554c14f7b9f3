    // REQ FLITS WITHOUT A CREDIT
    // Cluster NO_CREDIT_TARGET sends REQ flits during the filter initialization, then a request while its
    // four credits are all used, with the requests of the other agents ahead of its own in age order. On two
    // slices the split passes the first four to the slice at once and returns their credits, so the target
    // sends eight, and the later four hold the credits while the slice's entries are taken.
    // Every uncredited flit must be discarded at the link: no snoop, memory access or answer, and no credit
    // returned for it. The flits take txn IDs that stay reserved to the end, so an answer to one fails in
    // the cluster model. Lines held shared by another cluster show a snoop that should not have been sent.
    localparam int NO_CREDIT_TARGET = 1;
    localparam int NO_CREDIT_ROUNDS = 12;

    task automatic test_req_no_credit();
      eh_tb_cl_unpaid early[$];
      eh_tb_cl_unpaid fifth[$];
      line_t          unpaid_lines[$];
      line_t          shared_lines[$];
      int unsigned    snoops_before[MAX_CLUSTERS];
      int unsigned    last_early;
      int unsigned    sent;
      int             target = NO_CREDIT_TARGET % num_clusters;
      int             witness = (target + 1) % num_clusters;
      req_op_e        kinds[5] = '{REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_CLEAN_UNIQUE, REQ_WRITE_BACK, REQ_EVICT};
      eh_tb_cl_req    request;

      // during the initialization
      reset_dut(8);
      @(negedge ctl.clk);
      begin
        int unsigned offsets[$] = '{1, 2, 3, 64, 200, ROWS / 2, ROWS - 2, ROWS - 1, ROWS, ROWS + 1, ROWS + 2};
        foreach (offsets[i]) begin
          line_t line = fresh_line();
          unpaid_lines.push_back(line);
          early.push_back(clusters[target].send_unpaid(kinds[i % 5], line, reset_cycle + offsets[i], 0));
        end
      end
      wait_init();
      foreach (early[i])
        if (early[i].sent_cycle != 0) begin
          sent++;
          last_early = early[i].sent_cycle - reset_cycle;
        end
      $display("MEASURE req_no_credit: %0d of %0d uncredited flits sent after reset, the last in cycle %0d",
               sent, early.size(), last_early);
      if (sent < early.size() - 3) fail("fewer uncredited flits went out during the initialization than planned");
      wait_cycles(64);
      if (errors != 0) begin
        fail("stopped after the initialization, whose uncredited flits already failed");
        return;
      end

      // lines the witness holds shared, for the uncredited ReadUniques and CleanUniques
      for (int i = 0; i < NO_CREDIT_ROUNDS; i++) begin
        shared_lines.push_back(fresh_line_at(i % NUM_SLICES));
        op(witness, REQ_READ_SHARED, shared_lines[i], request);
      end
      wait_quiet();
      for (int c = 0; c < num_clusters; c++)
        snoops_before[c] = snoops_of(c, SNP_INV) + snoops_of(c, SNP_UNIQUE) + snoops_of(c, SNP_SHARED) +
                           snoops_of(c, SNP_FWD_SHARED) + snoops_of(c, SNP_FWD_UNIQUE);

      // a fifth request behind four credited ones
      sent = 0;
      for (int round = 0; round < NO_CREDIT_ROUNDS; round++) begin
        int          slice = round % NUM_SLICES;
        eh_tb_cl_req requests[$];
        eh_tb_io_txn reads[$];
        eh_tb_cl_unpaid flit;

        @(negedge ctl.clk);
        for (int c = 0; c < num_clusters; c++)
          if (c != target)
            for (int i = 0; i < REQ_CREDITS; i++)
              requests.push_back(clusters[c].start(i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, fresh_line_at(slice)));
        for (int p = 0; p < num_io; p++)
          for (int i = 0; i < 2; i++) reads.push_back(masters[p].start_read(fresh_line_at(slice), i));
        wait_cycles(REQ_CREDITS);
        for (int i = 0; i < NUM_SLICES * REQ_CREDITS; i++)
          requests.push_back(clusters[target].start(REQ_READ_SHARED, fresh_line_at(slice)));
        flit = clusters[target].send_unpaid(round % 2 ? REQ_READ_UNIQUE : REQ_CLEAN_UNIQUE, shared_lines[round],
                                            cycle, 40);
        fifth.push_back(flit);
        unpaid_lines.push_back(shared_lines[round]);
        foreach (requests[i]) wait_done(requests[i], "credited request beside an uncredited one");
        foreach (reads[i]) wait_io(reads[i], "I/O read beside an uncredited flit");
        wait_quiet();
        if (flit.sent_cycle != 0) sent++;
        if (errors != 0) begin
          fail($sformatf("stopped after round %0d, whose uncredited flit failed", round));
          return;
        end
      end
      $display("MEASURE req_no_credit: %0d of %0d fifth requests sent with no credit held", sent,
               NO_CREDIT_ROUNDS);
      if (sent == 0) fail("no fifth request found the cluster without a credit, so the case was not reached");

      // the target's later requests run normally
      for (int i = 0; i < 8; i++) begin
        line_t line = fresh_line_at(i % NUM_SLICES);
        op(target, i % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line, request);
      end
      wait_quiet();

      // nothing seen of any uncredited flit
      for (int c = 0; c < num_clusters; c++) begin
        int unsigned snoops = snoops_of(c, SNP_INV) + snoops_of(c, SNP_UNIQUE) + snoops_of(c, SNP_SHARED) +
                              snoops_of(c, SNP_FWD_SHARED) + snoops_of(c, SNP_FWD_UNIQUE);
        expect_value($sformatf("snoops of cluster %0d during the uncredited flits", c), snoops - snoops_before[c], 0);
      end
      foreach (unpaid_lines[i]) begin
        expect_value($sformatf("memory writes of uncredited line 0x%07h", unpaid_lines[i]), writes_of(unpaid_lines[i]), 0);
        if (i < early.size())
          expect_value($sformatf("memory reads of uncredited line 0x%07h", unpaid_lines[i]), reads_of(unpaid_lines[i]), 0);
        else
          expect_value($sformatf("memory reads of shared line 0x%07h", unpaid_lines[i]), reads_of(unpaid_lines[i]), 1);
      end
      foreach (shared_lines[i])
        if (clusters[witness].state_of(shared_lines[i]) != CST_SC)
          fail($sformatf("cluster %0d lost its shared copy of line 0x%07h", witness, shared_lines[i]));
      clusters[target].release_unpaid();
      final_check();
    endtask
