    // I/O BURST SHAPES
    // These tests drive one I/O port directly, with any AXI4 burst shape. The port's own master model
    // is pointed at the last port, which stays idle, so it neither drives nor answers this one.
    localparam int unsigned IO_FIXED = 0;
    localparam int unsigned IO_INCR = 1;
    localparam int unsigned IO_WRAP = 2;

    typedef struct {
      int unsigned addr;
      int unsigned len;
      int unsigned size;
      int unsigned burst;
    } io_shape_t;

    virtual eh_tb_axi_if io_direct[NUM_AGENTS];
    int unsigned         io_parked_on;

    function void io_take_port(int p);
      io_parked_on     = num_io - 1;
      io_direct[p]     = masters[p].vif;
      masters[p].vif   = masters[io_parked_on].vif;
      io_direct[p].awvalid = 1'b0;
      io_direct[p].wvalid  = 1'b0;
      io_direct[p].arvalid = 1'b0;
      io_direct[p].bready  = 1'b1;
      io_direct[p].rready  = 1'b1;
      io_direct[p].wuser   = 1'b0;
    endfunction

    function void io_give_back(int p);
      masters[p].vif = io_direct[p];
    endfunction

    // byte address of beat n, by the AXI4 rules
    function int unsigned io_beat_addr(io_shape_t s, int unsigned n);
      int unsigned bytes = 1 << s.size;
      int unsigned span = (s.len + 1) * bytes;
      int unsigned low = (s.addr / span) * span;
      case (s.burst)
        IO_FIXED: return s.addr;
        IO_WRAP:  return low + ((s.addr - low + n * bytes) % span);
        default:  return (n == 0) ? s.addr : (s.addr / bytes) * bytes + n * bytes;
      endcase
    endfunction

    function logic [STRB_W-1:0] io_beat_lanes(io_shape_t s, int unsigned n);
      int unsigned addr = io_beat_addr(s, n);
      int unsigned bytes = 1 << s.size;
      logic [STRB_W-1:0] lanes = '0;
      for (int unsigned a = addr; a < (addr / bytes) * bytes + bytes; a++) lanes[a%STRB_W] = 1'b1;
      return lanes;
    endfunction

    // AXI WRITE AND READ
    task automatic io_send_write(int p, int id, io_shape_t s, logic [DATA_W-1:0] data[$],
                                 logic [STRB_W-1:0] strb[$], output logic [1:0] resp);
      virtual eh_tb_axi_if bus = io_direct[p];
      int unsigned waited = 0;
      @(negedge ctl.clk);
      bus.awid    = 6'(id);
      bus.awaddr  = s.addr;
      bus.awlen   = 8'(s.len);
      bus.awsize  = 3'(s.size);
      bus.awburst = 2'(s.burst);
      bus.awlock  = id[0];
      bus.awcache = 4'b0011;
      bus.awprot  = 3'b000;
      bus.awvalid = 1'b1;
      do @(posedge ctl.clk); while (!bus.awready);
      @(negedge ctl.clk);
      bus.awvalid = 1'b0;
      for (int unsigned n = 0; n <= s.len; n++) begin
        bus.wdata  = data[n];
        bus.wstrb  = strb[n];
        bus.wlast  = (n == s.len);
        bus.wvalid = 1'b1;
        do @(posedge ctl.clk); while (!bus.wready);
        @(negedge ctl.clk);
      end
      bus.wvalid = 1'b0;
      while (!bus.bvalid && waited < quiet_limit) begin
        @(negedge ctl.clk);
        waited++;
      end
      if (!bus.bvalid) fail($sformatf("I/O port %0d: no B for the write at 0x%08h", p, s.addr));
      if (bus.bid[AXI_ID_W-1:0] != AXI_ID_W'(id)) fail($sformatf("I/O port %0d: BID %0d, expected %0d", p, bus.bid, id));
      resp = bus.bresp;
      @(negedge ctl.clk);
    endtask

    task automatic io_send_read(int p, int id, io_shape_t s, output logic [DATA_W-1:0] data[$],
                                output logic [1:0] resp[$]);
      virtual eh_tb_axi_if bus = io_direct[p];
      int unsigned waited = 0;
      data.delete();
      resp.delete();
      @(negedge ctl.clk);
      bus.arid    = 6'(id);
      bus.araddr  = s.addr;
      bus.arlen   = 8'(s.len);
      bus.arsize  = 3'(s.size);
      bus.arburst = 2'(s.burst);
      bus.arlock  = 1'b1;
      bus.arcache = 4'b0011;
      bus.arprot  = 3'b000;
      bus.arvalid = 1'b1;
      do @(posedge ctl.clk); while (!bus.arready);
      @(negedge ctl.clk);
      bus.arvalid = 1'b0;
      while (data.size() <= s.len && waited < quiet_limit) begin
        @(posedge ctl.clk);
        waited++;
        if (bus.rvalid && bus.rready) begin
          if (bus.rlast != (data.size() == s.len))
            fail($sformatf("I/O port %0d: RLAST %0d on beat %0d of %0d", p, bus.rlast, data.size(), s.len + 1));
          data.push_back(bus.rdata);
          resp.push_back(bus.rresp);
        end
      end
      if (data.size() <= s.len) fail($sformatf("I/O port %0d: read at 0x%08h did not finish", p, s.addr));
      @(negedge ctl.clk);
    endtask

    // The golden copy of every line the write touches, with its strobed bytes in beat order.
    function void io_golden_write(io_shape_t s, logic [DATA_W-1:0] data[$], logic [STRB_W-1:0] strb[$],
                                  ref eh_tb_io_write pending[$]);
      line_data_t value[line_t];
      line_mask_t mask[line_t];
      for (int unsigned n = 0; n <= s.len; n++) begin
        int unsigned addr = io_beat_addr(s, n);
        line_t line = line_t'(addr >> OFFSET_W);
        logic [STRB_W-1:0] bytes = strb[n] & io_beat_lanes(s, n);
        if (!value.exists(line)) begin
          value[line] = golden.get(line);
          mask[line] = '0;
        end
        for (int l = 0; l < STRB_W; l++) begin
          if (bytes[l]) value[line][(addr % 64 / 16) * DATA_W + 8 * l+:8] = data[n][8*l+:8];
        end
        mask[line][(addr%64/16)*STRB_W+:STRB_W] |= bytes;
      end
      foreach (value[line]) begin
        eh_tb_io_write write = new();
        write.line = line;
        write.add_step(value[line], mask[line]);
        pending.push_back(golden.io_write_steps(write));
      end
    endfunction

    // Compares every byte a read returned in its lanes with the golden copy.
    function void io_check_read(string what, io_shape_t s, logic [DATA_W-1:0] data[$], logic [1:0] resp[$]);
      for (int unsigned n = 0; n <= s.len && n < data.size(); n++) begin
        int unsigned addr = io_beat_addr(s, n);
        line_t line = line_t'(addr >> OFFSET_W);
        int unsigned beat = addr % 64 / 16;
        logic [STRB_W-1:0] lanes = io_beat_lanes(s, n);
        logic [DATA_W-1:0] expected = beat_of(golden.get(line), beat);
        bit poisoned = golden.get_poison(line)[beat];
        if (resp[n] != (poisoned ? RESP_SLVERR : RESP_OKAY))
          fail($sformatf("%s: RRESP %0d on beat %0d at 0x%08h", what, resp[n], n, addr));
        for (int l = 0; l < STRB_W; l++) begin
          if (lanes[l] && !poisoned && data[n][8*l+:8] !== expected[8*l+:8])
            fail($sformatf("%s: beat %0d byte 0x%08h is %h, expected %h", what, n,
                           (addr / 16) * 16 + l, data[n][8*l+:8], expected[8*l+:8]));
        end
      end
    endfunction

    function void io_random_beats(io_shape_t s, int unsigned strobes, output logic [DATA_W-1:0] data[$],
                                  output logic [STRB_W-1:0] strb[$]);
      data.delete();
      strb.delete();
      for (int unsigned n = 0; n <= s.len; n++) begin
        data.push_back({$urandom(), $urandom(), $urandom(), $urandom()});
        case (strobes)
          0: strb.push_back(io_beat_lanes(s, n));
          1: strb.push_back(STRB_W'($urandom()) | STRB_W'(1));
          default: strb.push_back(STRB_W'(16'h0FF0));
        endcase
      end
    endfunction

    // PARTIAL WRITES AND NARROW READS
    // Every shape is written to a line held shared by two clusters, unique clean, unique dirty and by
    // no cluster, then read back with a narrow, unaligned burst and by a cluster.
    task automatic test_io_partial();
      int          p = 0;
      int          holder = 0;
      int          other = 1;
      eh_tb_cl_req request;
      io_shape_t   shapes[$];
      string       names[$];
      start_up();
      io_take_port(p);

      shapes.push_back('{addr: 'h14, len: 3, size: 2, burst: IO_INCR});
      names.push_back("narrow INCR");
      shapes.push_back('{addr: 'h00, len: 3, size: 4, burst: IO_INCR});
      names.push_back("whole line, sparse strobes");
      shapes.push_back('{addr: 'h3B, len: 9, size: 0, burst: IO_INCR});
      names.push_back("unaligned bytes across two lines");
      shapes.push_back('{addr: 'h2B, len: 2, size: 3, burst: IO_INCR});
      names.push_back("unaligned start of 8-byte beats");
      shapes.push_back('{addr: 'h28, len: 3, size: 3, burst: IO_FIXED});
      names.push_back("FIXED");
      shapes.push_back('{addr: 'h18, len: 7, size: 2, burst: IO_WRAP});
      names.push_back("WRAP inside the line");
      shapes.push_back('{addr: 'h00, len: 3, size: 4, burst: IO_INCR});
      names.push_back("whole line");

      for (int kind = 0; kind < 4; kind++) begin
        foreach (shapes[i]) begin
          automatic line_t line = fresh_line();
          automatic io_shape_t s = shapes[i];
          automatic string what;
          automatic logic [DATA_W-1:0] data[$];
          automatic logic [STRB_W-1:0] strb[$];
          automatic logic [1:0] resp;
          automatic logic [DATA_W-1:0] rdata[$];
          automatic logic [1:0] rresp[$];
          automatic eh_tb_io_write pending[$];
          automatic bit partial = (i != shapes.size() - 1);
          automatic int lines = 1;
          automatic io_shape_t back = '{addr: 0, len: 31, size: 1, burst: IO_INCR};
          s.addr += line * 64;
          back.addr = line * 64 + 1;
          for (int unsigned n = 0; n <= s.len; n++) begin
            if (io_beat_addr(s, n) / 64 != line) lines = 2;
          end

          case (kind)
            0: begin
              what = "line shared";
              op(holder, REQ_READ_SHARED, line, request);
              op(other, REQ_READ_SHARED, line, request);
            end
            1: begin
              what = "line unique clean";
              op(holder, REQ_READ_UNIQUE, line, request);
            end
            2: begin
              what = "line unique dirty";
              op(holder, REQ_READ_UNIQUE, line, request);
              clusters[holder].store(line, 1);
              clusters[holder].store(line, 2);
            end
            default: what = "line not held";
          endcase
          what = $sformatf("%s, %s", names[i], what);

          wait_quiet();
          mark();
          io_random_beats(s, (i == 1) ? 1 : 0, data, strb);
          io_golden_write(s, data, strb, pending);
          io_send_write(p, i, s, data, strb, resp);
          foreach (pending[k]) golden.io_write_end(pending[k]);
          if (resp != RESP_OKAY) fail($sformatf("%s: BRESP %0d", what, resp));
          case (kind)
            0: expect_step(what, 0, lines, holder, SNP_INV, other, SNP_INV);
            1, 2: expect_step(what, 0, lines, holder, partial ? SNP_UNIQUE : SNP_INV);
            default: expect_step(what, 0, lines);
          endcase
          expect_state(what, holder, line, CST_I);
          expect_state(what, other, line, CST_I);
          for (int k = 0; k < lines; k++) begin
            if (memory.line_of_image(line + k) !== golden.get(line + k))
              fail($sformatf("%s: memory line 0x%07h does not hold the write", what, line + k));
          end

          io_send_read(p, i, back, rdata, rresp);
          io_check_read({what, ", read back"}, back, rdata, rresp);
          op(other, REQ_READ_SHARED, line, request);
          void'(clusters[other].load(line));
        end
      end

      // narrow and unaligned reads of a line dirty in a cluster come from the owner's data
      for (int i = 0; i < 4; i++) begin
        automatic line_t line = fresh_line();
        automatic io_shape_t s;
        automatic logic [DATA_W-1:0] rdata[$];
        automatic logic [1:0] rresp[$];
        case (i)
          0: s = '{addr: 0, len: 15, size: 2, burst: IO_INCR};
          1: s = '{addr: 'h21, len: 6, size: 1, burst: IO_INCR};
          2: s = '{addr: 'h34, len: 3, size: 2, burst: IO_WRAP};
          default: s = '{addr: 'h09, len: 2, size: 0, burst: IO_FIXED};
        endcase
        s.addr += line * 64;
        op(holder, REQ_READ_UNIQUE, line, request);
        clusters[holder].store(line, i);
        wait_quiet();
        mark();
        io_send_read(p, i, s, rdata, rresp);
        io_check_read($sformatf("narrow read %0d of a dirty line", i), s, rdata, rresp);
        expect_step($sformatf("narrow read %0d of a dirty line", i), 0, 1, holder, SNP_SHARED);
        expect_state("narrow read of a dirty line", holder, line, CST_SC);
      end

      io_give_back(p);
      final_check();
    endtask

    // I/O BANDWIDTH
    // Every port streams whole lines, reads first and then writes, each with four bursts open. Then
    // every port but the last streams narrow bursts of 4-byte beats, one line each.
    task automatic test_io_bandwidth();
      int unsigned lines_per_port = 96;
      int unsigned start;
      int unsigned cycles;
      int unsigned narrow_ports = (num_io > 1) ? num_io - 1 : 1;
      start_up();

      for (int write = 0; write < 2; write++) begin
        start = cycle;
        for (int p = 0; p < num_io; p++) begin
          masters[p].ready_low = 0;
          masters[p].valid_delay = 0;
          masters[p].max_outstanding = 4;
        end
        for (int p = 0; p < num_io; p++) begin
          fork
            automatic int port = p;
            begin
              for (int unsigned n = 0; n < lines_per_port; n++) begin
                automatic line_t line = line_t'(26'h0200000 + port * 26'h10000 + n);
                while (masters[port].open_count >= masters[port].max_outstanding) @(negedge ctl.clk);
                if (write) void'(masters[port].start_write(line, n % 16));
                else void'(masters[port].start_read(line, n % 16));
              end
            end
          join_none
        end
        wait fork;
        wait_quiet();
        cycles = cycle - start;
        $display("MEASURE io_bandwidth whole lines, %0d ports, %s: %0d bytes in %0d cycles, %0.2f bytes a cycle, %0.0f MB/s at 64 MHz",
                 num_io, write ? "writes" : "reads", num_io * lines_per_port * 64, cycles,
                 real'(num_io * lines_per_port * 64) / cycles, real'(num_io * lines_per_port * 64) / cycles * 64.0);
      end

      for (int p = 0; p < narrow_ports; p++) io_take_port(p);
      for (int write = 0; write < 2; write++) begin
        start = cycle;
        for (int p = 0; p < narrow_ports; p++) begin
          fork
            automatic int port = p;
            io_stream_narrow(port, write, lines_per_port / 2);
          join_none
        end
        wait fork;
        cycles = cycle - start;
        $display("MEASURE io_bandwidth 4-byte beats, %0d ports, %s: %0d bytes in %0d cycles, %0.2f bytes a cycle, %0.0f MB/s at 64 MHz",
                 narrow_ports, write ? "writes" : "reads", narrow_ports * lines_per_port / 2 * 64, cycles,
                 real'(narrow_ports * lines_per_port / 2 * 64) / cycles,
                 real'(narrow_ports * lines_per_port / 2 * 64) / cycles * 64.0);
      end
      // Give the ports back a half cycle after the last B. In the cycle of that B a master that already
      // had its port back would see the B too, depending on which process runs first.
      @(negedge ctl.clk);
      for (int p = 0; p < narrow_ports; p++) io_give_back(p);
      final_check();
    endtask

    // Streams bursts of sixteen 4-byte beats, one line each, with up to four open, and checks every
    // byte read and every B.
    task automatic io_stream_narrow(int p, bit write, int unsigned count);
      virtual eh_tb_axi_if bus = io_direct[p];
      io_shape_t shapes[$];
      logic [DATA_W-1:0] data[$];
      logic [STRB_W-1:0] strb[$];
      int unsigned sent = 0;
      int unsigned done = 0;
      for (int unsigned n = 0; n < count; n++) begin
        line_t line = line_t'(26'h0300000 + p * 26'h10000 + n);
        shapes.push_back('{addr: line * 64, len: 15, size: 2, burst: IO_INCR});
        if (write) begin
          eh_tb_io_write pending[$];
          logic [DATA_W-1:0] beats[$];
          logic [STRB_W-1:0] strobes[$];
          io_random_beats(shapes[n], 0, beats, strobes);
          io_golden_write(shapes[n], beats, strobes, pending);
          foreach (pending[k]) golden.io_write_end(pending[k]);
          foreach (beats[k]) begin
            data.push_back(beats[k]);
            strb.push_back(strobes[k]);
          end
        end
      end
      fork
        // addresses
        for (int unsigned n = 0; n < count; n++) begin
          @(negedge ctl.clk);
          while (sent - done >= 4) @(negedge ctl.clk);
          if (write) begin
            bus.awid = 6'(n % 16);
            bus.awaddr = shapes[n].addr;
            bus.awlen = 8'(shapes[n].len);
            bus.awsize = 3'(shapes[n].size);
            bus.awburst = 2'(shapes[n].burst);
            bus.awvalid = 1'b1;
            do @(posedge ctl.clk); while (!bus.awready);
          end else begin
            bus.arid = 6'(n % 16);
            bus.araddr = shapes[n].addr;
            bus.arlen = 8'(shapes[n].len);
            bus.arsize = 3'(shapes[n].size);
            bus.arburst = 2'(shapes[n].burst);
            bus.arvalid = 1'b1;
            do @(posedge ctl.clk); while (!bus.arready);
          end
          sent++;
          @(negedge ctl.clk);
          bus.awvalid = 1'b0;
          bus.arvalid = 1'b0;
        end
        // write data
        if (write) begin
          for (int unsigned k = 0; k < data.size(); k++) begin
            @(negedge ctl.clk);
            // a beat whose AW has not gone yet is not shown, so WVALID drops meanwhile
            if (k / 16 >= sent) begin
              bus.wvalid = 1'b0;
              while (k / 16 >= sent) @(negedge ctl.clk);
            end
            bus.wdata = data[k];
            bus.wstrb = strb[k];
            bus.wlast = (k % 16 == 15);
            bus.wvalid = 1'b1;
            do @(posedge ctl.clk); while (!bus.wready);
          end
          @(negedge ctl.clk);
          bus.wvalid = 1'b0;
        end
        // responses
        begin
          int unsigned beat = 0;
          logic [DATA_W-1:0] rdata[$];
          logic [1:0] rresp[$];
          while (done < count) begin
            @(posedge ctl.clk);
            if (write && bus.bvalid && bus.bready) begin
              if (bus.bresp != RESP_OKAY) fail($sformatf("I/O port %0d: BRESP %0d", p, bus.bresp));
              done++;
            end
            if (!write && bus.rvalid && bus.rready) begin
              rdata.push_back(bus.rdata);
              rresp.push_back(bus.rresp);
              if (bus.rlast) begin
                io_check_read($sformatf("I/O port %0d narrow stream", p), shapes[done], rdata, rresp);
                rdata.delete();
                rresp.delete();
                done++;
              end
            end
          end
        end
      join
    endtask

    // PARTIAL WRITES OVER POISONED MEMORY
    // Memory holds beats 1 and 2 poisoned. One write fills beat 1 and the low half of beat 2, so
    // beat 1 reads clean with the new bytes and beat 2 keeps the poison of its high half until a
    // second write fills that half too. Over a dirty owner the first write is merged and beat 2 is
    // written whole and poisoned, so it stays poisoned after the second write and reads clean only
    // after a third write fills the low half again. The golden memory finds the merge on its own.
    function void expect_bytes(string what, line_t line, line_data_t value, line_mask_t written);
      line_data_t held = memory.line_of_image(line);
      for (int i = 0; i < BEATS * STRB_W; i++)
        if (written[i] && held[i*8+:8] !== value[i*8+:8])
          fail($sformatf("%s: memory byte %0d of line 0x%07h is %h, expected %h", what, i, line,
                         held[i*8+:8], value[i*8+:8]));
    endfunction

    task automatic io_write_bytes(int p, string what, line_t line, int unsigned beat,
                                  logic [STRB_W-1:0] first, logic [STRB_W-1:0] second,
                                  output line_data_t value, output line_mask_t written);
      io_shape_t s = '{addr: line * 64 + beat * STRB_W, len: 1, size: 4, burst: IO_INCR};
      logic [DATA_W-1:0] data[$];
      logic [STRB_W-1:0] strb[$];
      logic [1:0] resp;
      eh_tb_io_write pending[$];
      io_random_beats(s, 0, data, strb);
      strb[0] = first;
      strb[1] = second;
      value = '0;
      written = '0;
      for (int n = 0; n < 2; n++) begin
        value[(beat+n)*DATA_W+:DATA_W] = data[n];
        written[(beat+n)*STRB_W+:STRB_W] = strb[n];
      end
      io_golden_write(s, data, strb, pending);
      io_send_write(p, 1, s, data, strb, resp);
      foreach (pending[k]) golden.io_write_end(pending[k]);
      if (resp != RESP_OKAY) fail($sformatf("%s: BRESP %0d", what, resp));
      wait_quiet();
    endtask

    task automatic test_io_part_poison();
      int          p = 0;
      int          holder = 0;
      int          reader = 1;
      logic  [3:0] bits = 4'b0110;
      io_shape_t   whole = '{addr: 0, len: 3, size: 4, burst: IO_INCR};
      start_up();
      io_take_port(p);

      for (int kind = 0; kind < 4; kind++) begin
        automatic line_t line = fresh_line();
        automatic eh_tb_cl_req request;
        automatic string what;
        automatic line_data_t value;
        automatic line_mask_t written;
        automatic logic [DATA_W-1:0] rdata[$];
        automatic logic [1:0] rresp[$];
        automatic logic [3:0] expected = bits;
        whole.addr = line * 64;

        memory.image_poison[line] = bits;
        golden.poison[line] = bits;
        golden.touch(line);
        case (kind)
          0: what = "line not held";
          1: begin
            what = "line shared";
            op(holder, REQ_READ_SHARED, line, request);
          end
          2: begin
            what = "line unique clean";
            op(holder, REQ_READ_UNIQUE, line, request);
          end
          default: begin
            what = "line unique dirty";
            op(holder, REQ_READ_UNIQUE, line, request);
            clusters[holder].store(line, 3);
          end
        endcase
        if (kind != 0 && request.poison !== bits)
          fail($sformatf("%s: holder got poison %b, expected %b", what, request.poison, bits));
        wait_quiet();

        // beat 1 whole, low half of beat 2
        io_write_bytes(p, {what, ", first write"}, line, 1, '1, 16'h00FF, value, written);
        expected[1] = 1'b0;

        expect_bytes({what, ", first write"}, line, value, written);
        if (memory.poison_of_image(line) !== expected)
          fail($sformatf("%s: memory poison %b after the first write, expected %b", what,
                         memory.poison_of_image(line), expected));
        io_send_read(p, 2, whole, rdata, rresp);
        io_check_read({what, ", read after the first write"}, whole, rdata, rresp);
        if (rresp[1] != RESP_OKAY || rresp[2] != RESP_SLVERR)
          fail($sformatf("%s: RRESP %0d %0d on beats 1 and 2, expected OKAY and SLVERR", what,
                         rresp[1], rresp[2]));
        op(reader, REQ_READ_SHARED, line, request);
        if (request.poison !== expected)
          fail($sformatf("%s: reader got poison %b, expected %b", what, request.poison, expected));
        void'(clusters[reader].load(line));
        op(reader, REQ_EVICT, line, request);

        // high half of beat 2, and nothing of beat 3
        io_write_bytes(p, {what, ", second write"}, line, 2, 16'hFF00, '0, value, written);
        if (kind != 3) expected[2] = 1'b0;
        expect_bytes({what, ", second write"}, line, value, written);
        if (memory.poison_of_image(line) !== expected)
          fail($sformatf("%s: memory poison %b after the second write, expected %b", what,
                         memory.poison_of_image(line), expected));
        io_send_read(p, 3, whole, rdata, rresp);
        io_check_read({what, ", read after the second write"}, whole, rdata, rresp);
        op(reader, REQ_READ_SHARED, line, request);
        if (request.poison !== expected)
          fail($sformatf("%s: reader got poison %b after the second write, expected %b", what,
                         request.poison, expected));
        void'(clusters[reader].load(line));

        // low half of beat 2 again, so every byte of it has been written clean since any merge
        io_write_bytes(p, {what, ", third write"}, line, 2, 16'h00FF, '0, value, written);
        expected[2] = 1'b0;
        expect_bytes({what, ", third write"}, line, value, written);
        if (memory.poison_of_image(line) !== expected)
          fail($sformatf("%s: memory poison %b after the third write, expected %b", what,
                         memory.poison_of_image(line), expected));
        io_send_read(p, 4, whole, rdata, rresp);
        io_check_read({what, ", read after the third write"}, whole, rdata, rresp);
        op(reader, REQ_READ_SHARED, line, request);
        if (request.poison !== expected)
          fail($sformatf("%s: reader got poison %b after the third write, expected %b", what,
                         request.poison, expected));
        void'(clusters[reader].load(line));
      end

      io_give_back(p);
      final_check();
    endtask
