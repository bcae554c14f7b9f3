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
