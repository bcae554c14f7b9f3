    // FAR ATOMICS IN RANDOM TRAFFIC
    // I/O ports only read, so that every value they see comes from a cluster or an atomic.
    task automatic test_atomic_random();
      line_t pool[$];
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = urand_range(2, 8);
        clusters[c].evict_shared    = chance(50);
        clusters[c].credit_delay    = urand_range(0, 4);
        clusters[c].capacity        = urand_range(4, 16);
      end
      memory.out_of_order = chance(50);
      atomic_percent      = 30;
      misaligned_percent  = 5;
      start_up();
      for (int i = 0; i < 16; i++) pool.push_back(random_line());
      for (int tag = 1; tag <= 10; tag++) pool.push_back(line_in_set(12'h6b1, tag));
      all_traffic(500, 150, pool, 0, 3);
      report_atomics();
      expect_every_atomic();
      final_check();
    endtask

    function void expect_every_atomic();
      for (int kind = ATOM_ADD; kind <= ATOM_UMAX; kind++)
      for (int size = 0; size < 2; size++)
      if (atomic_seen[kind][size] == 0)
        fail($sformatf("no %s of %0d bits completed", atomic_name(kind), size ? 64 : 32));
      if (cas_matched == 0 || cas_failed == 0)
        fail($sformatf("CAS matched %0d times and failed %0d times", cas_matched, cas_failed));
    endfunction

    function string atomic_name(int kind);
      atomic_op_e value = atomic_op_e'(kind);
      return value.name();
    endfunction

    // Snoops since mark() of one kind to exactly the listed clusters, and no other snoop.
    task automatic expect_snoops(string step, int reads, int writes, int snooped[$], snp_op_e kind);
      int errors_before = errors;
      wait_quiet();
      expect_value({step, ": memory reads"}, memory.read_count - mark_reads, reads);
      expect_value({step, ": memory writes"}, memory.write_count - mark_writes, writes);
      for (int c = 0; c < num_clusters; c++)
      for (int op = 0; op < 5; op++) begin
        snp_op_e snoop_op = snp_op_e'(op);
        int expected = op == kind && (c inside {snooped});
        expect_value($sformatf("%s: cluster %0d %s snoops", step, c, snoop_op.name()),
                     snoops_of(c, snp_op_e'(op)) - mark_snoops[c][op], expected);
      end
      $display("step %s: %s", step, errors == errors_before ? "ok" : "FAILED");
      mark();
    endtask

    // FAR ATOMIC CORNER CASES
    task automatic test_atomic_corner();
      eh_tb_cl_req    request;
      eh_tb_cl_atomic atomic_request;
      line_t          line[8];
      int             last = num_clusters - 1;
      int             none[$];
      foreach (line[i]) line[i] = fresh_line();
      start_up();
      mark();

      // dirty in another cluster
      op(1, REQ_READ_UNIQUE, line[0], request);
      clusters[1].store(line[0], 2);
      mark();
      atomic(0, line[0], 40, ATOM_ADD, 8, 64'h10, 0, atomic_request);
      expect_snoops("Atomic on a line dirty elsewhere", 0, 1, '{1}, SNP_UNIQUE);
      expect_state("Atomic on a line dirty elsewhere", 1, line[0], CST_I);

      // clean unique in another cluster
      op(2, REQ_READ_UNIQUE, line[1], request);
      mark();
      atomic(0, line[1], 4, ATOM_SWAP, 4, 64'h1234_5678, 0, atomic_request);
      expect_snoops("Atomic on a line clean elsewhere", 1, 1, '{2}, SNP_UNIQUE);
      expect_state("Atomic on a line clean elsewhere", 2, line[1], CST_I);

      // dirty in the requester itself
      op(0, REQ_READ_UNIQUE, line[2], request);
      clusters[0].store(line[2], 3);
      mark();
      atomic(0, line[2], 56, ATOM_UMAX, 8, 64'h8000_0000_0000_0000, 0, atomic_request);
      expect_snoops("Atomic on a line dirty in the requester", 0, 1, '{0}, SNP_UNIQUE);
      expect_state("Atomic on a line dirty in the requester", 0, line[2], CST_I);

      // shared by the requester and others
      op(0, REQ_READ_SHARED, line[3], request);
      op(1, REQ_READ_SHARED, line[3], request);
      op(last, REQ_READ_SHARED, line[3], request);
      mark();
      atomic(0, line[3], 16, ATOM_CAS, 8, golden.bytes_at(line[3], 16, 8), 64'hCAFE, atomic_request);
      expect_snoops("Atomic on a line shared with the requester", 1, 1, '{0, 1, last}, SNP_INV);
      for (int c = 0; c < num_clusters; c++)
        expect_state("Atomic on a line shared with the requester", c, line[3], CST_I);

      // shared by others only, then a line no cluster holds
      op(1, REQ_READ_SHARED, line[4], request);
      op(2, REQ_READ_SHARED, line[4], request);
      mark();
      atomic(last, line[4], 0, ATOM_SMIN, 4, 64'h8000_0000, 0, atomic_request);
      expect_snoops("Atomic on a line shared elsewhere", 1, 1, '{1, 2}, SNP_INV);
      atomic(last, line[5], 12, ATOM_SMAX, 4, 64'h7FFF_FFFF, 0, atomic_request);
      expect_snoops("Atomic on a line held nowhere", 1, 1, none, SNP_INV);

      // misaligned, answered err with nothing changed
      op(0, REQ_READ_SHARED, line[6], request);
      op(1, REQ_READ_SHARED, line[6], request);
      mark();
      atomic(0, line[6], 4, ATOM_ADD, 8, 64'd1, 0, atomic_request);
      atomic(1, line[6], 2, ATOM_SWAP, 4, 64'd1, 0, atomic_request);
      atomic(2, line[6], 63, ATOM_UMIN, 4, 64'd1, 0, atomic_request);
      expect_snoops("Misaligned atomics", 0, 0, none, SNP_INV);
      expect_state("Misaligned atomics", 0, line[6], CST_SC);
      expect_state("Misaligned atomics", 1, line[6], CST_SC);
      void'(clusters[0].load(line[6]));

      atomic_poisoned(line[7]);
      atomic_limits(fresh_line());
      report_atomics();
      expect_every_atomic();
      final_check();
    endtask

    // The poisoned beat returns its old value with poison and is written back poisoned. A beat
    // that is clean returns without poison.
    task automatic atomic_poisoned(line_t line);
      eh_tb_cl_atomic atomic_request;
      int             none[$];
      memory.inject[line] = 4'b0100;
      golden.poison[line] = 4'b0100;
      golden.touch(line);
      mark();
      atomic(0, line, 36, ATOM_ADD, 4, 64'd7, 0, atomic_request);
      expect_snoops("Atomic on a poisoned beat", 1, 1, none, SNP_INV);
      if (atomic_request != null && !atomic_request.poisoned)
        fail("an atomic on a poisoned beat returned no poison");
      if (!memory.image_poison.exists(line) || !memory.image_poison[line][2])
        fail("the poisoned beat of an atomic was written to memory without poison");
      atomic(1, line, 8, ATOM_ADD, 8, 64'd7, 0, atomic_request);
      if (atomic_request != null && atomic_request.poisoned)
        fail("an atomic on a clean beat of a poisoned line returned poison");
    endtask

    // Every operation and size on each pair of limit values. A SWAP sets the old value first,
    // and the next SWAP returns the result, both checked against the golden memory.
    task automatic atomic_limits(line_t line);
      eh_tb_cl_atomic atomic_request;
      for (int size = 0; size < 2; size++) begin
        automatic int bytes = size ? 8 : 4;
        automatic logic [63:0] ones = size ? '1 : 64'hFFFF_FFFF;
        automatic logic [63:0] top = size ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
        logic [63:0] values[4] = '{top, top - 1, ones, 64'd1};
        for (int kind = ATOM_ADD; kind <= ATOM_UMAX; kind++)
        foreach (values[old])
        foreach (values[operand]) begin
          int c = (kind + old + operand) % num_clusters;
          int offset = ((kind * 4 + old) % (64 / bytes)) * bytes;
          atomic(c, line, offset, ATOM_SWAP, bytes, values[old], 0, atomic_request);
          atomic(c, line, offset, atomic_op_e'(kind), bytes, values[operand],
                 values[(operand+1)%4], atomic_request);
          if (kind == ATOM_CAS)
            atomic(c, line, offset, ATOM_CAS, bytes, values[old], values[operand], atomic_request);
        end
      end
    endtask

    // SHARED COUNTER
    // Every cluster adds 1 a thousand times to one 64-bit counter that starts below a 32-bit carry.
    task automatic test_atomic_counter();
      eh_tb_cl_atomic atomic_request;
      line_t          line = fresh_line();
      logic    [63:0] start = 64'h0000_0000_FFFF_FFE0;
      int             rounds = 16;  // per cluster, +counter_rounds=n for a longer run
      void'($value$plusargs("counter_rounds=%d", rounds));
      start_up();
      atomic(0, line, 24, ATOM_SWAP, 8, start, 0, atomic_request);
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          for (int n = 0; n < rounds; n++) begin
            eh_tb_cl_atomic increment;
            atomic(index, line, 24, ATOM_ADD, 8, 64'd1, 0, increment);
          end
        join_none
      end
      wait fork;
      atomic(0, line, 24, ATOM_SWAP, 8, 0, 0, atomic_request);
      if (atomic_request == null || atomic_request.returned[63:0] !== start + num_clusters * rounds)
        fail($sformatf("shared counter ended at %h, expected %h",
                       atomic_request == null ? 'x : atomic_request.returned[63:0],
                       start + num_clusters * rounds));
      else
        $display("shared counter: %0d clusters added %0d each, final value %h", num_clusters,
                 rounds, atomic_request.returned[63:0]);
      report_atomics();
      final_check();
    endtask
