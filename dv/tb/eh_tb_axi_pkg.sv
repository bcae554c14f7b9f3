// AXI4 models: an I/O master for each I/O port and the memory slave behind the home.
package eh_tb_axi_pkg;
  import eh_pkg::*;
  import eh_tb_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // I/O MASTER TRANSFERS
  class eh_tb_io_txn;
    bit                   write;
    int                   id;
    line_t                line;  // first line of the burst
    logic [ADDR_W-1:0]    addr;
    int                   len;  // beats less one
    int                   size;  // bytes per beat, log2
    logic [1:0]           burst = BURST_INCR;
    bit                   lock;
    bit                   illegal;  // breaks an AXI4 rule, answered SLVERR and served nowhere
    logic [DATA_W-1:0]    wdata[$];
    logic [STRB_W-1:0]    wstrb[$];
    line_data_t           data;  // whole-line writes, for the tests that use them
    int                   beat;  // next W or R beat
    eh_tb_io_write        pending[$];
    eh_tb_window          windows[line_t];
    bit                   begun;
    bit                   done;
    logic [1:0]           resp;  // B, or the worst R
    int unsigned          ready_cycle;
    int unsigned          start_cycle;
    int unsigned          done_cycle;

    function int bytes();
      return 1 << size;
    endfunction

    // Address of beat n, as AXI4 defines it for each burst type.
    function logic [ADDR_W-1:0] beat_addr(int n);
      logic [ADDR_W-1:0] aligned = (addr >> size) << size;
      int unsigned total = bytes() * (len + 1);
      logic [ADDR_W-1:0] boundary;
      if (burst == BURST_FIXED || n == 0) return addr;
      if (burst == BURST_WRAP) begin
        boundary = (addr / total) * total;
        return boundary + ((addr - boundary + n * bytes()) % total);
      end
      return aligned + n * bytes();
    endfunction

    // Byte lanes that carry data in beat n. The first beat of an unaligned burst starts at its
    // address, and every beat of a FIXED burst repeats the first.
    function logic [STRB_W-1:0] lanes(int n);
      logic [ADDR_W-1:0] at = beat_addr(n);
      int low = at % STRB_W;
      int high = ((at >> size) << size) % STRB_W + bytes() - 1;
      logic [STRB_W-1:0] result = '0;
      for (int i = low; i <= high; i++) result[i] = 1'b1;
      return result;
    endfunction

    function line_t beat_line(int n);
      return beat_addr(n) >> OFFSET_W;
    endfunction

    function int beat_in_line(int n);
      return (beat_addr(n) % 64) / STRB_W;
    endfunction

    function void lines_of(ref line_t list[$]);
      bit seen[line_t];
      list.delete();
      if (illegal) return;
      for (int n = 0; n <= len; n++)
      if (!seen.exists(beat_line(n))) begin
        seen[beat_line(n)] = 1;
        list.push_back(beat_line(n));
      end
    endfunction
  endclass

  class eh_tb_io_master;
    int port;
    virtual eh_tb_axi_if vif;

    // KNOBS
    int unsigned max_outstanding = 4;
    int unsigned valid_delay = 0;  // most idle cycles before AW, W or AR
    int unsigned ready_low = 0;  // percent of cycles RREADY and BREADY are low
    int unsigned w_gap = 0;  // percent of W beats held back a cycle
    int unsigned outside_strobes = 0;  // percent of W beats with strobes outside their lanes too

    eh_tb_io_txn aw_queue[$];
    eh_tb_io_txn w_queue[$];
    eh_tb_io_txn ar_queue[$];
    eh_tb_io_txn reads[int][$];  // by ID, in issue order
    eh_tb_io_txn writes[int][$];
    int open_count;
    int unsigned write_count;
    int unsigned completed;
    int unsigned longest_wait;  // start to B or last R beat
    int unsigned shapes[3][5];  // completed bursts by type and size
    int unsigned slverr_seen;
    int unsigned bytes_done;  // bytes in the lanes of completed legal bursts
    bit aw_shown;
    bit w_shown;
    bit ar_shown;
    int unsigned w_ready_cycle;

    function new(int port_index, virtual eh_tb_axi_if bus);
      port = port_index;
      vif  = bus;
    endfunction

    function string name();
      return $sformatf("I/O port %0d", port);
    endfunction

    function void reset();
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      reads.delete();
      writes.delete();
      open_count = 0;
      aw_shown = 0;
      w_shown = 0;
      ar_shown = 0;
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b0;
      vif.rready  <= 1'b0;
    endfunction

    function bit idle();
      return open_count == 0;
    endfunction

    // A write to a line waits while another I/O write to it is open, because the golden memory
    // could not order two of them.
    function bit can_write(line_t line);
      return !golden.write_busy.exists(line);
    endfunction

    function bit can_write_burst(eh_tb_io_txn txn);
      line_t lines[$];
      txn.lines_of(lines);
      foreach (lines[i]) if (!can_write(lines[i])) return 0;
      return 1;
    endfunction

    // WHOLE-LINE TRANSFERS
    function eh_tb_io_txn start_read(line_t line, int id);
      eh_tb_io_txn txn = new();
      txn.line = line;
      txn.addr = {line, 6'b0};
      txn.len  = BEATS - 1;
      txn.size = 4;
      txn.id   = id;
      return start(txn);
    endfunction

    function eh_tb_io_txn start_write(line_t line, int id);
      eh_tb_io_txn txn = new();
      txn.write = 1;
      txn.line  = line;
      txn.addr  = {line, 6'b0};
      txn.len   = BEATS - 1;
      txn.size  = 4;
      txn.id    = id;
      write_count++;
      for (int beat = 0; beat < BEATS; beat++) begin
        txn.data[beat*DATA_W+:DATA_W] = make_value(8'hD0 + 8'(port), write_count, line, beat);
        txn.wdata.push_back(beat_of(txn.data, beat));
        txn.wstrb.push_back('1);
      end
      return start(txn);
    endfunction

    // ANY BURST
    function eh_tb_io_txn start(eh_tb_io_txn txn);
      line_t lines[$];
      txn.line = txn.addr >> OFFSET_W;
      txn.start_cycle = cycle;
      txn.ready_cycle = cycle + urand_range(0, valid_delay);
      if (txn.write) begin
        if (!can_write_burst(txn))
          fail($sformatf("%s: second I/O write to a line of the burst at 0x%08h", name(), txn.addr));
        txn.lines_of(lines);
        foreach (lines[i]) golden.write_busy[lines[i]] = 1;
        while (txn.wdata.size() <= txn.len) begin
          txn.wdata.push_back({$urandom, $urandom, $urandom, $urandom});
          if (txn.illegal || chance(outside_strobes)) txn.wstrb.push_back(16'($urandom));
          else txn.wstrb.push_back(txn.lanes(txn.wdata.size() - 1) & 16'($urandom));
        end
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
      end else begin
        ar_queue.push_back(txn);
      end
      open_count++;
      return txn;
    endfunction

    // The golden memory learns of a write when its address is shown. Consecutive beats in one
    // line are one step, and each FIXED beat is a step of its own.
    function void write_begin(eh_tb_io_txn txn);
      eh_tb_io_write by_line[line_t];
      line_t lines[$];
      line_t previous;
      txn.begun = 1;
      if (txn.illegal) return;
      txn.lines_of(lines);
      foreach (lines[i]) begin
        by_line[lines[i]] = new();
        by_line[lines[i]].line = lines[i];
        by_line[lines[i]].data = '0;
      end
      for (int n = 0; n <= txn.len; n++) begin
        line_t             line = txn.beat_line(n);
        eh_tb_io_write     write = by_line[line];
        line_data_t        value = '0;
        line_mask_t        mask = '0;
        int                index = txn.beat_in_line(n);
        logic [STRB_W-1:0] strobes = txn.wstrb[n] & txn.lanes(n);
        value[index*DATA_W+:DATA_W] = txn.wdata[n];
        mask[index*STRB_W+:STRB_W] = strobes;
        if (n > 0 && line == previous && txn.burst != BURST_FIXED) begin
          int last = write.step_data.size() - 1;
          write.step_data[last] = merge_bytes(write.step_data[last], value, mask);
          write.step_mask[last] |= mask;
          write.data = merge_bytes(write.data, value, mask);
        end else begin
          write.add_step(value, mask);
        end
        previous = line;
      end
      foreach (lines[i]) txn.pending.push_back(golden.io_write_steps(by_line[lines[i]]));
    endfunction

    function void read_begin(eh_tb_io_txn txn);
      line_t lines[$];
      txn.begun = 1;
      txn.lines_of(lines);
      foreach (lines[i]) txn.windows[lines[i]] = golden.window_open(lines[i]);
    endfunction

    function void tick();
      eh_tb_io_txn txn;

      // handshakes of the cycle that ends now
      if (aw_shown && vif.awready) begin
        txn = aw_queue.pop_front();
        writes[txn.id].push_back(txn);
        aw_shown = 0;
      end
      if (w_shown && vif.wready) begin
        txn = w_queue[0];
        txn.beat++;
        w_shown = 0;
        if (txn.beat > txn.len) void'(w_queue.pop_front());
        w_ready_cycle = cycle + urand_range(0, valid_delay);
      end
      if (ar_shown && vif.arready) begin
        txn = ar_queue.pop_front();
        reads[txn.id].push_back(txn);
        ar_shown = 0;
      end
      if (vif.bvalid && vif.bready) on_b(vif.bid[AXI_ID_W-1:0], vif.bresp);
      if (vif.rvalid && vif.rready) on_r(vif.rid[AXI_ID_W-1:0], vif.rdata, vif.rresp, vif.rlast);

      // AW
      if (!aw_shown && aw_queue.size() > 0 && cycle >= aw_queue[0].ready_cycle) begin
        txn = aw_queue[0];
        if (!txn.begun) write_begin(txn);
        aw_shown = 1;
      end
      vif.awvalid <= aw_shown;
      if (aw_shown) begin
        vif.awid    <= 6'(aw_queue[0].id);
        vif.awaddr  <= aw_queue[0].addr;
        vif.awlen   <= 8'(aw_queue[0].len);
        vif.awsize  <= 3'(aw_queue[0].size);
        vif.awburst <= aw_queue[0].burst;
        vif.awlock  <= aw_queue[0].lock;
        vif.awcache <= 4'b0011;
        vif.awprot  <= 3'b000;
      end

      // W, in AW order and not ahead of its own AW
      if (!w_shown && w_queue.size() > 0 && w_queue[0].begun && cycle >= w_ready_cycle &&
          !chance(w_gap))
        w_shown = 1;
      vif.wvalid <= w_shown;
      if (w_shown) begin
        txn = w_queue[0];
        vif.wdata <= txn.wdata[txn.beat];
        vif.wstrb <= txn.wstrb[txn.beat];
        vif.wlast <= txn.beat == txn.len;
        vif.wuser <= 1'b0;
      end

      // AR
      if (!ar_shown && ar_queue.size() > 0 && cycle >= ar_queue[0].ready_cycle) begin
        txn = ar_queue[0];
        if (!txn.begun) read_begin(txn);
        ar_shown = 1;
      end
      vif.arvalid <= ar_shown;
      if (ar_shown) begin
        vif.arid    <= 6'(ar_queue[0].id);
        vif.araddr  <= ar_queue[0].addr;
        vif.arlen   <= 8'(ar_queue[0].len);
        vif.arsize  <= 3'(ar_queue[0].size);
        vif.arburst <= ar_queue[0].burst;
        vif.arlock  <= ar_queue[0].lock;
        vif.arcache <= 4'b0011;
        vif.arprot  <= 3'b000;
      end

      vif.bready <= !chance(ready_low);
      vif.rready <= !chance(ready_low);
    endfunction

    function void note_done(eh_tb_io_txn txn);
      txn.done = 1;
      txn.done_cycle = cycle;
      if (cycle - txn.start_cycle > longest_wait) longest_wait = cycle - txn.start_cycle;
      if (last_retry_cycle > txn.start_cycle) io_during_retry++;
      if (!txn.illegal) begin
        shapes[txn.burst][txn.size]++;
        for (int n = 0; n <= txn.len; n++) bytes_done += $countones(txn.lanes(n));
      end
      open_count--;
      completed++;
    endfunction

    function void on_b(int id, logic [1:0] resp);
      eh_tb_io_txn txn;
      line_t lines[$];
      if (!writes.exists(id) || writes[id].size() == 0) begin
        fail($sformatf("%s: B for ID %0d with no write open", name(), id));
        return;
      end
      txn = writes[id].pop_front();
      txn.resp = resp;
      if (txn.beat <= txn.len) fail($sformatf("%s: B for ID %0d before its last W beat", name(), id));
      if (resp != (txn.illegal ? RESP_SLVERR : RESP_OKAY))
        fail($sformatf("%s: BRESP %0d for %s write at 0x%08h len %0d size %0d burst %0d lock %0d",
                       name(), resp, txn.illegal ? "an illegal" : "a", txn.addr, txn.len, txn.size,
                       txn.burst, txn.lock));
      if (resp == RESP_SLVERR) slverr_seen++;
      foreach (txn.pending[i]) golden.io_write_end(txn.pending[i]);
      txn.lines_of(lines);
      foreach (lines[i]) golden.write_busy.delete(lines[i]);
      note_done(txn);
    endfunction

    function void on_r(int id, logic [DATA_W-1:0] value, logic [1:0] resp, bit last);
      eh_tb_io_txn txn;
      bit          poisoned;
      line_t       line;
      int          index;
      if (!reads.exists(id) || reads[id].size() == 0) begin
        fail($sformatf("%s: R for ID %0d with no read open", name(), id));
        return;
      end
      txn = reads[id][0];
      if (resp == RESP_SLVERR) begin
        slverr_seen++;
        txn.resp = resp;
      end
      if (txn.illegal) begin
        if (resp != RESP_SLVERR || value != 0)
          fail($sformatf("%s: RRESP %0d data %h on beat %0d of an illegal read at 0x%08h", name(),
                         resp, value, txn.beat, txn.addr));
      end else begin
        line     = txn.beat_line(txn.beat);
        index    = txn.beat_in_line(txn.beat);
        if (resp == RESP_SLVERR) golden.settle(line, 1);
        poisoned = golden.get_poison(line) [index];
        if (resp != (poisoned ? RESP_SLVERR : RESP_OKAY))
          fail($sformatf("%s: RRESP %0d for line 0x%07h beat %0d, poison %0d", name(), resp, line,
                         index, poisoned));
        if (!poisoned &&
            !golden.window_check_lanes(txn.windows[line], index, value, txn.lanes(txn.beat)))
          fail($sformatf("%s: read beat %0d at 0x%08h (line 0x%07h, lanes %h) returned %h, expected %h",
                         name(), txn.beat, txn.beat_addr(txn.beat), line, txn.lanes(txn.beat), value,
                         beat_of(golden.get(line), index)));
      end
      if (last != (txn.beat == txn.len))
        fail($sformatf("%s: RLAST %0d on beat %0d of a %0d-beat read at 0x%08h", name(), last,
                       txn.beat, txn.len + 1, txn.addr));
      txn.beat++;
      if (txn.beat > txn.len) begin
        void'(reads[id].pop_front());
        foreach (txn.windows[line_index]) golden.window_close(txn.windows[line_index]);
        note_done(txn);
      end
    endfunction
  endclass

  // MEMORY SLAVE TRANSFERS
  class eh_tb_mem_txn;
    int          id;
    line_t       line;
    int unsigned due;
    int          beat;
  endclass

  class eh_tb_mem_slave;
    virtual eh_tb_axi_if vif;

    // KNOBS
    int unsigned read_latency = 24;  // AR handshake to the first R beat
    int unsigned write_latency = 4;  // last W beat to B
    int unsigned ready_low = 0;  // percent of cycles each READY is low and R or B waits
    bit out_of_order = 0;  // pick any due ID, not the oldest

    line_data_t image[line_t];
    logic [3:0] image_poison[line_t];  // a beat reads poisoned when any of its bytes is
    line_mask_t poison_bytes[line_t];
    logic [3:0] inject[line_t];  // RUSER[0] forced on these beats
    int unsigned latency_of[line_t];  // read latency of chosen lines
    int unsigned beat_gap_of[line_t];  // cycles between the R beats of chosen lines
    int unsigned reads_of[line_t];  // AR handshakes by line
    int unsigned writes_of[line_t];  // AW handshakes by line
    eh_tb_mem_txn reads[$];
    eh_tb_mem_txn aw_queue[$];
    logic [DATA_W-1:0] w_data[$];
    logic [STRB_W-1:0] w_strb[$];
    logic w_user[$];
    logic w_last[$];
    eh_tb_mem_txn b_queue[$];
    eh_tb_mem_txn r_current;
    eh_tb_mem_txn b_current;
    int writes_open[line_t];  // AW taken, B not yet sent
    int reads_open[line_t];  // AR taken, last R not yet sent
    bit ar_counted;
    bit r_shown;
    bit b_shown;

    // R channel occupancy
    bit measuring;
    int unsigned measured_cycles;
    int unsigned r_busy_cycles;
    int unsigned r_beats;
    int unsigned read_count;
    int unsigned write_count;

    function new(virtual eh_tb_axi_if bus);
      vif = bus;
    endfunction

    function line_data_t line_of_image(line_t line);
      if (image.exists(line)) return image[line];
      return initial_line(line);
    endfunction

    function logic [3:0] poison_of_image(line_t line);
      logic [3:0] bits = image_poison.exists(line) ? image_poison[line] : 4'b0;
      if (inject.exists(line)) bits |= inject[line];
      return bits;
    endfunction

    // Byte poison behind image_poison. A beat whose bit was set or cleared elsewhere is taken as
    // poisoned or clean in every byte.
    function line_mask_t poison_bytes_of(line_t line);
      line_mask_t bytes = poison_bytes.exists(line) ? poison_bytes[line] : '0;
      logic [3:0] bits = image_poison.exists(line) ? image_poison[line] : 4'b0;
      for (int beat = 0; beat < BEATS; beat++)
        if ((|bytes[beat*STRB_W+:STRB_W]) != bits[beat]) bytes[beat*STRB_W+:STRB_W] = {STRB_W{bits[beat]}};
      return bytes;
    endfunction

    // Pending transfers are dropped. A write whose last W beat was taken is already in the image.
    function void reset();
      reads.delete();
      aw_queue.delete();
      w_data.delete();
      w_strb.delete();
      w_user.delete();
      w_last.delete();
      b_queue.delete();
      writes_open.delete();
      reads_open.delete();
      r_current = null;
      b_current = null;
      ar_counted = 0;
      r_shown = 0;
      b_shown = 0;
      vif.awready <= 1'b0;
      vif.wready  <= 1'b0;
      vif.arready <= 1'b0;
      vif.rvalid  <= 1'b0;
      vif.bvalid  <= 1'b0;
      vif.ruser   <= 1'b0;
    endfunction

    function bit idle();
      return reads.size() == 0 && aw_queue.size() == 0 && w_data.size() == 0 && b_queue.size() == 0 &&
             r_current == null && b_current == null;
    endfunction

    // IDs of the two-slice top are the slice over the tracker, and a slice serves only its own lines.
    function void check_slice(string channel, eh_tb_mem_txn txn);
      if (slice_of_htid(txn.id) != slice_of_line(txn.line))
        fail($sformatf("memory: %s ID 0x%02h of slice %0d for line 0x%07h of slice %0d", channel, txn.id,
                       slice_of_htid(txn.id), txn.line, slice_of_line(txn.line)));
    endfunction

    function int pick(ref eh_tb_mem_txn list[$]);
      int candidates[$];
      foreach (list[i]) begin
        bit older_same_id = 0;
        if (list[i].due > cycle) continue;
        for (int j = 0; j < i; j++) if (list[j].id == list[i].id) older_same_id = 1;
        if (older_same_id) continue;
        candidates.push_back(i);
        if (!out_of_order) break;
      end
      if (candidates.size() == 0) return -1;
      return candidates[urand_range(0, candidates.size()-1)];
    endfunction

    function void tick();
      eh_tb_mem_txn       txn;
      line_data_t         value;
      logic         [3:0] bits;
      line_mask_t         bytes;
      int                 index;

      if (measuring) begin
        measured_cycles++;
        if (vif.rvalid) r_busy_cycles++;
        if (vif.rvalid && vif.rready) r_beats++;
      end

      // first cycle of each ARVALID, for the miss latency
      if (vif.arvalid && !ar_counted) begin
        line_t line = vif.araddr[31:6];
        ar_counted = 1;
        if (req_sent_cycle.exists(line)) begin
          miss_latency.push_back(cycle - req_sent_cycle[line]);
          req_sent_cycle.delete(line);
        end
      end

      // AR
      if (vif.arvalid && vif.arready) begin
        txn = new();
        txn.id = vif.arid;
        txn.line = vif.araddr[31:6];
        txn.due = cycle + (latency_of.exists(txn.line) ? latency_of[txn.line] : read_latency) - 1;
        ar_counted = 0;
        if (vif.araddr[5:0] != 0 || vif.arlen != 3 || vif.arsize != 4 || vif.arburst != BURST_INCR)
          fail($sformatf(
               "memory: AR addr 0x%08h len %0d size %0d burst %0d is not one line",
               vif.araddr,
               vif.arlen,
               vif.arsize,
               vif.arburst
               ));
        if (writes_open.exists(txn.line))
          fail($sformatf("memory: read of line 0x%07h while a write to it is open", txn.line));
        foreach (reads[i])
        if (reads[i].id == txn.id)
          fail($sformatf("memory: ARID %0d reused while its read is open", txn.id));
        check_slice("AR", txn);
        reads.push_back(txn);
        reads_open[txn.line]++;
        reads_of[txn.line]++;
        read_count++;
      end

      // AW
      if (vif.awvalid && vif.awready) begin
        txn = new();
        txn.id = vif.awid;
        txn.line = vif.awaddr[31:6];
        if (vif.awaddr[5:0] != 0 || vif.awlen != 3 || vif.awsize != 4 || vif.awburst != BURST_INCR)
          fail($sformatf(
               "memory: AW addr 0x%08h len %0d size %0d burst %0d is not one line",
               vif.awaddr,
               vif.awlen,
               vif.awsize,
               vif.awburst
               ));
        if (reads_open.exists(txn.line))
          fail($sformatf("memory: write of line 0x%07h while a read of it is open", txn.line));
        check_slice("AW", txn);
        aw_queue.push_back(txn);
        writes_open[txn.line]++;
        writes_of[txn.line]++;
        write_count++;
      end

      // W
      if (vif.wvalid && vif.wready) begin
        w_data.push_back(vif.wdata);
        w_strb.push_back(vif.wstrb);
        w_user.push_back(vif.wuser);
        w_last.push_back(vif.wlast);
      end

      // a whole write lands in the image
      if (aw_queue.size() > 0 && w_data.size() >= BEATS) begin
        txn   = aw_queue.pop_front();
        value = line_of_image(txn.line);
        bytes = poison_bytes_of(txn.line);
        for (int beat = 0; beat < BEATS; beat++) begin
          logic [DATA_W-1:0] word = w_data.pop_front();
          logic [STRB_W-1:0] strb = w_strb.pop_front();
          logic user = w_user.pop_front();
          logic last = w_last.pop_front();
          if (last != (beat == BEATS - 1))
            fail($sformatf("memory: WLAST %0d on beat %0d", last, beat));
          for (int byte_index = 0; byte_index < STRB_W; byte_index++)
          if (strb[byte_index]) begin
            value[beat*DATA_W+byte_index*8+:8] = word[byte_index*8+:8];
            bytes[beat*STRB_W+byte_index] = user;
          end
          bits[beat] = |bytes[beat*STRB_W+:STRB_W];
        end
        image[txn.line] = value;
        image_poison[txn.line] = bits;
        poison_bytes[txn.line] = bytes;
        txn.due = cycle + write_latency;
        b_queue.push_back(txn);
      end

      // R, VALID held until READY
      if (r_shown && vif.rready) begin
        r_shown = 0;
        r_current.beat++;
        if (beat_gap_of.exists(r_current.line)) r_current.due = cycle + beat_gap_of[r_current.line];
        if (r_current.beat == BEATS) begin
          reads_open[r_current.line]--;
          if (reads_open[r_current.line] == 0) reads_open.delete(r_current.line);
          r_current = null;
        end
      end
      if (r_current == null) begin
        index = pick(reads);
        if (index >= 0) begin
          r_current = reads[index];
          reads.delete(index);
        end
      end
      if (r_current != null && !r_shown && r_current.due <= cycle && !chance(ready_low)) r_shown = 1;
      vif.rvalid <= r_shown;
      if (r_shown) begin
        value = line_of_image(r_current.line);
        bits  = poison_of_image(r_current.line);
        vif.rid   <= 6'(r_current.id);
        vif.rdata <= beat_of(value, r_current.beat);
        vif.rresp <= RESP_OKAY;
        vif.ruser <= bits[r_current.beat];
        vif.rlast <= r_current.beat == BEATS - 1;
      end

      // B
      if (b_shown && vif.bready) begin
        b_shown = 0;
        writes_open[b_current.line]--;
        if (writes_open[b_current.line] == 0) writes_open.delete(b_current.line);
        b_current = null;
      end
      if (b_current == null) begin
        index = pick(b_queue);
        if (index >= 0) begin
          b_current = b_queue[index];
          b_queue.delete(index);
        end
      end
      if (b_current != null && !b_shown && !chance(ready_low)) b_shown = 1;
      vif.bvalid <= b_shown;
      if (b_shown) begin
        vif.bid   <= 6'(b_current.id);
        vif.bresp <= RESP_OKAY;
      end

      vif.arready <= !chance(ready_low);
      vif.awready <= !chance(ready_low);
      vif.wready  <= !chance(ready_low);
    endfunction
  endclass

endpackage
