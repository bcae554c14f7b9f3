    // RANDOM AXI SHAPES ON EVERY PORT
    // Lines of the pool are first held shared, unique clean and unique dirty, so the first bursts
    // meet every cached state, and the cluster traffic keeps changing them.
    task automatic test_io_random();
      line_t       pool[$];
      eh_tb_cl_req request;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = urand_range(2, 6);
        clusters[c].capacity        = urand_range(8, 24);
        clusters[c].credit_delay    = urand_range(0, 3);
      end
      for (int p = 0; p < num_io; p++) begin
        masters[p].max_outstanding = 8;
        masters[p].valid_delay     = urand_range(0, 4);
        masters[p].ready_low       = urand_range(0, 40);
        masters[p].w_gap           = urand_range(0, 30);
        masters[p].outside_strobes = 10;
      end
      memory.out_of_order = chance(50);
      memory.ready_low    = urand_range(0, 15);
      start_up();
      for (int i = 0; i < 12; i++) pool.push_back(random_line());
      for (int i = 0; i < 8; i++) pool.push_back(pool[0] + i + 1);
      for (int i = 0; i < 12; i++) begin
        int owner = i % num_clusters;
        case (i % 3)
          0: begin
            op(owner, REQ_READ_SHARED, pool[i], request);
            op((owner + 1) % num_clusters, REQ_READ_SHARED, pool[i], request);
          end
          1: op(owner, REQ_READ_UNIQUE, pool[i], request);
          default: begin
            op(owner, REQ_READ_UNIQUE, pool[i], request);
            clusters[owner].store(pool[i], i % BEATS);
          end
        endcase
      end
      fork
        for (int p = 0; p < num_io; p++) begin
          automatic int index = p;
          fork
            io_shape_traffic(index, 10, pool, 50, 0);
          join_none
        end
      join
      wait fork;
      all_shape_traffic(300, 150, pool, 40, 3);
      report_shapes();
      expect_every_shape();
      final_check();
    endtask

    // DMA STREAMS ON SIX PORTS
    // Each port streams whole-line and unaligned INCR bursts through a 4 KiB page of its own, and
    // the clusters run random traffic on lines of those pages.
    task automatic test_io_dma();
      line_t       pool[$];
      line_t       pages[NUM_AGENTS];
      int unsigned first_cycle;
      int unsigned bytes_moved;
      for (int c = 0; c < num_clusters; c++) begin
        clusters[c].max_outstanding = 4;
        clusters[c].capacity        = 16;
      end
      for (int p = 0; p < num_io; p++) masters[p].max_outstanding = 8;
      start_up();
      for (int p = 0; p < num_io; p++) begin
        pages[p] = line_t'((26'h0200000 + p * 26'h0001040) & ~26'h3F);
        for (int i = 0; i < 4; i++) pool.push_back(pages[p] + i * 13);
      end
      first_cycle = cycle;
      fork
        for (int c = 0; c < num_clusters; c++) begin
          automatic int index = c;
          fork
            cluster_traffic(index, 300, pool, 4);
          join_none
        end
        for (int p = 0; p < num_io; p++) begin
          automatic int index = p;
          fork
            dma_stream(index, pages[index], 60);
          join_none
        end
      join
      wait fork;
      wait_quiet();
      for (int p = 0; p < num_io; p++) bytes_moved += masters[p].bytes_done;
      $display("MEASURE io_dma: %0d bytes over %0d ports in %0d cycles, %0.2f bytes a cycle",
               bytes_moved, num_io, cycle - first_cycle, real'(bytes_moved) / (cycle - first_cycle));
      report_shapes();
      final_check();
    endtask

    task automatic dma_stream(int p, line_t page, int unsigned count);
      eh_tb_io_master master = masters[p];
      for (int unsigned n = 0; n < count; n++) begin
        eh_tb_io_txn txn = new();
        int unsigned room;
        while (master.open_count >= master.max_outstanding) @(negedge ctl.clk);
        txn.id    = p + n % 4;
        txn.size  = chance(80) ? 4 : urand_range(2, 3);
        txn.addr  = {page + urand_range(0, 63), 6'd0};
        if (chance(30)) txn.addr += urand_range(1, 63);
        txn.len   = urand_range(3, 63);
        room      = (4096 - ((txn.addr >> txn.size) << txn.size) % 4096) >> txn.size;
        if (txn.len >= room) txn.len = room - 1;
        txn.write = chance(50) && master.can_write_burst(txn) && clean_lines(txn);
        void'(master.start(txn));
        @(negedge ctl.clk);
      end
    endtask

    // AXI4 RULE BREAKS AND EXCLUSIVE ACCESSES
    // A burst that breaks a rule is answered SLVERR, a write changes no byte, and a read returns
    // every beat it asked for. Exclusive accesses are served as normal ones and answered OKAY.
    task automatic test_io_rules();
      eh_tb_io_txn txn;
      line_t       page = 26'h0300000;
      start_up();
      for (int p = 0; p < num_io; p++) begin
        for (int write = 0; write < 2; write++) begin
          rule_break(p, write, "INCR across 4 KiB", {page + 63, 6'd32}, 3, 4, BURST_INCR);
          rule_break(p, write, "long INCR across 4 KiB", {page + 1, 6'd0}, 255, 4, BURST_INCR);
          rule_break(p, write, "WRAP of 3 beats", {page + 2, 6'd0}, 2, 4, BURST_WRAP);
          rule_break(p, write, "WRAP of 1 beat", {page + 3, 6'd0}, 0, 2, BURST_WRAP);
          rule_break(p, write, "WRAP unaligned", {page + 4, 6'd4}, 3, 4, BURST_WRAP);
          rule_break(p, write, "FIXED of 17 beats", {page + 5, 6'd0}, 16, 4, BURST_FIXED);
          rule_break(p, write, "reserved burst type", {page + 6, 6'd0}, 3, 4, 2'b11);
          rule_break(p, write, "beat wider than the bus", {page + 7, 6'd0}, 1, 5, BURST_INCR);
        end

        for (int size = 0; size < 5; size++) begin
          txn = new();
          txn.write = p % 2 == 0;
          txn.lock  = 1;
          txn.id    = size;
          txn.size  = size;
          txn.len   = size < 4 ? 3 : 1;
          txn.addr  = {page + 16 + size, 6'd0} + 32;
          void'(masters[p].start(txn));
          wait_io(txn, $sformatf("I/O port %0d exclusive access", p));
          txn.write = !txn.write;
          txn.begun = 0;
          txn.done  = 0;
          txn.beat  = 0;
          txn.pending.delete();
          txn.windows.delete();
          void'(masters[p].start(txn));
          wait_io(txn, $sformatf("I/O port %0d exclusive access", p));
        end
        page += 26'h0000040;
      end
      final_check();
    endtask

    task automatic rule_break(int p, bit write, string what, logic [ADDR_W-1:0] addr, int len,
                              int size, logic [1:0] burst);
      eh_tb_io_txn txn = new();
      line_t       first = addr >> OFFSET_W;
      txn.write   = write;
      txn.illegal = 1;
      txn.id      = urand_range(0, 15);
      txn.addr    = addr;
      txn.len     = len;
      txn.size    = size;
      txn.burst   = burst;
      for (int i = -1; i <= (len + 1) * 32 / 64 + 1; i++) golden.touch(first + i);
      void'(masters[p].start(txn));
      wait_io(txn, $sformatf("I/O port %0d %s %s", p, write ? "write" : "read", what));
      if (txn.done)
        $display("I/O port %0d %s %s: %s", p, write ? "write" : "read", what,
                 txn.resp == RESP_SLVERR ? "SLVERR" : "not SLVERR");
    endtask
