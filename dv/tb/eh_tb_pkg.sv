// Golden memory, run statistics and helpers shared by the testbench models.
package eh_tb_pkg;
  import eh_pkg::*;

  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [BEATS*DATA_W-1:0] line_data_t;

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

  // I/O WRITE IN FLIGHT
  class eh_tb_io_write;
    line_t      line;
    line_data_t data;
    bit         committed;
  endclass

  // I/O READ WINDOW
  class eh_tb_window;
    line_t      line;
    line_data_t seen [$];  // every value the line had while the read was open
  endclass

  // GOLDEN MEMORY
  class eh_tb_golden;
    line_data_t          data       [line_t];
    logic          [3:0] poison     [line_t];
    eh_tb_io_write       writes     [     $];
    eh_tb_window         windows    [     $];
    bit                  write_busy [line_t];  // one I/O write per line at a time
    line_t               touched    [     $];
    bit                  touched_set[line_t];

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

    function void note_windows(line_t line);
      foreach (windows[i]) if (windows[i].line == line) windows[i].seen.push_back(get(line));
    endfunction

    function void set_line(line_t line, line_data_t value, logic [3:0] poison_bits);
      touch(line);
      data[line]   = value;
      poison[line] = poison_bits;
      note_windows(line);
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
      write.data = value;
      writes.push_back(write);
      touch(line);
      foreach (windows[i]) if (windows[i].line == line) windows[i].seen.push_back(value);
      return write;
    endfunction

    function void io_write_end(eh_tb_io_write write);
      if (!write.committed) begin
        write.committed = 1;
        set_line(write.line, write.data, '0);
      end
      foreach (writes[i])
      if (writes[i] == write) begin
        writes.delete(i);
        break;
      end
    endfunction

    // A far atomic on the line as it is now. The old value comes back zero-extended with its beat's
    // poison, and the new value is written over it. A poisoned beat stays poisoned.
    function void apply_atomic(line_t line, int unsigned offset, atomic_op_e op, bit wide,
                               logic [DATA_W-1:0] operand, output logic [63:0] old_value,
                               output bit old_poison);
      line_data_t  current = get(line);
      logic [3:0]  bits = get_poison(line);
      int unsigned bytes = wide ? 8 : 4;
      logic [63:0] mask = wide ? '1 : 64'hffff_ffff;
      logic [63:0] old = '0;
      logic [63:0] arg = operand[63:0] & mask;
      logic [63:0] swap = operand[127:64] & mask;
      logic [63:0] result;
      longint      signed_old;
      longint      signed_arg;
      for (int i = 0; i < bytes; i++) old[i*8+:8] = current[(offset+i)*8+:8];
      signed_old = wide ? longint'(old) : longint'(int'(old[31:0]));
      signed_arg = wide ? longint'(arg) : longint'(int'(arg[31:0]));
      case (op)
        ATOM_ADD:  result = (old + arg) & mask;
        ATOM_SWAP: result = arg;
        ATOM_CAS:  result = (old == arg) ? swap : old;
        ATOM_SMIN: result = (signed_arg < signed_old) ? arg : old;
        ATOM_SMAX: result = (signed_arg > signed_old) ? arg : old;
        ATOM_UMIN: result = (arg < old) ? arg : old;
        ATOM_UMAX: result = (arg > old) ? arg : old;
        default:   result = old;
      endcase
      for (int i = 0; i < bytes; i++) current[(offset+i)*8+:8] = result[i*8+:8];
      old_value  = old;
      old_poison = bits[offset/16];
      set_line(line, current, bits);
    endfunction

    // A coherent copy must equal the line now, or an I/O write that the home has already
    // ordered but whose B has not come back. Seeing such a write orders it, so it is applied.
    function bit check_line(line_t line, line_data_t value, logic [3:0] poison_bits, string who);
      line_data_t expected = get(line);
      logic [3:0] expected_poison = get_poison(line);
      line_data_t mask = '0;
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
        if (writes[i].line == line && value === writes[i].data) begin
          if (!writes[i].committed) begin
            writes[i].committed = 1;
            set_line(line, writes[i].data, '0);
          end
          return 1;
        end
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
      window.seen.push_back(get(line));
      foreach (writes[i]) if (writes[i].line == line) window.seen.push_back(writes[i].data);
      windows.push_back(window);
      touch(line);
      return window;
    endfunction

    function bit window_check(eh_tb_window window, int beat, logic [DATA_W-1:0] value);
      foreach (window.seen[i]) if (beat_of(window.seen[i], beat) === value) return 1;
      return 0;
    endfunction

    function void window_close(eh_tb_window window);
      foreach (windows[i])
      if (windows[i] == window) begin
        windows.delete(i);
        break;
      end
    endfunction

    // After a reset the memory image is the truth, because the home dropped every transaction.
    function void reset_to(line_data_t image[line_t], logic [3:0] image_poison[line_t]);
      data.delete();
      poison.delete();
      writes.delete();
      windows.delete();
      write_busy.delete();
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

endpackage
