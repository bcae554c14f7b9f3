    // REGISTERS OF ONE SLICE
    // PADDR[12] selects the slice's register block at the two-slice top. The slice is driven only
    // inside a transfer that holds the APB, so a plain csr_read beside it still reaches slice 0.
    task automatic csr_transfer_at(int slice, logic [11:0] address, bit write, logic [31:0] value,
                                   output logic [31:0] read_value, output bit error);
      int unsigned waited = 0;
      apb_lock.get(1);
      @(negedge ctl.clk);
      last_setup = cycle + 1 - reset_cycle;
      ctl.psel    <= 1'b1;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= write;
      ctl.pslice  <= 1'(slice);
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
      ctl.pslice  <= 1'b0;
      apb_lock.put(1);
    endtask

    task automatic csr_read_at(int slice, logic [11:0] address, output logic [31:0] value);
      bit error;
      csr_transfer_at(slice, address, 0, '0, value, error);
      if (error && csr_errors++ < 8) fail($sformatf("APB read of 0x%03h in slice %0d failed", address, slice));
      else if (error) errors++;
    endtask

    task automatic csr_write_at(int slice, logic [11:0] address, logic [31:0] value);
      logic [31:0] ignored;
      bit error;
      csr_transfer_at(slice, address, 1, value, ignored, error);
      if (error) fail($sformatf("APB write of 0x%08h to 0x%03h in slice %0d failed", value, address, slice));
    endtask

    // settings that every slice must share, such as TIMEOUT or IRQ_ENABLE
    task automatic csr_write_slices(logic [11:0] address, logic [31:0] value);
      for (int slice = 0; slice < NUM_SLICES; slice++) csr_write_at(slice, address, value);
    endtask

    task automatic expect_csr_at(int slice, string what, logic [11:0] address, logic [31:0] mask,
                                 logic [31:0] expected);
      logic [31:0] value;
      csr_read_at(slice, address, value);
      if ((value & mask) !== (expected & mask))
        fail($sformatf("%s: register 0x%03h of slice %0d reads 0x%08h, expected 0x%08h under mask 0x%08h",
                       what, address, slice, value, expected, mask));
    endtask

    task automatic wait_csr_at(int slice, string what, logic [11:0] address, logic [31:0] mask,
                               logic [31:0] expected, int unsigned limit);
      logic [31:0] value;
      int unsigned start = cycle;
      do begin
        csr_read_at(slice, address, value);
        if ((value & mask) === (expected & mask)) return;
      end while (cycle - start < limit);
      fail($sformatf("%s: register 0x%03h of slice %0d reads 0x%08h, not 0x%08h under mask 0x%08h after %0d cycles",
                     what, address, slice, value, expected, mask, limit));
    endtask

    // LINES OF ONE SLICE
    function line_t fresh_line_at(int slice);
      line_t line;
      do line = fresh_line(); while (slice_of_line(line) != slice);
      return line;
    endfunction

    function line_t random_line_at(int slice);
      line_t line;
      do line = random_line(); while (slice_of_line(line) != slice);
      return line;
    endfunction

    // The n-th tag of a set whose line falls in the slice, n counted from 1. The hash takes the
    // top set bits too, so on two slices only every other tag of a set is in one slice.
    function line_t line_in_slice_set(int slice, int unsigned set, int unsigned n);
      int unsigned found = 0;
      if (NUM_SLICES == 1) return line_in_set(set, n);
      for (int unsigned tag = 1; tag < (1 << TAG_W); tag++)
        if (slice_of_line(line_in_set(set, tag)) == slice && ++found == n) return line_in_set(set, tag);
      fail($sformatf("no tag %0d of set 0x%03h in slice %0d", n, set, slice));
      return line_in_set(set, n);
    endfunction

    // EVENT COUNTERS OF EACH SLICE
    // Both slices count the same eight events over all agents while light traffic runs on lines of
    // both. Each event is attributed at the ports: a request by the slice of its line, a snoop,
    // RetryAck or PCrdGrant by its htid, a memory access by its ID. A retried request is taken back
    // when its RetryAck arrives, because the counters count accepted requests only.
    localparam logic [11:0] REG_SLICE_ID = 12'h00C;

    int unsigned slice_events[NUM_SLICES][32];
    bit          counting_slices;

    task automatic count_slice_events();
      while (counting_slices) begin
        @(posedge ctl.clk);
        for (int c = 0; c < num_clusters; c++) begin
          virtual eh_tb_link_if link = clusters[c].vif;
          if (link.req_valid === 1'b1)
            slice_events[slice_of_line(line_t'(link.req_addr >> OFFSET_W))][EV_READ_SHARED+int'(link.req_opcode)]++;
          if (link.snp_valid === 1'b1) slice_events[slice_of_htid(link.snp_htid)][EV_SNP_INV+int'(link.snp_opcode)]++;
          if (link.rspd_valid === 1'b1 && link.rspd_opcode == RSPD_RETRY_ACK) begin
            int slice = slice_of_htid(link.rspd_htid);
            slice_events[slice][EV_RETRY]++;
            if (clusters[c].by_txn.exists(int'(link.rspd_txn_id)))
              slice_events[slice][EV_READ_SHARED+int'(clusters[c].by_txn[int'(link.rspd_txn_id)].op)]--;
          end
          if (link.rspd_valid === 1'b1 && link.rspd_opcode == RSPD_PCRD_GRANT)
            slice_events[slice_of_htid(link.rspd_htid)][EV_CREDIT_GRANT]++;
        end
        if (memory.vif.arvalid === 1'b1 && memory.vif.arready === 1'b1) slice_events[slice_of_htid(memory.vif.arid)][EV_MEM_READ]++;
        if (memory.vif.awvalid === 1'b1 && memory.vif.awready === 1'b1) slice_events[slice_of_htid(memory.vif.awid)][EV_MEM_WRITE]++;
      end
    endtask

    task automatic test_regs_slices();
      int unsigned events[8] = '{EV_READ_SHARED, EV_READ_UNIQUE, EV_WRITE_BACK, EV_EVICT, EV_SNP_INV,
                                 EV_SNP_FWD_SHARED, EV_MEM_READ, EV_MEM_WRITE};
      line_t       pool[$];
      logic [31:0] low, high;

      start_up();
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int n = 0; n < 8; n++)
          csr_write_at(slice, REG_CNT_SEL + 12'(4 * n), {6'b0, AGENTS_ALL[9:0], 11'b0, events[n][4:0]});
        csr_write_at(slice, REG_CNT_CTRL, 32'hFF);
        csr_write_at(slice, REG_CNT_CLEAR, 32'hFF);
      end
      for (int i = 0; i < 16; i++) pool.push_back(fresh_line_at(i % NUM_SLICES));
      foreach (slice_events[slice, code]) slice_events[slice][code] = 0;
      for (int c = 0; c < num_clusters; c++) clusters[c].max_outstanding = 2;

      // The counter runs one fork deeper, so that the wait fork of the traffic does not wait for it.
      counting_slices = 1;
      fork
        fork
          count_slice_events();
        join_none
      join
      all_traffic(40, 12, pool, 30, 2);
      wait_quiet();
      wait_cycles(8);
      counting_slices = 0;
      wait_cycles(1);
      for (int slice = 0; slice < NUM_SLICES; slice++) csr_write_at(slice, REG_CNT_CTRL, 32'h1FF);

      for (int slice = 0; slice < NUM_SLICES; slice++)
        for (int n = 0; n < 8; n++) begin
          int unsigned expected = slice_events[slice][events[n]];
          csr_read_at(slice, REG_CNT_LO + 12'(8 * n), low);
          csr_read_at(slice, REG_CNT_LO + 12'(8 * n + 4), high);
          $display("slice %0d counter %0d event %0d: %0d, ports %0d", slice, n, events[n],
                   {high[15:0], low}, expected);
          if ({high[15:0], low} != 48'(expected))
            fail($sformatf("slice %0d counter %0d (event %0d) holds %0d, the ports saw %0d", slice, n,
                           events[n], {high[15:0], low}, expected));
          if (expected == 0 && events[n] inside {EV_READ_SHARED, EV_MEM_READ})
            fail($sformatf("event %0d never happened in slice %0d, so its counter checks nothing",
                           events[n], slice));
        end
      for (int slice = 0; slice < NUM_SLICES; slice++) csr_write_at(slice, REG_CNT_CTRL, 32'h0);

      // each block names its slice and the slice count
      for (int slice = 0; slice < NUM_SLICES; slice++)
        expect_csr_at(slice, "SLICE_ID", REG_SLICE_ID, 32'hFFFF_FFFF, {16'b0, 8'(NUM_SLICES), 8'(slice)});
      final_check();
    endtask

    // FENCED WORK IN EVERY SLICE
    // As fence_bound, with twice the waiting requests on two slices and lines taken from each slice in
    // turn. The bound is timed from the first cycle of the fence interrupt, which is the OR of the
    // slices, to the last request of each slice that waited on the hung sharer without a retry.
    // READMIT is then written in slice 0 alone, which must only arm the cluster, and then in slice 1.
    task automatic test_fence_slices();
      eh_tb_cl_req     waiting[$];
      eh_tb_io_txn     writes[$];
      line_t           lines[$];
      eh_tb_cl_req     request;
      int              hung = num_clusters - 1;
      int              per_cluster = NUM_SLICES * 32 / (num_clusters - 1) + 1;
      int unsigned     fence_at, hang_at, last_done[NUM_SLICES], held_up[NUM_SLICES];
      logic     [31:0] status;

      for (int c = 0; c < num_clusters; c++) clusters[c].max_outstanding = 32;
      start_up();
      csr_write_slices(REG_IRQ_ENABLE, 32'h7);
      for (int i = 0; i < per_cluster * (num_clusters - 1) + 2 * num_io; i++) begin
        line_t line = fresh_line_at(i % NUM_SLICES);
        op(hung, REQ_READ_SHARED, line, request);
        lines.push_back(line);
      end
      csr_write_slices(REG_ERR_CLEAR, 32'hFFFF_FFFF);
      csr_write_slices(REG_IRQ_STATUS, 32'h7);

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
      while (ctl.irq_fence !== 1'b1 && cycle - hang_at < 20000) @(negedge ctl.clk);
      fence_at = cycle;
      if (ctl.irq_fence !== 1'b1) fail("the hung sharer was never fenced");
      clusters[hung].fence_seen = cycle;

      foreach (waiting[i]) wait_done(waiting[i], "request waiting on the hung sharer");
      foreach (writes[i]) wait_io(writes[i], "I/O write waiting on the hung sharer");
      wait_healthy_quiet(hung);
      foreach (writes[i]) begin
        int slice = slice_of_line(writes[i].line);
        held_up[slice]++;
        if (writes[i].done_cycle > last_done[slice]) last_done[slice] = writes[i].done_cycle;
      end
      foreach (waiting[i])
        if (waiting[i].resend_cycle == 0) begin
          int slice = slice_of_line(waiting[i].line);
          held_up[slice]++;
          if (waiting[i].done_cycle > last_done[slice]) last_done[slice] = waiting[i].done_cycle;
        end
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        $display("MEASURE fence_bound slice %0d: %0d cycles from the first fence interrupt to the last of %0d waiting requests (requirement 2000)",
                 slice, last_done[slice] - fence_at, held_up[slice]);
        if (held_up[slice] == 0) fail($sformatf("no request of slice %0d waited on the hung sharer", slice));
        if (last_done[slice] > fence_at + 2000)
          fail($sformatf("the fenced cluster's work in slice %0d took more than 2,000 cycles", slice));
      end

      // both slices fence and sweep, and each records the fence
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        wait_csr_at(slice, "sweep done", REG_FENCE_STATUS, 32'(1) << (16 + hung), 32'(1) << (16 + hung), 60000);
        expect_csr_at(slice, "FENCE_STATUS.FENCED", REG_FENCE_STATUS, 32'hFF, 32'(1) << hung);
        expect_csr_at(slice, "ERR_FENCE count", REG_FENCE_COUNT, 32'hFFFF, 32'd1);
        expect_csr_at(slice, "IRQ_STATUS.FENCE", REG_IRQ_STATUS, 32'h4, 32'h4);
      end

      // one READMIT only arms the cluster, so it stays fenced everywhere and gets no credit
      clusters[hung].readmit();
      csr_write_at(0, REG_READMIT, 32'(1) << hung);
      wait_cycles(64);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        csr_read_at(slice, REG_FENCE_STATUS, status);
        if (NUM_SLICES == 1 && status[hung]) fail($sformatf("cluster %0d still fenced after READMIT", hung));
        if (NUM_SLICES > 1 && !status[hung])
          fail($sformatf("cluster %0d re-admitted in slice %0d by the READMIT of slice 0 alone", hung, slice));
        if (NUM_SLICES > 1) expect_csr_at(slice, "ERR_FENCE count while armed", REG_FENCE_COUNT, 32'hFFFF, 32'd1);
      end
      if (NUM_SLICES > 1 && !clusters[hung].awaiting_home)
        fail($sformatf("cluster %0d got a credit before every slice had re-admitted it", hung));

      for (int slice = 1; slice < NUM_SLICES; slice++) csr_write_at(slice, REG_READMIT, 32'(1) << hung);
      wait_cycles(64);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        expect_csr_at(slice, "FENCE_STATUS.FENCED after READMIT", REG_FENCE_STATUS, 32'(1) << hung, 32'h0);
        expect_csr_at(slice, "ERR_FENCE count after READMIT", REG_FENCE_COUNT, 32'hFFFF, 32'd1);
      end
      for (int i = 0; i < 2 * NUM_SLICES; i++) begin
        line_t line = fresh_line_at(i % NUM_SLICES);
        op(hung, i / NUM_SLICES % 2 ? REQ_READ_UNIQUE : REQ_READ_SHARED, line, request);
        if (!request.done) fail($sformatf("re-admitted cluster %0d got no answer", hung));
        else void'(clusters[hung].load(line));
      end
      final_check();
    endtask
