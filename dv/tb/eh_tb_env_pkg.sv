// Test environment: handles on every model, waits, random traffic and the end-of-test checks.
package eh_tb_env_pkg;
  import eh_pkg::*;
  import eh_tb_pkg::*;
  import eh_tb_cluster_pkg::*;
  import eh_tb_axi_pkg::*;

  class eh_tb_env;
    int                  num_clusters;
    int                  num_io;
    eh_tb_cluster        clusters       [MAX_CLUSTERS];
    eh_tb_io_master      masters        [  NUM_AGENTS];
    eh_tb_mem_slave      memory;
    virtual eh_tb_ctl_if ctl;
    bit                  stop;
    int unsigned         quiet_limit                    = 20000;
    int unsigned         next_line_seed;
    int unsigned         atomic_percent                 = 0;  // cluster operations sent as atomics
    int unsigned         misaligned_percent             = 0;

    // TIME
    task automatic wait_cycles(int unsigned count);
      repeat (count) @(negedge ctl.clk);
    endtask

    task automatic wait_done(eh_tb_cl_req request, string what);
      int unsigned start = cycle;
      if (request == null) return;
      while (!request.done) begin
        @(negedge ctl.clk);
        if (cycle - start > quiet_limit) begin
          fail($sformatf("%s did not complete in %0d cycles", what, quiet_limit));
          return;
        end
      end
    endtask

    task automatic wait_io(eh_tb_io_txn txn, string what);
      int unsigned start = cycle;
      while (!txn.done) begin
        @(negedge ctl.clk);
        if (cycle - start > quiet_limit) begin
          fail($sformatf("%s did not complete in %0d cycles", what, quiet_limit));
          return;
        end
      end
    endtask

    function bit all_idle();
      for (int c = 0; c < num_clusters; c++) if (!clusters[c].idle()) return 0;
      for (int p = 0; p < num_io; p++) if (!masters[p].idle()) return 0;
      return memory.idle();
    endfunction

    task automatic wait_quiet();
      int unsigned start = cycle;
      int          calm = 0;
      while (calm < 32) begin
        @(negedge ctl.clk);
        calm = all_idle() ? calm + 1 : 0;
        if (cycle - start > quiet_limit) begin
          fail($sformatf("traffic did not drain in %0d cycles", quiet_limit));
          report_open();
          return;
        end
      end
    endtask

    function void report_open();
      for (int c = 0; c < num_clusters; c++)
      foreach (clusters[c].by_txn[txn])
      $display(
          "  cluster %0d txn %0d %s line 0x%07h open since cycle %0d",
          c,
          txn,
          clusters[c].by_txn[txn].op.name(),
          clusters[c].by_txn[txn].line,
          clusters[c].by_txn[txn].start_cycle
      );
      for (int p = 0; p < num_io; p++)
      if (!masters[p].idle())
        $display("  I/O port %0d has %0d transfers open", p, masters[p].open_count);
      if (!memory.idle()) $display("  memory has transfers open");
    endfunction

    // RESET
    task automatic reset_dut(int unsigned cycles);
      @(negedge ctl.clk);
      ctl.rst_n <= 1'b0;
      wait_cycles(cycles);
      ctl.rst_n <= 1'b1;
    endtask

    task automatic wait_init();
      int unsigned start = cycle;
      while (!ctl.init_done) begin
        @(negedge ctl.clk);
        if (cycle - start > 4096) begin
          fail("the home returned no credit after reset");
          return;
        end
      end
      wait_cycles(16);
    endtask

    // LINES
    // Fresh lines are spread over sets with a stride so that a test starts with misses.
    function line_t fresh_line();
      next_line_seed++;
      return line_t'(26'h0100000 + next_line_seed * 26'h0000101);
    endfunction

    function line_t line_in_set(int unsigned set, int unsigned tag);
      return {TAG_W'(tag), SET_W'(set)};
    endfunction

    // DIRECTED OPERATIONS
    task automatic op(int c, req_op_e kind, line_t line, output eh_tb_cl_req request);
      wait_until_startable(c, kind, line);
      request = clusters[c].start(kind, line);
      wait_done(request, $sformatf("cluster %0d %s line 0x%07h", c, kind.name(), line));
    endtask

    task automatic wait_until_startable(int c, req_op_e kind, line_t line);
      int unsigned start = cycle;
      @(negedge ctl.clk);
      while (clusters[c].busy(
          line
      ) || clusters[c].outstanding() >= 32) begin
        @(negedge ctl.clk);
        if (cycle - start > quiet_limit) break;
      end
    endtask

    task automatic io_read(int p, line_t line);
      eh_tb_io_txn txn;
      @(negedge ctl.clk);
      txn = masters[p].start_read(line, urand_range(0, 15));
      wait_io(txn, $sformatf("I/O port %0d read of line 0x%07h", p, line));
    endtask

    task automatic io_write(int p, line_t line);
      eh_tb_io_txn txn;
      @(negedge ctl.clk);
      while (!masters[p].can_write(line)) @(negedge ctl.clk);
      txn = masters[p].start_write(line, urand_range(0, 15));
      wait_io(txn, $sformatf("I/O port %0d write of line 0x%07h", p, line));
    endtask

    function void expect_value(string what, int actual, int expected);
      if (actual != expected) fail($sformatf("%s: %0d, expected %0d", what, actual, expected));
    endfunction

    function int total_snoops(snp_op_e kind);
      int sum = 0;
      for (int c = 0; c < num_clusters; c++) sum += snoops_of(c, kind);
      return sum;
    endfunction

    function int snoops_of(int c, snp_op_e kind);
      return clusters[c].snoop_count.exists(kind) ? clusters[c].snoop_count[kind] : 0;
    endfunction

    // RANDOM TRAFFIC
    task automatic cluster_traffic(int c, int unsigned count, line_t pool[$], int unsigned gap);
      eh_tb_cluster cluster = clusters[c];
      for (int unsigned n = 0; n < count && !stop; n++) begin
        line_t        line;
        cache_state_e current;
        int unsigned  roll;

        wait_cycles(urand_range(1, gap + 1));
        while (cluster.outstanding() >= cluster.max_outstanding && !stop) @(negedge ctl.clk);
        if (stop) break;

        if (cluster.held_lines() > cluster.capacity && make_room(c)) continue;

        line = pool[urand_range(0, pool.size()-1)];
        if (cluster.busy(line)) continue;
        if (chance(atomic_percent)) begin
          void'(random_atomic(c, line));
          continue;
        end
        current = cluster.state_of(line);
        roll = urand_range(0, 99);
        case (current)
          CST_I: begin
            if (roll < 50) void'(cluster.start(REQ_READ_SHARED, line));
            else void'(cluster.start(REQ_READ_UNIQUE, line));
          end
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

    function void drop_shared(int c, line_t line);
      if (clusters[c].evict_shared) void'(clusters[c].start(REQ_EVICT, line));
      else clusters[c].drop_line(line);
    endfunction

    function bit make_room(int c);
      line_t candidates[$];
      line_t line;
      foreach (clusters[c].state[held]) if (!clusters[c].busy(held)) candidates.push_back(held);
      if (candidates.size() == 0) return 0;
      line = candidates[urand_range(0, candidates.size()-1)];
      case (clusters[c].state[line])
        CST_UD:  void'(clusters[c].start(REQ_WRITE_BACK, line));
        CST_UC:  void'(clusters[c].start(REQ_EVICT, line));
        default: drop_shared(c, line);
      endcase
      return 1;
    endfunction

    task automatic io_traffic(int p, int unsigned count, line_t pool[$], int unsigned write_percent,
                              int unsigned gap);
      eh_tb_io_master master = masters[p];
      for (int unsigned n = 0; n < count && !stop; n++) begin
        line_t line;
        wait_cycles(urand_range(1, gap + 1));
        while (master.open_count >= master.max_outstanding && !stop) @(negedge ctl.clk);
        if (stop) break;
        line = pool[urand_range(0, pool.size()-1)];
        if (chance(write_percent) && master.can_write(line) && golden.get_poison(line) == 0)
          void'(master.start_write(line, urand_range(0, 15)));
        else void'(master.start_read(line, urand_range(0, 15)));
      end
    endtask

    // RANDOM AXI SHAPES
    // Legal AXI4 bursts that start in a line of the pool: every type and size, unaligned starts,
    // INCR up to 256 beats within its 4 KiB page, and now and then an exclusive access.
    function eh_tb_io_txn random_burst(line_t pool[$], bit write);
      eh_tb_io_txn txn = new();
      line_t       line = pool[urand_range(0, pool.size()-1)];
      int          roll = urand_range(0, 99);
      int unsigned room;
      txn.write = write;
      txn.id    = urand_range(0, 15);
      txn.size  = urand_range(0, 4);
      txn.addr  = {line, 6'(urand_range(0, 63))};
      if (roll < 50) begin
        txn.burst = BURST_INCR;
        roll = urand_range(0, 99);
        txn.len = roll < 70 ? urand_range(0, 15) : roll < 92 ? urand_range(16, 63) : urand_range(64, 255);
        room = (4096 - ((txn.addr >> txn.size) << txn.size) % 4096) >> txn.size;
        if (txn.len >= room) txn.len = room - 1;
      end else if (roll < 80) begin
        int lengths[4] = '{1, 3, 7, 15};
        txn.burst = BURST_WRAP;
        txn.len   = lengths[urand_range(0, 3)];
        txn.addr  = (txn.addr >> txn.size) << txn.size;
      end else begin
        txn.burst = BURST_FIXED;
        txn.len   = urand_range(0, 15);
      end
      if (chance(8)) begin
        int beats = 1 << urand_range(0, 3);
        txn.burst = BURST_INCR;
        txn.len   = beats - 1;
        if ((beats << txn.size) > 128) txn.size = $clog2(128 / beats);
        txn.addr  = (txn.addr / (beats << txn.size)) * (beats << txn.size);
        txn.lock  = 1;
      end
      return txn;
    endfunction

    function bit clean_lines(eh_tb_io_txn txn);
      line_t lines[$];
      txn.lines_of(lines);
      foreach (lines[i]) if (golden.get_poison(lines[i]) != 0) return 0;
      return 1;
    endfunction

    task automatic io_shape_traffic(int p, int unsigned count, line_t pool[$],
                                    int unsigned write_percent, int unsigned gap);
      eh_tb_io_master master = masters[p];
      for (int unsigned n = 0; n < count && !stop; n++) begin
        eh_tb_io_txn txn;
        wait_cycles(urand_range(1, gap + 1));
        while (master.open_count >= master.max_outstanding && !stop) @(negedge ctl.clk);
        if (stop) break;
        txn = random_burst(pool, chance(write_percent));
        if (txn.write && !(master.can_write_burst(txn) && clean_lines(txn))) txn.write = 0;
        void'(master.start(txn));
      end
    endtask

    function int unsigned shape_total(int kind, int size);
      int unsigned total = 0;
      for (int p = 0; p < num_io; p++) total += masters[p].shapes[kind][size];
      return total;
    endfunction

    function void report_shapes();
      string names[3] = '{"FIXED", "INCR", "WRAP"};
      for (int kind = 0; kind < 3; kind++)
      $display("I/O bursts %s of 1, 2, 4, 8, 16 bytes a beat: %0d %0d %0d %0d %0d", names[kind],
               shape_total(kind, 0), shape_total(kind, 1), shape_total(kind, 2),
               shape_total(kind, 3), shape_total(kind, 4));
    endfunction

    function void expect_every_shape();
      for (int kind = 0; kind < 3; kind++)
      for (int size = 0; size < 5; size++)
      if (shape_total(kind, size) == 0)
        fail($sformatf("no burst of type %0d with %0d bytes a beat completed", kind, 1 << size));
    endfunction

    // Runs every cluster and I/O port on the pool at once.
    task automatic all_traffic(int unsigned cluster_ops, int unsigned io_ops, line_t pool[$],
                               int unsigned write_percent, int unsigned gap);
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          cluster_traffic(index, cluster_ops, pool, gap);
        join_none
      end
      for (int p = 0; p < num_io; p++) begin
        automatic int index = p;
        fork
          io_traffic(index, io_ops, pool, write_percent, gap * 2);
        join_none
      end
      wait fork;
    endtask

    // The same with random AXI shapes on every port.
    task automatic all_shape_traffic(int unsigned cluster_ops, int unsigned io_ops, line_t pool[$],
                                     int unsigned write_percent, int unsigned gap);
      for (int c = 0; c < num_clusters; c++) begin
        automatic int index = c;
        fork
          cluster_traffic(index, cluster_ops, pool, gap);
        join_none
      end
      for (int p = 0; p < num_io; p++) begin
        automatic int index = p;
        fork
          io_shape_traffic(index, io_ops, pool, write_percent, gap * 2);
        join_none
      end
      wait fork;
    endtask

    // FAR ATOMICS
    // Operands lean on the limits, so that signed and unsigned compares differ and ADD wraps.
    function logic [63:0] edge_value(int bytes);
      logic [63:0] top = bytes == 8 ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
      logic [63:0] ones = bytes == 8 ? '1 : 64'hFFFF_FFFF;
      case (urand_range(0, 7))
        0: return top;
        1: return top - 1;
        2: return ones;
        3: return '0;
        4: return 64'd1;
        5: return ones - urand_range(0, 15);
        default: return {$urandom, $urandom} & ones;
      endcase
    endfunction

    function eh_tb_cl_atomic random_atomic(int c, line_t line);
      atomic_op_e  kind = atomic_op_e'(urand_range(0, 6));
      int          bytes = chance(50) ? 8 : 4;
      int          offset = urand_range(0, 64 / bytes - 1) * bytes;
      logic [63:0] operand = edge_value(bytes);
      if (chance(misaligned_percent)) offset = (offset + urand_range(1, bytes - 1)) % 64;
      if (kind == ATOM_CAS && chance(50)) operand = golden.bytes_at(line, offset, bytes);
      return start_atomic_at(c, line, offset, kind, bytes, operand, edge_value(bytes));
    endfunction

    // A 32-bit operand beat gets random upper halves, which the home must ignore.
    function logic [DATA_W-1:0] operand_beat(int bytes, logic [63:0] operand, logic [63:0] swap);
      if (bytes == 8) return {swap, operand};
      return {32'($urandom), swap[31:0], 32'($urandom), operand[31:0]};
    endfunction

    function eh_tb_cl_atomic start_atomic_at(int c, line_t line, int offset, atomic_op_e kind,
                                             int bytes, logic [63:0] operand, logic [63:0] swap);
      return clusters[c].start_atomic(line, offset, kind, bytes == 8,
                                      operand_beat(bytes, operand, swap));
    endfunction

    task automatic atomic(int c, line_t line, int offset, atomic_op_e kind, int bytes,
                          logic [63:0] operand, logic [63:0] swap, output eh_tb_cl_atomic request);
      wait_until_startable(c, REQ_ATOMIC, line);
      request = start_atomic_at(c, line, offset, kind, bytes, operand, swap);
      wait_done(request, $sformatf("cluster %0d %s line 0x%07h offset %0d", c, kind.name(), line,
                                   offset));
    endtask

    function void report_atomics();
      int unsigned total;
      foreach (atomic_seen[kind, size]) total += atomic_seen[kind][size];
      $display("atomics: %0d completed, CAS %0d matched and %0d failed", total, cas_matched,
               cas_failed);
    endfunction

    // END OF TEST
    task automatic flush_all();
      for (int c = 0; c < num_clusters; c++) begin
        line_t lines[$];
        foreach (clusters[c].state[line]) lines.push_back(line);
        foreach (lines[i]) begin
          while (clusters[c].outstanding() >= 8) @(negedge ctl.clk);
          if (clusters[c].busy(lines[i]) || !clusters[c].state.exists(lines[i])) continue;
          case (clusters[c].state[lines[i]])
            CST_UD:  void'(clusters[c].start(REQ_WRITE_BACK, lines[i]));
            CST_UC:  void'(clusters[c].start(REQ_EVICT, lines[i]));
            CST_SC:  void'(clusters[c].start(REQ_EVICT, lines[i]));
            default: ;
          endcase
        end
      end
      wait_quiet();
    endtask

    // Memory must hold the golden value of every line once the clusters are flushed.
    task automatic final_check();
      int unsigned checked;
      wait_quiet();
      flush_all();
      for (int c = 0; c < num_clusters; c++) begin
        if (clusters[c].state.num() != 0)
          fail($sformatf(
               "cluster %0d still holds %0d lines after the flush", c, clusters[c].state.num()));
        if (!clusters[c].credits_home_full())
          fail($sformatf(
               "cluster %0d holds REQ %0d RSP %0d DAT %0d credits after drain, expected %0d %0d %0d",
               c,
               clusters[c].req_credits,
               clusters[c].rspu_credits,
               clusters[c].datu_credits,
               REQ_CREDITS,
               RSP_UP_CREDITS,
               DAT_UP_CREDITS
               ));
        if (clusters[c].protocol_credits != 0 || clusters[c].retries_open != 0)
          fail($sformatf(
               "cluster %0d: %0d protocol credits unused, %0d retries unanswered",
               c,
               clusters[c].protocol_credits,
               clusters[c].retries_open
               ));
      end
      foreach (golden.touched[i]) begin
        line_t            line = golden.touched[i];
        line_data_t       expected = golden.get(line);
        line_data_t       actual = memory.line_of_image(line);
        logic       [3:0] bits = golden.get_poison(line);
        checked++;
        for (int beat = 0; beat < BEATS; beat++)
        if (!bits[beat] && beat_of(actual, beat) !== beat_of(expected, beat))
          fail($sformatf(
               "memory line 0x%07h beat %0d holds %h, expected %h",
               line,
               beat,
               beat_of(
                   actual, beat
               ),
               beat_of(
                   expected, beat
               )
               ));
        if (memory.poison_of_image(line) !== bits)
          fail($sformatf(
               "memory line 0x%07h poison %b, expected %b", line, memory.poison_of_image(line), bits
               ));
      end
      $display("final check: %0d lines compared with the golden memory", checked);
    endtask

    function void summary();
      int unsigned requests, io_transfers;
      for (int c = 0; c < num_clusters; c++) requests += clusters[c].completed;
      for (int p = 0; p < num_io; p++) io_transfers += masters[p].completed;
      $display(
          "traffic: %0d cluster requests, %0d I/O transfers, %0d memory reads, %0d memory writes",
          requests, io_transfers, memory.read_count, memory.write_count);
      $display(
          "traffic: %0d retries, %0d credit grants, snoops Inv %0d Unique %0d Shared %0d FwdShared %0d FwdUnique %0d",
          retries, credit_grants, total_snoops(SNP_INV), total_snoops(SNP_UNIQUE), total_snoops(
          SNP_SHARED), total_snoops(SNP_FWD_SHARED), total_snoops(SNP_FWD_UNIQUE));
    endfunction
  endclass

endpackage
