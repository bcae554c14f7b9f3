    // REGISTER ACCESS
    localparam logic [11:0] REG_ERR_POISON_COUNT = 12'h130;
    localparam logic [11:0] REG_CNT_CTRL = 12'h200;
    localparam logic [11:0] REG_CNT_CLEAR = 12'h204;
    localparam logic [11:0] REG_CNT_OVERFLOW = 12'h208;
    localparam logic [11:0] REG_CNT_SEL = 12'h220;  // + 4n
    localparam logic [11:0] REG_CNT_LO = 12'h240;  // + 8n, HI at + 4
    localparam int unsigned CNT_FREEZE = 8;
    localparam int unsigned AGENTS_ALL = 32'h3FF;

    // event codes
    localparam int unsigned EV_CYCLES = 0;
    localparam int unsigned EV_READ_SHARED = 1;
    localparam int unsigned EV_READ_UNIQUE = 2;
    localparam int unsigned EV_CLEAN_UNIQUE = 3;
    localparam int unsigned EV_WRITE_BACK = 4;
    localparam int unsigned EV_EVICT = 5;
    localparam int unsigned EV_ATOMIC = 6;
    localparam int unsigned EV_IO_READ = 7;
    localparam int unsigned EV_IO_WRITE = 8;
    localparam int unsigned EV_RETRY = 9;
    localparam int unsigned EV_CREDIT_GRANT = 10;
    localparam int unsigned EV_SNP_INV = 11;
    localparam int unsigned EV_SNP_UNIQUE = 12;
    localparam int unsigned EV_SNP_SHARED = 13;
    localparam int unsigned EV_SNP_FWD_SHARED = 14;
    localparam int unsigned EV_SNP_FWD_UNIQUE = 15;
    localparam int unsigned EV_FORWARD = 17;
    localparam int unsigned EV_MEM_READ = 18;
    localparam int unsigned EV_MEM_WRITE = 19;
    localparam int unsigned EV_POISON_BEAT = 25;
    localparam int unsigned EV_MEM_POISON = 26;

    // Both tasks start in the cycle they are called and return in the cycle after the access
    // phase, with the cycle numbers of the setup and access phases.
    task automatic apb_write(logic [11:0] address, logic [31:0] value, logic [3:0] strobes,
                             output bit error, output int unsigned access_cycle);
      logic [31:0] read_data;
      ctl.psel    <= 1'b1;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= 1'b1;
      ctl.paddr   <= address;
      ctl.pwdata  <= value;
      ctl.pstrb   <= strobes;
      ctl.pprot   <= '0;
      apb_finish(error, access_cycle, read_data);
    endtask

    task automatic apb_read(logic [11:0] address, output logic [31:0] value, output bit error,
                            output int unsigned setup_cycle);
      int unsigned access_cycle;
      ctl.psel    <= 1'b1;
      ctl.penable <= 1'b0;
      ctl.pwrite  <= 1'b0;
      ctl.paddr   <= address;
      ctl.pwdata  <= '0;
      ctl.pstrb   <= '0;
      ctl.pprot   <= '0;
      apb_finish(error, access_cycle, value);
      setup_cycle = access_cycle - 1;
    endtask

    // PREADY, PRDATA and PSLVERR are sampled on the edge that ends the access phase.
    task automatic apb_finish(output bit error, output int unsigned access_cycle,
                              output logic [31:0] value);
      int unsigned waited = 0;
      @(negedge ctl.clk);
      ctl.penable <= 1'b1;
      access_cycle = cycle + 1;
      @(posedge ctl.clk);
      while (ctl.pready !== 1'b1 && waited < 16) begin
        @(posedge ctl.clk);
        access_cycle++;
        waited++;
      end
      if (ctl.pready !== 1'b1) fail($sformatf("APB access to 0x%03h got no PREADY", ctl.paddr));
      error = ctl.pslverr;
      value = ctl.prdata;
      @(negedge ctl.clk);
      ctl.psel    <= 1'b0;
      ctl.penable <= 1'b0;
    endtask

    task automatic reg_write(logic [11:0] address, logic [31:0] value);
      bit          error;
      int unsigned access_cycle;
      apb_write(address, value, 4'hF, error, access_cycle);
      if (error) fail($sformatf("write of 0x%03h answered PSLVERR", address));
    endtask

    task automatic reg_read(logic [11:0] address, output logic [31:0] value);
      bit          error;
      int unsigned setup_cycle;
      apb_read(address, value, error, setup_cycle);
      if (error) fail($sformatf("read of 0x%03h answered PSLVERR", address));
    endtask

    task automatic read_counter(int n, output logic [47:0] value);
      logic [31:0] low, high;
      reg_read(REG_CNT_LO + 12'(8 * n), low);
      reg_read(REG_CNT_LO + 12'(8 * n + 4), high);
      value = {high[15:0], low};
    endtask

    // PORT EVENT SNAPSHOTS
    typedef int unsigned event_counts_t[32];

    function int unsigned agent_bit(int unsigned agents, int agent);
      return (agents >> agent) & 1;
    endfunction

    // Events seen at the ports so far, by event code, for the agents selected.
    function event_counts_t port_events(int unsigned agents);
      event_counts_t result;
      foreach (result[i]) result[i] = 0;
      for (int c = 0; c < num_clusters; c++) begin
        if (!agent_bit(agents, c)) continue;
        result[EV_READ_SHARED] += port_req[c][REQ_READ_SHARED] - port_retried[c][REQ_READ_SHARED];
        result[EV_READ_UNIQUE] += port_req[c][REQ_READ_UNIQUE] - port_retried[c][REQ_READ_UNIQUE];
        result[EV_CLEAN_UNIQUE] += port_req[c][REQ_CLEAN_UNIQUE] - port_retried[c][REQ_CLEAN_UNIQUE];
        result[EV_WRITE_BACK] += port_req[c][REQ_WRITE_BACK] - port_retried[c][REQ_WRITE_BACK];
        result[EV_EVICT] += port_req[c][REQ_EVICT] - port_retried[c][REQ_EVICT];
        result[EV_ATOMIC] += port_req[c][REQ_ATOMIC] - port_retried[c][REQ_ATOMIC];
        result[EV_RETRY] += port_retry[c];
        result[EV_CREDIT_GRANT] += port_grant[c];
        result[EV_SNP_INV] += port_snoop[c][SNP_INV];
        result[EV_SNP_UNIQUE] += port_snoop[c][SNP_UNIQUE];
        result[EV_SNP_SHARED] += port_snoop[c][SNP_SHARED];
        result[EV_SNP_FWD_SHARED] += port_snoop[c][SNP_FWD_SHARED];
        result[EV_SNP_FWD_UNIQUE] += port_snoop[c][SNP_FWD_UNIQUE];
        result[EV_POISON_BEAT] += port_poison_beats[c];
      end
      for (int p = 0; p < num_io; p++) begin
        if (!agent_bit(agents, num_clusters + p)) continue;
        result[EV_IO_READ] += port_io_read_lines[p];
        result[EV_IO_WRITE] += port_io_write_lines[p];
        result[EV_POISON_BEAT] += port_poison_beats[num_clusters+p];
      end
      result[EV_FORWARD]  = port_forwards;
      result[EV_MEM_READ] = port_mem_reads;
      result[EV_MEM_WRITE] = port_mem_writes;
      return result;
    endfunction

    // Programs the eight counters, clears them, runs the traffic, freezes and compares each counter
    // with the events seen at the ports in between. A counter left out of enable must stay at 0.
    task automatic count_phase(string phase, int unsigned events[8], int unsigned agents[8],
                               logic [7:0] enable, int unsigned traffic);
      event_counts_t at_clear[8], at_freeze[8];
      int unsigned   clear_cycle, freeze_cycle;
      logic   [47:0] value, again;
      logic   [47:0] frozen[8];
      bit            error;
      for (int n = 0; n < 8; n++) reg_write(REG_CNT_SEL + 12'(4 * n), {6'b0, agents[n][9:0], 11'b0, events[n][4:0]});
      reg_write(REG_CNT_CTRL, {23'b0, 1'b0, enable});
      wait_quiet();
      for (int n = 0; n < 8; n++) at_clear[n] = port_events(agents[n]);
      apb_write(REG_CNT_CLEAR, 32'hFF, 4'hF, error, clear_cycle);
      run_count_traffic(traffic);
      wait_quiet();
      wait_cycles(8);
      for (int n = 0; n < 8; n++) at_freeze[n] = port_events(agents[n]);
      apb_write(REG_CNT_CTRL, {23'b0, 1'b1, enable}, 4'hF, error, freeze_cycle);
      wait_cycles(2);
      for (int n = 0; n < 8; n++) begin
        int unsigned expected;
        if (!enable[n]) expected = 0;
        else if (events[n] == EV_CYCLES) expected = freeze_cycle - clear_cycle;
        else expected = at_freeze[n][events[n]] - at_clear[n][events[n]];
        read_counter(n, value);
        frozen[n] = value;
        $display("%s: counter %0d event %0d agents %03h: %0d, ports %0d", phase, n, events[n],
                 agents[n], value, expected);
        if (value != 48'(expected))
          fail($sformatf("%s: counter %0d (event %0d, agents %03h) holds %0d, the ports saw %0d",
                         phase, n, events[n], agents[n], value, expected));
        if (enable[n] && events[n] != EV_CYCLES && expected == 0)
          fail($sformatf("%s: event %0d never happened, so counter %0d checks nothing", phase,
                         events[n], n));
      end

      // frozen counters hold through more traffic
      run_count_traffic(1);
      wait_quiet();
      for (int n = 0; n < 8; n++) begin
        read_counter(n, again);
        if (again != frozen[n])
          fail($sformatf("%s: counter %0d moved from %0d to %0d while frozen", phase, n, frozen[n],
                         again));
      end
      reg_write(REG_CNT_CTRL, 32'h0);
    endtask

    task automatic run_count_traffic(int unsigned kind);
      line_t       pool[$];
      eh_tb_cl_req request;
      case (kind)
        0: begin
          for (int i = 0; i < 8; i++) pool.push_back(fresh_line());
          op(0, REQ_READ_SHARED, pool[0], request);
          op(1, REQ_READ_SHARED, pool[0], request);
          op(1, REQ_READ_UNIQUE, pool[1], request);
          clusters[1].store(pool[1], 0);
          op(2, REQ_READ_SHARED, pool[1], request);
          op(1, REQ_READ_UNIQUE, pool[0], request);
          op(3, REQ_READ_UNIQUE, pool[4], request);
          clusters[3].store(pool[4], 1);
          op(3, REQ_WRITE_BACK, pool[4], request);
          io_read(0, pool[2]);
          io_read(num_io - 1, pool[0]);
          io_write(0, pool[3]);
        end
        1: begin
          for (int i = 0; i < 6; i++) pool.push_back(fresh_line());
          all_traffic(30, 10, pool, 30, 2);
        end
        default: begin
          for (int i = 0; i < 24; i++) pool.push_back(random_line());
          all_traffic(150, 40, pool, 30, 1);
          // a directed tail, so that each event a phase draws here happens whatever the random
          // stream made: ReadShared in the upper half of the clusters, ReadUnique in the lower,
          // a forward, a WriteBack and an I/O read
          pool.delete();
          for (int i = 0; i < 3; i++) pool.push_back(fresh_line());
          op(num_clusters - 1, REQ_READ_SHARED, pool[0], request);
          op(0, REQ_READ_UNIQUE, pool[1], request);
          clusters[0].store(pool[1], 0);
          op(num_clusters - 1, REQ_READ_SHARED, pool[1], request);
          op(0, REQ_READ_UNIQUE, pool[2], request);
          clusters[0].store(pool[2], 1);
          op(0, REQ_WRITE_BACK, pool[2], request);
          io_read(0, pool[0]);
        end
      endcase
    endtask

    // W1C AND CLEAR RACES
    // A poisoned memory beat is an event at a fixed cycle after its ReadShared starts, so the
    // clears below are swept across it one cycle at a time.
    // - Counter: CNT_CLEAR keeps the event when its access cycle is at or before the event's cycle.
    //   The CYCLES check of count_phase pins the same rule down exactly.
    // - IRQ_STATUS: the earliest read of ERR_POISON_COUNT that sees the event gives the cycle the
    //   event lands. A W1C whose access phase is the cycle before it must leave UE set, and one a
    //   cycle later clears it.
    bit record_seen;  // the last read of poison_read_with_write saw the event

    task automatic clear_races();
      int last_counted = -1000;
      int last_set = -1000;
      int first_seen = 1000;
      bit seen_counted[$], seen_set[$], seen_record[$];
      reg_write(REG_CNT_SEL, {6'b0, 10'h3FF, 11'b0, 5'(EV_MEM_POISON)});
      reg_write(REG_CNT_CTRL, 32'h1);
      for (int offset = 10; offset <= 50; offset++) begin
        logic [47:0] value;
        logic [31:0] status;
        poison_read_with_write(offset, REG_CNT_CLEAR, 32'h1, 1);
        read_counter(0, value);
        seen_counted.push_back(value == 1);
        if (value == 1) last_counted = offset;
        poison_read_with_write(offset, REG_IRQ_STATUS, 32'h2, 1);
        reg_read(REG_IRQ_STATUS, status);
        seen_set.push_back(status[1]);
        if (status[1]) last_set = offset;
        poison_read_with_write(offset, REG_ERR_POISON_COUNT, 32'h0, 0);
        seen_record.push_back(record_seen);
        if (record_seen && offset - 1 < first_seen) first_seen = offset - 1;
      end
      $display("clear races: CNT_CLEAR keeps the event up to offset %0d, UE survives W1C up to %0d, first read that sees the record set up at %0d",
               last_counted, last_set, first_seen);
      foreach (seen_counted[i])
      if (seen_counted[i] != (10 + i <= last_counted) || seen_set[i] != (10 + i <= last_set) ||
          seen_record[i] != (10 + i - 1 >= first_seen))
        fail("clear races: a clear kept or dropped the event out of order");
      if (last_counted < 10 || last_counted >= 50 || last_set < 10 || last_set >= 50 ||
          first_seen > 50)
        fail("clear races: the sweep did not cross the event");
      else if (last_set != first_seen - 1)
        fail($sformatf("clear races: UE survives a W1C up to offset %0d, expected %0d", last_set,
                       first_seen - 1));
      reg_write(REG_CNT_CTRL, 32'h0);
      reg_write(REG_IRQ_STATUS, 32'h7);
    endtask

    // The offset is that of the access phase. With write 0 the access is a read, and record_seen
    // tells whether it saw a poison event.
    task automatic poison_read_with_write(int offset, logic [11:0] address, logic [31:0] value,
                                          bit write);
      line_t       line = fresh_line();
      eh_tb_cl_req request;
      bit          error;
      int unsigned start, access_cycle;
      memory.inject[line] = 4'b0001;
      golden.poison[line] = 4'b0001;
      golden.touch(line);
      wait_quiet();
      reg_write(REG_IRQ_STATUS, 32'h7);
      reg_write(REG_ERR_CLEAR, 32'h10);
      @(negedge ctl.clk);
      start = cycle;
      request = clusters[0].start(REQ_READ_SHARED, line);
      while (cycle + 2 < start + offset) @(negedge ctl.clk);
      if (write) begin
        apb_write(address, value, 4'hF, error, access_cycle);
      end else begin
        logic [31:0] count;
        apb_read(address, count, error, access_cycle);
        record_seen = count != 0;
        access_cycle++;
      end
      if (access_cycle != start + offset)
        fail($sformatf("clear races: access in cycle %0d, wanted %0d", access_cycle, start + offset));
      wait_done(request, "poisoned ReadShared");
      wait_cycles(8);
      void'(clusters[0].start(REQ_EVICT, line));
      wait_quiet();
    endtask

    // REGISTER AND COUNTER TEST
    task automatic test_regs_counters();
      logic        [31:0] value;
      bit                 error;
      int unsigned        cycle_of;
      logic        [11:0] unmapped[$] = '{12'h018, 12'h03C, 12'h05C, 12'h07C, 12'h0FC,
                                          12'h104, 12'h15C, 12'h1FC, 12'h20C, 12'h280, 12'h3FC,
                                          12'h400, 12'hFFC};
      int unsigned        events[8];
      int unsigned        agents[8];

      // first cycle after reset: a write set up in cycle 1 and read back
      @(negedge ctl.clk);
      ctl.rst_n <= 1'b0;
      wait_cycles(8);
      ctl.rst_n <= 1'b1;
      apb_write(REG_CNT_SEL + 12'h4, {6'b0, 10'h155, 11'b0, 5'd3}, 4'hF, error, cycle_of);
      if (error) fail("write set up in the first cycle after reset answered PSLVERR");
      reg_read(REG_CNT_SEL + 12'h4, value);
      if (value != {6'b0, 10'h155, 11'b0, 5'd3})
        fail($sformatf("CNT1_SEL written in the first cycle after reset reads %h", value));
      wait_init();

      // unmapped addresses
      foreach (unmapped[i]) begin
        int unsigned setup_cycle;
        apb_read(unmapped[i], value, error, setup_cycle);
        if (!error || value != 0)
          fail($sformatf("read of unmapped 0x%03h: PSLVERR %0d data %h", unmapped[i], error, value));
        apb_write(unmapped[i], '1, 4'hF, error, cycle_of);
        if (!error) fail($sformatf("write of unmapped 0x%03h answered without PSLVERR", unmapped[i]));
      end
      reg_read(REG_CNT_CTRL, value);
      if (value != 0) fail($sformatf("CNT_CTRL reads %h after writes to unmapped addresses", value));

      // partial strobes
      reg_write(REG_CNT_SEL + 12'h8, {6'b0, 10'h3FF, 11'b0, 5'd0});
      apb_write(REG_CNT_SEL + 12'h8, 32'hFFFF_FFFF, 4'b0001, error, cycle_of);
      apb_write(REG_CNT_SEL + 12'h8, 32'h0000_0000, 4'b0100, error, cycle_of);
      reg_read(REG_CNT_SEL + 12'h8, value);
      if (value != 32'h0300_001F) fail($sformatf("CNT2_SEL after two partial writes reads %h", value));
      apb_write(REG_CNT_CTRL, 32'hFFFF_FF00, 4'b1110, error, cycle_of);
      reg_read(REG_CNT_CTRL, value);
      if (value != 32'h0000_0100) fail($sformatf("CNT_CTRL after a partial write reads %h", value));
      reg_write(REG_CNT_CTRL, 32'h0);

      // directed traffic, one counter left disabled and one restricted to a cluster
      events = '{EV_CYCLES, EV_READ_SHARED, EV_READ_UNIQUE, EV_SNP_INV, EV_MEM_READ, EV_MEM_WRITE,
                 EV_IO_READ, EV_WRITE_BACK};
      agents = '{AGENTS_ALL, AGENTS_ALL, 32'h002, AGENTS_ALL, AGENTS_ALL, AGENTS_ALL, AGENTS_ALL,
                 AGENTS_ALL};
      count_phase("directed", events, agents, 8'h7F, 0);

      // random traffic with retries
      memory.read_latency = 200;
      for (int c = 0; c < num_clusters; c++) clusters[c].max_outstanding = 12;
      events = '{EV_RETRY, EV_CREDIT_GRANT, EV_SNP_FWD_SHARED, EV_SNP_FWD_UNIQUE, EV_SNP_SHARED,
                 EV_EVICT, EV_IO_WRITE, EV_CLEAN_UNIQUE};
      agents = '{AGENTS_ALL, AGENTS_ALL, AGENTS_ALL, AGENTS_ALL, AGENTS_ALL, AGENTS_ALL,
                 AGENTS_ALL, AGENTS_ALL & ~32'h1};
      count_phase("random", events, agents, 8'hFF, 2);
      memory.read_latency = 24;
      events = '{EV_READ_SHARED, EV_READ_UNIQUE, EV_WRITE_BACK, EV_FORWARD, EV_IO_READ, EV_SNP_INV,
                 EV_MEM_READ, EV_MEM_WRITE};
      agents = '{((1 << num_clusters) - 1) & ~((1 << num_clusters / 2) - 1), (1 << num_clusters / 2) - 1,
                 AGENTS_ALL, AGENTS_ALL, 32'h300 | (32'h1 << num_clusters),
                 AGENTS_ALL, AGENTS_ALL, AGENTS_ALL};
      count_phase("random by agent", events, agents, 8'hFF, 2);

      clear_races();

      // no counter can reach 2^48 here, so overflow must stay clear and a W1C of it changes nothing
      reg_read(REG_CNT_OVERFLOW, value);
      if (value != 0) fail($sformatf("CNT_OVERFLOW reads %h with no counter wrapped", value));
      reg_write(REG_CNT_OVERFLOW, 32'hFF);
      reg_read(REG_CNT_OVERFLOW, value);
      if (value != 0) fail($sformatf("CNT_OVERFLOW reads %h after a W1C", value));
      final_check();
    endtask
