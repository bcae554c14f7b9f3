// Golden memory, run statistics and helpers shared by the testbench models.
package eh_tb_pkg;
  import eh_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [BEATS*DATA_W-1:0] line_data_t;

  // REFERENCE MODEL QUERIES
  import "DPI-C" function int eh_ref_evict_hang(input int unsigned line);
  import "DPI-C" function void eh_ref_evict_hang_settle(input int unsigned line);
  import "DPI-C" function int eh_ref_owner_return(input int unsigned line);

  // BOOKKEEPING
  int unsigned cycle;  // posedges seen, the time base of every model
  int unsigned errors;
  int unsigned reset_cycle;  // last posedge that sampled rst_n low

  function automatic void fail(string text);
    errors++;
    $error("[cycle %0d] %s", cycle, text);
  endfunction

  function automatic int unsigned urand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic logic [DATA_W-1:0] beat_of(line_data_t data, int beat);
    return data[beat*DATA_W+:DATA_W];
  endfunction

  // Every stored value is unique: the top byte names the writer (A5 memory image,
  // C0+n cluster n, D0+p I/O port p) and the rest holds a counter, the line and the beat.
  function automatic logic [DATA_W-1:0] make_value(logic [7:0] writer, int unsigned count,
                                                   line_t line, int beat);
    return {writer, 8'(beat), 16'hE1A5, 32'(count), 6'b0, line, ~32'(count)};
  endfunction

  function automatic line_data_t initial_line(line_t line);
    line_data_t data;
    for (int beat = 0; beat < BEATS; beat++)
    data[beat*DATA_W+:DATA_W] = make_value(8'hA5, 0, line, beat);
    return data;
  endfunction

  // SLICES
  // The two-slice top puts the slice index on top of every htid. One-slice builds have slice 0 only.
  localparam int unsigned LINK_HTID_W = TRK_W + $clog2(NUM_SLICES);

  function automatic int slice_of_line(line_t line);
    return NUM_SLICES > 1 ? int'(slice_of({line, OFFSET_W'(0)})) : 0;
  endfunction

  function automatic int slice_of_htid(int htid);
    return htid >> TRK_W;
  endfunction

  typedef logic [BEATS*STRB_W-1:0] line_mask_t;  // one bit a byte

  function automatic line_data_t merge_bytes(line_data_t base, line_data_t value, line_mask_t mask);
    for (int i = 0; i < BEATS * STRB_W; i++) if (mask[i]) base[i*8+:8] = value[i*8+:8];
    return base;
  endfunction

  // I/O WRITE IN FLIGHT
  // A burst may reach one line several times (FIXED, or WRAP back to its first line). Each visit is
  // one step, and a reader may see the line after any of them.
  class eh_tb_io_write;
    line_t       line;
    line_data_t  data;  // the line once every step is applied over a line of zeros
    bit          committed;
    line_data_t  step_data[$];
    line_mask_t  step_mask[$];
    int          applied;  // steps already in the golden line
    int unsigned begin_cycle;
    bit          merged;  // written whole over an owner's returned line

    function new();
      begin_cycle = cycle;
    endfunction

    function void add_step(line_data_t value, line_mask_t mask);
      step_data.push_back(value);
      step_mask.push_back(mask);
      data = merge_bytes(data, value, mask);
    endfunction

    function line_data_t after(line_data_t base, int steps);
      for (int i = applied; i < steps; i++) base = merge_bytes(base, step_data[i], step_mask[i]);
      return base;
    endfunction
  endclass

  function automatic logic [63:0] bytes_of(line_data_t value, int offset, int bytes);
    logic [63:0] result = '0;
    for (int i = 0; i < bytes && offset + i < BEATS * STRB_W; i++) result[i*8+:8] = value[(offset+i)*8+:8];
    return result;
  endfunction

  // FAR ATOMIC IN FLIGHT
  class eh_tb_atomic;
    line_t       line;
    int          offset;  // byte in the line
    int          bytes;  // 4 or 8
    atomic_op_e  op;
    logic [63:0] operand;  // or the compare value of CAS
    logic [63:0] swap;
    bit          applied;
    logic [63:0] old;
    bit          old_poison;

    function bit aligned();
      return offset % bytes == 0;
    endfunction
  endclass

  // Operation of a far atomic on the old value, from the link encodings. ADD wraps, the MIN and
  // MAX pairs compare signed or unsigned, CAS stores the swap value when old equals the compare.
  function automatic logic [63:0] atomic_result(atomic_op_e op, int bytes, logic [63:0] old,
                                                logic [63:0] operand, logic [63:0] swap);
    logic [63:0] mask = bytes == 8 ? '1 : 64'h0000_0000_FFFF_FFFF;
    logic signed [63:0] old_signed, operand_signed;
    old     &= mask;
    operand &= mask;
    swap    &= mask;
    old_signed     = bytes == 8 ? old : {{32{old[31]}}, old[31:0]};
    operand_signed = bytes == 8 ? operand : {{32{operand[31]}}, operand[31:0]};
    case (op)
      ATOM_ADD:  return (old + operand) & mask;
      ATOM_SWAP: return operand;
      ATOM_CAS:  return old == operand ? swap : old;
      ATOM_SMIN: return operand_signed < old_signed ? operand : old;
      ATOM_SMAX: return operand_signed > old_signed ? operand : old;
      ATOM_UMIN: return operand < old ? operand : old;
      ATOM_UMAX: return operand > old ? operand : old;
      default:   return old;
    endcase
  endfunction

  // I/O READ WINDOW
  class eh_tb_window;
    line_t      line;
    line_data_t seen [$];  // every value the line had while the read was open
  endclass

  // GOLDEN MEMORY
  class eh_tb_golden;
    line_data_t          data       [line_t];
    logic          [3:0] poison     [line_t];
    line_mask_t          poison_bytes[line_t];
    eh_tb_io_write       writes     [     $];
    eh_tb_atomic         atomics    [     $];
    eh_tb_window         windows    [     $];
    bit                  write_busy [line_t];  // one I/O write per line at a time
    line_t               touched    [     $];
    bit                  touched_set[line_t];
    bit                  uncertain  [line_t];  // may be lost with a hung cluster
    int                  return_used[line_t];  // owner's return already taken by an I/O write

    function void touch(line_t line);
      if (!touched_set.exists(line)) begin
        touched_set[line] = 1;
        touched.push_back(line);
      end
    endfunction

    function line_data_t get(line_t line);
      if (data.exists(line)) return data[line];
      return initial_line(line);
    endfunction

    function logic [3:0] get_poison(line_t line);
      if (poison.exists(line)) return poison[line];
      return '0;
    endfunction

    // Every value a reader may see now: the line, or the line with an open I/O write or atomic over
    // it, because the home may order an open write after a cluster's later store until its B.
    function void add_possible(eh_tb_window window);
      line_t line = window.line;
      window.seen.push_back(get(line));
      foreach (writes[i])
      if (writes[i].line == line && !writes[i].committed)
        for (int step = writes[i].applied + 1; step <= writes[i].step_data.size(); step++)
        window.seen.push_back(writes[i].after(get(line), step));
      foreach (atomics[i])
      if (atomics[i].line == line && !atomics[i].applied && atomics[i].aligned())
        window.seen.push_back(with_atomic(atomics[i]));
    endfunction

    function void note_windows(line_t line);
      foreach (windows[i]) if (windows[i].line == line) add_possible(windows[i]);
    endfunction

    function void set_line(line_t line, line_data_t value, logic [3:0] poison_bits);
      touch(line);
      data[line]   = value;
      poison[line] = poison_bits;
      poison_bytes.delete(line);
      note_windows(line);
    endfunction

    // A hung cluster's open ReadUnique or CleanUnique loses the line only if its lookup came before the
    // fence, which the ports may not show. A poisoned copy settles it as lost. A clean copy settles
    // nothing, because it may come from a request served ahead of the hung one.
    // A hung cluster's open Evict of a unique line loses it only if its lookup comes after the fence.
    // The reference model keeps that case until the Evict's Comp leaves the home, and here a copy of
    // either kind settles it, because a request served ahead of the Evict leaves the cluster no owner.
    function void settle(line_t line, bit lost);
      bit evicting = eh_ref_evict_hang(32'(line)) != 0;
      if (!uncertain.exists(line) && !evicting) return;
      uncertain.delete(line);
      if (evicting) eh_ref_evict_hang_settle(32'(line));
      if (lost) set_line(line, get(line), 4'hF);
    endfunction

    function void store_beat(line_t line, int beat, logic [DATA_W-1:0] value);
      line_data_t current = get(line);
      logic [3:0] bits = get_poison(line);
      current[beat*DATA_W+:DATA_W] = value;
      bits[beat] = 1'b0;
      set_line(line, current, bits);
    endfunction

    function eh_tb_io_write io_write_begin(line_t line, line_data_t value);
      eh_tb_io_write write = new();
      write.line = line;
      write.add_step(value, '1);
      return io_write_steps(write);
    endfunction

    // A write given as steps, each with its byte mask.
    function eh_tb_io_write io_write_steps(eh_tb_io_write write);
      writes.push_back(write);
      touch(write.line);
      note_windows(write.line);
      return write;
    endfunction

    // Poison is kept per byte, so the bytes an I/O write leaves out keep theirs and a beat stays
    // poisoned until every byte of it has been written.
    function line_mask_t get_poison_bytes(line_t line);
      line_mask_t bytes = poison_bytes.exists(line) ? poison_bytes[line] : '0;
      logic [3:0] bits = get_poison(line);
      for (int beat = 0; beat < BEATS; beat++)
        if ((|bytes[beat*STRB_W+:STRB_W]) != bits[beat]) bytes[beat*STRB_W+:STRB_W] = {STRB_W{bits[beat]}};
      return bytes;
    endfunction

    function void io_apply(eh_tb_io_write write, int steps);
      line_data_t value = write.after(get(write.line), steps);
      line_mask_t bytes = get_poison_bytes(write.line);
      logic [3:0] bits;
      int returned = eh_ref_owner_return(32'(write.line));
      for (int i = write.applied; i < steps; i++) bytes &= ~write.step_mask[i];

      // An owner that returned the line after the write began gave the home the line to merge into.
      // The merged line goes to memory whole, so a beat the write did not fill keeps the owner's poison
      // on every byte, its own new bytes included.
      if (!write.merged && returned >= 0 && returned >= int'(write.begin_cycle) &&
          !(return_used.exists(write.line) && return_used[write.line] == returned)) begin
        write.merged = 1;
        return_used[write.line] = returned;
      end
      if (write.merged)
        for (int beat = 0; beat < BEATS; beat++)
          if (|bytes[beat*STRB_W+:STRB_W]) bytes[beat*STRB_W+:STRB_W] = '1;
      for (int beat = 0; beat < BEATS; beat++) bits[beat] = |bytes[beat*STRB_W+:STRB_W];
      write.applied = steps;
      write.committed = steps == write.step_data.size();
      set_line(write.line, value, bits);
      poison_bytes[write.line] = bytes;
    endfunction

    function void io_write_end(eh_tb_io_write write);
      if (!write.committed) io_apply(write, write.step_data.size());
      foreach (writes[i])
      if (writes[i] == write) begin
        writes.delete(i);
        break;
      end
    endfunction

    // A coherent copy must equal the line now, or an I/O write that the home has already
    // ordered but whose B has not come back. Seeing such a write orders it, so it is applied.
    function bit check_line(line_t line, line_data_t value, logic [3:0] poison_bits, string who);
      line_data_t expected;
      logic [3:0] expected_poison;
      line_data_t mask = '0;
      if (poison_bits == 4'hF) settle(line, 1);
      else if (eh_ref_evict_hang(32'(line)) != 0) settle(line, 0);
      expected = get(line);
      expected_poison = get_poison(line);
      touch(line);
      for (int beat = 0; beat < BEATS; beat++)
      if (!expected_poison[beat]) mask[beat*DATA_W+:DATA_W] = '1;
      if (poison_bits !== expected_poison) begin
        fail($sformatf(
             "%s line 0x%07h: poison %b, expected %b", who, line, poison_bits, expected_poison));
        return 0;
      end
      if ((value & mask) === (expected & mask)) return 1;
      foreach (writes[i]) begin
        if (writes[i].line != line || writes[i].committed) continue;
        for (int step = writes[i].applied + 1; step <= writes[i].step_data.size(); step++)
        if ((value & mask) === (writes[i].after(expected, step) & mask)) begin
          io_apply(writes[i], step);
          return 1;
        end
      end
      foreach (atomics[i])
      if (atomics[i].line == line && !atomics[i].applied && atomics[i].aligned() &&
          (value & mask) === (with_atomic(atomics[i]) & mask)) begin
        atomic_apply(atomics[i]);
        return 1;
      end
      for (int beat = 0; beat < BEATS; beat++) begin
        if (beat_of(value, beat) !== beat_of(expected, beat) && !expected_poison[beat])
          fail($sformatf(
               "%s line 0x%07h beat %0d: data %h, expected %h",
               who,
               line,
               beat,
               beat_of(
                   value, beat
               ),
               beat_of(
                   expected, beat
               )
               ));
      end
      return 0;
    endfunction

    function eh_tb_window window_open(line_t line);
      eh_tb_window window = new();
      window.line = line;
      add_possible(window);
      windows.push_back(window);
      touch(line);
      return window;
    endfunction

    function bit window_check(eh_tb_window window, int beat, logic [DATA_W-1:0] value);
      foreach (window.seen[i]) if (beat_of(window.seen[i], beat) === value) return 1;
      return 0;
    endfunction

    // Narrow beats: only the bytes in lanes count, and they must come from one value of the line.
    function bit window_check_lanes(eh_tb_window window, int beat, logic [DATA_W-1:0] value,
                                    logic [STRB_W-1:0] lanes);
      logic [DATA_W-1:0] mask;
      for (int i = 0; i < STRB_W; i++) mask[i*8+:8] = {8{lanes[i]}};
      foreach (window.seen[i]) if ((beat_of(window.seen[i], beat) & mask) === (value & mask)) return 1;
      return 0;
    endfunction

    function void window_close(eh_tb_window window);
      foreach (windows[i])
      if (windows[i] == window) begin
        windows.delete(i);
        break;
      end
    endfunction

    // ATOMICS
    function logic [63:0] bytes_at(line_t line, int offset, int bytes);
      return bytes_of(get(line), offset, bytes);
    endfunction

    function line_data_t with_atomic(eh_tb_atomic atomic);
      line_data_t value = get(atomic.line);
      logic [63:0] old = bytes_at(atomic.line, atomic.offset, atomic.bytes);
      logic [63:0] result = atomic_result(atomic.op, atomic.bytes, old, atomic.operand, atomic.swap);
      for (int i = 0; i < atomic.bytes; i++) value[(atomic.offset+i)*8+:8] = result[i*8+:8];
      return value;
    endfunction

    function void atomic_begin(eh_tb_atomic atomic);
      atomics.push_back(atomic);
      touch(atomic.line);
      if (!atomic.aligned()) return;
      foreach (windows[i]) if (windows[i].line == atomic.line) windows[i].seen.push_back(with_atomic(atomic));
    endfunction

    // The poison of the addressed beat is kept, so the beat stays poisoned in memory.
    function void atomic_apply(eh_tb_atomic atomic);
      if (atomic.applied) return;
      atomic.applied    = 1;
      atomic.old        = bytes_at(atomic.line, atomic.offset, atomic.bytes);
      atomic.old_poison = get_poison(atomic.line) [atomic.offset/STRB_W];
      set_line(atomic.line, with_atomic(atomic), get_poison(atomic.line));
    endfunction

    // The AtomicData answer orders the atomic if nothing has yet. An I/O write that is ordered but
    // not answered can sit before it, and is applied when the old value shows it.
    function void atomic_settle(eh_tb_atomic atomic, logic [63:0] returned);
      logic [63:0] mask = atomic.bytes == 8 ? '1 : 64'h0000_0000_FFFF_FFFF;
      if (!atomic.applied && (bytes_at(atomic.line, atomic.offset, atomic.bytes) & mask) !== (returned & mask))
        foreach (writes[i]) begin
          line_data_t candidate;
          if (writes[i].line != atomic.line || writes[i].committed) continue;
          candidate = writes[i].after(get(atomic.line), writes[i].step_data.size());
          if ((bytes_of(candidate, atomic.offset, atomic.bytes) & mask) === (returned & mask)) begin
            io_apply(writes[i], writes[i].step_data.size());
            break;
          end
        end
      atomic_apply(atomic);
    endfunction

    function void atomic_end(eh_tb_atomic atomic);
      foreach (atomics[i])
      if (atomics[i] == atomic) begin
        atomics.delete(i);
        break;
      end
    endfunction

    // After a reset the memory image is the truth, because the home dropped every transaction.
    function void reset_to(line_data_t image[line_t], logic [3:0] image_poison[line_t]);
      data.delete();
      poison.delete();
      poison_bytes.delete();
      writes.delete();
      atomics.delete();
      windows.delete();
      write_busy.delete();
      return_used.delete();
      foreach (image[line]) begin
        data[line] = image[line];
        touch(line);
      end
      foreach (image_poison[line]) poison[line] = image_poison[line];
    endfunction
  endclass

  eh_tb_golden golden = new();

  // STATISTICS
  int unsigned req_sent_cycle[line_t];  // read-type REQ handshakes, by line
  int unsigned miss_latency[$];  // REQ handshake to ARVALID, in cycles
  int unsigned retries;
  int unsigned last_retry_cycle;
  int unsigned io_during_retry;  // I/O transfers open while a cluster request was retried
  int unsigned credit_grants;
  int unsigned forwards_data_first;
  int unsigned forwards_resp_first;
  // PORT EVENTS, COUNTED BY eh_tb_cover
  int unsigned port_cycles;
  int unsigned port_req[MAX_CLUSTERS][8];  // REQ flits by cluster and opcode
  int unsigned port_retried[MAX_CLUSTERS][8];  // of those, answered RetryAck
  int unsigned port_retry[MAX_CLUSTERS];
  int unsigned port_grant[MAX_CLUSTERS];
  int unsigned port_snoop[MAX_CLUSTERS][8];
  int unsigned port_forwards;  // last FwdData beats
  int unsigned port_poison_beats[NUM_AGENTS];  // poisoned DAT down beats, SLVERR R beats
  int unsigned port_io_read_lines[NUM_AGENTS];
  int unsigned port_io_write_lines[NUM_AGENTS];
  int unsigned port_mem_reads;
  int unsigned port_mem_writes;

  int unsigned atomic_seen[8][2];  // completed atomics by operation and size (0: 32 bit, 1: 64 bit)
  int unsigned cas_matched;
  int unsigned cas_failed;

endpackage
