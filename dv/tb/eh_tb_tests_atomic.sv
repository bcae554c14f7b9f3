    // FAR ATOMICS
    // Each AtomicData is checked in the cluster model against the golden memory, which applies the
    // operation itself.
    task automatic atomic_op(int c, line_t line, int unsigned offset, atomic_op_e kind, bit wide,
                             logic [DATA_W-1:0] operand, output eh_tb_cl_atomic request);
      wait_until_startable(c, REQ_ATOMIC, line);
      request = clusters[c].start_atomic(line, offset, kind, wide, operand);
      wait_done(request, $sformatf("cluster %0d atomic %s line 0x%07h", c, kind.name(), line));
    endtask

    function logic [63:0] atomic_corner();
      case (urand_range(0, 7))
        0: return 64'h8000_0000_0000_0000;
        1: return 64'h7fff_ffff_ffff_ffff;
        2: return '1;
        3: return 64'h0000_0000_8000_0000;
        4: return 64'h0000_0000_7fff_ffff;
        5: return 64'h0000_0000_ffff_ffff;
        default: return {$urandom(), $urandom()};
      endcase
    endfunction

    function logic [DATA_W-1:0] atomic_operand(logic [63:0] first, logic [63:0] second);
      return {second, first};
    endfunction

    function void expect_atomic(string step, eh_tb_cl_atomic request, bit err);
      if (request == null) return;
      if (!request.answered) fail($sformatf("%s: no AtomicData", step));
      else if (request.err != err) fail($sformatf("%s: AtomicData err %0d", step, request.err));
    endfunction

    // the line's value at the offset is set first with a SWAP, so the next operation meets a known value
    task automatic atomic_on_value(int c, line_t line, int unsigned offset, atomic_op_e kind, bit wide,
                                   logic [63:0] value, logic [63:0] argument, logic [63:0] swap,
                                   output eh_tb_cl_atomic request);
      atomic_op(c, line, offset, ATOM_SWAP, wide, atomic_operand(value, '0), request);
      atomic_op(c, line, offset, kind, wide, atomic_operand(argument, swap), request);
    endtask

    task automatic test_atomic_basic();
      eh_tb_cl_atomic atomic;
      eh_tb_cl_req    request;
      line_t          line;
      int unsigned    bytes;
      int unsigned    samples[$];
      int unsigned    total;
      int unsigned    first_cycle;
      int unsigned    last_cycle;
      int unsigned    count;
      line_t          pools[MAX_CLUSTERS][$];
      int             other = num_clusters - 1;
      start_up();
      mark();

      // every operation and size on fresh lines: one memory read and one write, no snoop
      for (int kind = 0; kind <= int'(ATOM_UMAX); kind++) begin
        atomic_op_e operation = atomic_op_e'(kind);
        for (int wide = 0; wide < 2; wide++) begin
          bytes = wide ? 8 : 4;
          line = fresh_line();
          atomic_op(0, line, urand_range(0, 64 / bytes - 1) * bytes, operation, wide[0],
                    atomic_operand(atomic_corner(), atomic_corner()), atomic);
          expect_atomic("atomic on a fresh line", atomic, 0);
          expect_step($sformatf("%s size %0d on a fresh line", operation.name(), bytes), 1, 1);
        end
      end

      // limits, wrap-around and CAS both ways, at every aligned offset of one line
      line = fresh_line();
      for (int wide = 0; wide < 2; wide++) begin
        bytes = wide ? 8 : 4;
        for (int unsigned offset = 0; offset < 64; offset += bytes) begin
          logic [63:0] top = wide ? 64'hffff_ffff_ffff_ffff : 64'hffff_ffff;
          logic [63:0] most = wide ? 64'h7fff_ffff_ffff_ffff : 64'h7fff_ffff;
          logic [63:0] least = wide ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
          atomic_on_value(1, line, offset, ATOM_ADD, wide[0], top, 64'd2, '0, atomic);
          atomic_on_value(1, line, offset, ATOM_CAS, wide[0], most, most, least, atomic);
          atomic_on_value(1, line, offset, ATOM_CAS, wide[0], most, least, top, atomic);
          atomic_on_value(1, line, offset, ATOM_SMIN, wide[0], most, least, '0, atomic);
          atomic_on_value(1, line, offset, ATOM_SMAX, wide[0], least, top, '0, atomic);
          atomic_on_value(1, line, offset, ATOM_UMIN, wide[0], top, least, '0, atomic);
          atomic_on_value(1, line, offset, ATOM_UMAX, wide[0], most, top, '0, atomic);
          expect_atomic("limits", atomic, 0);
        end
      end
      wait_quiet();
      mark();

      // a line dirty in another cluster: SnpUnique to the owner, its data, one memory write
      line = fresh_line();
      op(other, REQ_READ_UNIQUE, line, request);
      clusters[other].store(line, 2);
      mark();
      atomic_op(0, line, 40, ATOM_ADD, 1'b1, atomic_operand(64'd5, '0), atomic);
      expect_atomic("atomic on a line dirty elsewhere", atomic, 0);
      expect_step("atomic on a line dirty elsewhere", 0, 1, other, SNP_UNIQUE);
      expect_state("atomic on a line dirty elsewhere", other, line, CST_I);

      // a line shared by the requester and another cluster: SnpInv to both, memory read and write
      line = fresh_line();
      op(0, REQ_READ_SHARED, line, request);
      op(2, REQ_READ_SHARED, line, request);
      mark();
      atomic_op(0, line, 8, ATOM_UMAX, 1'b0, atomic_operand(64'h1234, '0), atomic);
      expect_atomic("atomic on a shared line", atomic, 0);
      expect_step("atomic on a shared line", 1, 1, 0, SNP_INV, 2, SNP_INV);
      expect_state("atomic on a shared line", 0, line, CST_I);
      expect_state("atomic on a shared line", 2, line, CST_I);

      // a line the requester holds dirty
      line = fresh_line();
      op(3, REQ_READ_UNIQUE, line, request);
      clusters[3].store(line, 0);
      mark();
      atomic_op(3, line, 4, ATOM_SWAP, 1'b0, atomic_operand(64'hfeed_beef, '0), atomic);
      expect_atomic("atomic on the requester's dirty line", atomic, 0);
      expect_step("atomic on the requester's dirty line", 0, 1, 3, SNP_UNIQUE);

      // a poisoned beat returns its old value poisoned and stays poisoned in memory
      line = fresh_line();
      memory.inject[line] = 4'b0100;
      golden.poison[line] = 4'b0100;
      golden.touch(line);
      mark();
      atomic_op(1, line, 36, ATOM_ADD, 1'b0, atomic_operand(64'd1, '0), atomic);
      expect_atomic("atomic on a poisoned beat", atomic, 0);
      if (atomic != null && !atomic.old_poison) fail("atomic on a poisoned beat: old value not poisoned");
      atomic_op(1, line, 0, ATOM_ADD, 1'b1, atomic_operand(64'd1, '0), atomic);
      if (atomic != null && atomic.old_poison) fail("atomic next to a poisoned beat: old value poisoned");
      expect_step("atomics on a poisoned line", 2, 2);

      // misaligned: err 1, and the sharer keeps its copy because nothing is snooped
      line = fresh_line();
      op(2, REQ_READ_SHARED, line, request);
      mark();
      atomic_op(0, line, 4, ATOM_ADD, 1'b1, atomic_operand(64'd1, '0), atomic);
      expect_atomic("misaligned 64-bit atomic", atomic, 1);
      atomic_op(0, line, 2, ATOM_SWAP, 1'b0, atomic_operand(64'd1, '0), atomic);
      expect_atomic("misaligned 32-bit atomic", atomic, 1);
      expect_step("misaligned atomics", 0, 0);
      expect_state("misaligned atomics", 2, line, CST_SC);
      void'(clusters[2].load(line));

      // LATENCY of a filter miss, one atomic at a time, operand at the home to AtomicData
      for (int i = 0; i < 16; i++) begin
        atomic_op(i % num_clusters, fresh_line(), 8 * urand_range(0, 7), atomic_op_e'(i % 7), 1'b1,
                  atomic_operand(atomic_corner(), atomic_corner()), atomic);
        if (atomic != null) samples.push_back(atomic.latency);
        wait_quiet();
      end
      total = 0;
      foreach (samples[i]) total += samples[i];
      $display("MEASURE atomic_latency: min %0d mean %0.2f max %0d cycles over %0d filter-miss atomics",
               samples.min() [0], real'(total) / samples.size(), samples.max() [0], samples.size());

      // THROUGHPUT of every cluster running atomics on lines of its own
      for (int c = 0; c < num_clusters; c++)
      for (int i = 0; i < 64; i++) pools[c].push_back(random_line());
      wait_quiet();
      first_cycle = cycle;
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          atomic_stream(index, pools[index]);
        join_none
      end
      wait fork;
      last_cycle = cycle;
      wait_quiet();
      count = num_clusters * 64;
      $display("MEASURE atomic_throughput: %0d clusters, %0d atomics on distinct lines in %0d cycles, %0.1f per 100 cycles",
               num_clusters, count, last_cycle - first_cycle, 100.0 * count / real'(last_cycle - first_cycle));

      final_check();
    endtask

    // up to four atomics of one cluster in flight, each on a line of its own
    task automatic atomic_stream(int c, line_t pool[$]);
      foreach (pool[i]) begin
        if (stop) break;
        while (clusters[c].outstanding() >= 4) @(negedge ctl.clk);
        void'(clusters[c].start_atomic(pool[i], 8 * urand_range(0, 7), atomic_op_e'(urand_range(0, 6)),
                                       1'b1, atomic_operand(atomic_corner(), atomic_corner())));
        @(negedge ctl.clk);
      end
      while (clusters[c].outstanding() != 0) @(negedge ctl.clk);
    endtask
