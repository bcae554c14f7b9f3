// Netlist started from unknown state, checked through reset, the filter initialization and idle cycles.
`timescale 1ns / 1ps
module tb_xstart;
  import eh_pkg::*;

  `include "eh_tb_dut.svh"

  localparam int unsigned INIT_CYCLES = ROWS;  // filter initialization, both slices at once
  localparam int unsigned IDLE_CYCLES = 256;  // checked after the initialization
  localparam int unsigned READY_CYCLE = INIT_CYCLES + 1;  // AWREADY and ARREADY high from here
  localparam int unsigned REQ_FIRST = INIT_CYCLES + 1;
  localparam int unsigned UP_FIRST = INIT_CYCLES + 2;  // RSP up and DAT up
  localparam int unsigned REQ_CREDITS = 4;
  localparam int unsigned RSPU_CREDITS = 4;
  localparam int unsigned DATU_CREDITS = 8;
  localparam int unsigned READBACK_START = INIT_CYCLES + 64;

`ifdef EH_BUILD_DH
  localparam string TOP_FILE = "rtl/top/eh_hn_datahandling.sv";
  localparam string BUILD_NAME = "data handling";
`elsif EH_TWO_SLICE
  localparam string TOP_FILE = "rtl/top/eh_hn_payload_x2.sv";
  localparam string BUILD_NAME = "two slices";
`else
  localparam string TOP_FILE = "rtl/top/eh_hn_payload.sv";
  localparam string BUILD_NAME = "payload";
`endif

  // CLOCK, 64 MHz
  initial clk = 1'b0;
  always #7.8125ns clk = ~clk;

  // IDLE NEIGHBOURS
  // The clusters, I/O masters and memory are held in reset with the home, so every input is known and idle.
  initial begin
    {cl_req_valid, cl_req_opcode, cl_req_txn_id, cl_req_addr, cl_req_allow_retry} = '0;
    {cl_req_atomic_op, cl_req_atomic_size, cl_snp_credit, cl_rspd_credit, cl_datd_credit} = '0;
    {cl_rspu_valid, cl_rspu_opcode, cl_rspu_htid, cl_rspu_held, cl_rspu_dirty} = '0;
    {cl_rspu_fwd, cl_rspu_shared} = '0;
    {cl_datu_valid, cl_datu_opcode, cl_datu_htid, cl_datu_beat, cl_datu_state, cl_datu_dirty} = '0;
    {cl_datu_shared, cl_datu_still_valid, cl_datu_poison, cl_datu_data} = '0;
    {io_awid, io_awaddr, io_awlen, io_awsize, io_awburst, io_awlock, io_awcache, io_awprot} = '0;
    {io_awvalid, io_wdata, io_wstrb, io_wlast, io_wvalid, io_bready} = '0;
    {io_arid, io_araddr, io_arlen, io_arsize, io_arburst, io_arlock, io_arcache, io_arprot} = '0;
    {io_arvalid, io_rready} = '0;
    {mem_awready, mem_wready, mem_bid, mem_bresp, mem_bvalid, mem_arready} = '0;
    {mem_rid, mem_rdata, mem_rresp, mem_rlast, mem_ruser, mem_rvalid} = '0;
    {apb_psel, apb_penable, apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, apb_pprot} = '0;
  end

  // FAILURES
  int unsigned errors;
  bit          reported[string];

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // A check that fails in many cycles is named once, at the first cycle it fails.
  function automatic void fail_once(string key, string message);
    if (reported.exists(key)) return;
    reported[key] = 1'b1;
    fail(message);
  endfunction

  // TEXT HELPERS
  function automatic int find(string text, string pattern);
    for (int i = 0; i + pattern.len() <= text.len(); i++)
    if (text.substr(i, i + pattern.len() - 1) == pattern) return i;
    return -1;
  endfunction

  // Byte values are used because SystemVerilog has no \r escape.
  function automatic bit is_space(byte character);
    return character inside {8'd9, 8'd10, 8'd13, 8'd32};  // tab, line feed, carriage return, space
  endfunction

  function automatic string trim(string text);
    int first = 0;
    int last = text.len() - 1;
    int comment = find(text, "//");
    if (comment >= 0) last = comment - 1;
    while (first <= last && is_space(text[first])) first++;
    while (last >= first && is_space(text[last])) last--;
    return last < first ? "" : text.substr(first, last);
  endfunction

  function automatic bit starts_with(string text, string prefix);
    return text.len() >= prefix.len() && text.substr(0, prefix.len() - 1) == prefix;
  endfunction

  function automatic bit ends_with(string text, string suffix);
    return text.len() >= suffix.len() &&
        text.substr(text.len() - suffix.len(), text.len() - 1) == suffix;
  endfunction

  // Last word of a declaration, without its closing comma or semicolon.
  function automatic string declared_name(string text);
    int last = text.len() - 1;
    int first;
    while (last >= 0 && (text[last] == "," || text[last] == ";" || is_space(text[last]))) last--;
    first = last;
    while (first > 0 && !is_space(text[first-1]) && text[first-1] != "]") first--;
    return last < 0 ? "" : text.substr(first, last);
  endfunction

  // Files are found beside the path this file was compiled under, which may be absolute.
  function automatic string repository_path(string path);
    string self = `__FILE__;
    int    at = find(self, "dv/gl/tb_xstart.sv");
    return at > 0 ? {self.substr(0, at - 1), path} : path;
  endfunction

  // A file that cannot be read fails the run, and 0 is returned.
  function automatic int open_source(string relative);
    string path = repository_path(relative);
    int    file = $fopen(path, "r");
    if (file == 0) fail($sformatf("cannot open %s", path));
    return file;
  endfunction

  // CONTROL OUTPUTS FROM THE PORT DECLARATIONS
  // The testbench declarations give the names and widths, and the top module of the build gives the
  // direction. A control output is an output VALID, READY or credit, PSLVERR or an interrupt.
  int unsigned declared_width[string];
  bit          output_port   [string];
  int unsigned control_width [string];
  int unsigned control_bits;
  int unsigned checked_width [string];

  function automatic bit is_control(string name);
    return ends_with(name, "valid") || ends_with(name, "ready") || ends_with(name, "_credit") ||
        starts_with(name, "irq_") || name == "apb_pslverr";
  endfunction

  function automatic void read_declarations();
    int    file = open_source("dv/tb/eh_tb_dut.svh");
    string line;
    if (file == 0) return;
    while ($fgets(
        line, file
    )) begin
      string text = trim(line);
      string name;
      int    dimensions = 0;
      if (!starts_with(text, "logic")) continue;
      name = declared_name(text);
      for (int i = 0; i < text.len(); i++) if (text[i] == "[") dimensions++;
      if (dimensions == 0) declared_width[name] = 1;
      else if (dimensions == 1 && find(text, "[NUM_CLUSTERS-1:0]") >= 0)
        declared_width[name] = NUM_CLUSTERS;
      else if (dimensions == 1 && find(text, "[NUM_IO_PORTS-1:0]") >= 0)
        declared_width[name] = NUM_IO_PORTS;
      else declared_width[name] = 0;  // a bus, never a control output
    end
    $fclose(file);
  endfunction

  function automatic void read_directions();
    int    file = open_source(TOP_FILE);
    string line;
    if (file == 0) return;
    while ($fgets(
        line, file
    )) begin
      string text = trim(line);
      if (starts_with(text, "output ")) output_port[declared_name(text)] = 1'b1;
    end
    $fclose(file);
  endfunction

  function automatic void derive_controls();
    read_declarations();
    read_directions();
    if (declared_width.size() == 0 || output_port.size() == 0) begin
      fail("no port declarations read, the control outputs cannot be derived");
      return;
    end
    foreach (output_port[name]) begin
      if (!declared_width.exists(name))
        fail($sformatf("output %s of the top is not declared in eh_tb_dut.svh", name));
      else if (is_control(name)) begin
        if (declared_width[name] == 0)
          fail($sformatf("control output %s has a width that cannot be read", name));
        control_width[name] = declared_width[name];
        control_bits += declared_width[name];
      end
    end
  endfunction

  // Every derived control output must be checked by check_known at its full width, and nothing else.
  function automatic void compare_controls(int unsigned bits_checked);
    foreach (control_width[name])
    if (!checked_width.exists(name)) fail($sformatf("control output %s is not checked", name));
    else if (checked_width[name] != control_width[name])
      fail($sformatf(
           "control output %s is checked on %0d bits of %0d",
           name,
           checked_width[name],
           control_width[name]
           ));
    foreach (checked_width[name])
    if (!control_width.exists(name))
      fail($sformatf("%s is checked but is no control output", name));
    if (bits_checked != control_bits)
      fail($sformatf(
           "%0d control output bits checked in a cycle, the ports have %0d",
           bits_checked,
           control_bits
           ));
  endfunction

  // KNOWN CONTROL OUTPUTS
  int unsigned unknown_bits;
  int unsigned cycle_bits;

  function automatic void known(string name, logic [63:0] value, int unsigned width,
                                int unsigned cycle);
    checked_width[name] = width;
    for (int unsigned i = 0; i < width; i++) begin
      string bit_name = width > 1 ? $sformatf("%s[%0d]", name, i) : name;
      cycle_bits++;
      if ($isunknown(value[i]) && !reported.exists(bit_name)) begin
        unknown_bits++;
        fail_once(bit_name, $sformatf("%s is %b in cycle %0d after reset", bit_name, value[i], cycle
                  ));
      end
    end
  endfunction

  function automatic void check_known(int unsigned cycle);
    cycle_bits = 0;
    known("cl_req_credit", 64'(cl_req_credit), NUM_CLUSTERS, cycle);
    known("cl_snp_valid", 64'(cl_snp_valid), NUM_CLUSTERS, cycle);
    known("cl_rspu_credit", 64'(cl_rspu_credit), NUM_CLUSTERS, cycle);
    known("cl_rspd_valid", 64'(cl_rspd_valid), NUM_CLUSTERS, cycle);
    known("cl_datu_credit", 64'(cl_datu_credit), NUM_CLUSTERS, cycle);
    known("cl_datd_valid", 64'(cl_datd_valid), NUM_CLUSTERS, cycle);
    known("io_awready", 64'(io_awready), NUM_IO_PORTS, cycle);
    known("io_wready", 64'(io_wready), NUM_IO_PORTS, cycle);
    known("io_bvalid", 64'(io_bvalid), NUM_IO_PORTS, cycle);
    known("io_arready", 64'(io_arready), NUM_IO_PORTS, cycle);
    known("io_rvalid", 64'(io_rvalid), NUM_IO_PORTS, cycle);
    known("mem_awvalid", 64'(mem_awvalid), 1, cycle);
    known("mem_wvalid", 64'(mem_wvalid), 1, cycle);
    known("mem_bready", 64'(mem_bready), 1, cycle);
    known("mem_arvalid", 64'(mem_arvalid), 1, cycle);
    known("mem_rready", 64'(mem_rready), 1, cycle);
    known("apb_pready", 64'(apb_pready), 1, cycle);
    known("apb_pslverr", 64'(apb_pslverr), 1, cycle);
    known("irq_ce", 64'(irq_ce), 1, cycle);
    known("irq_ue", 64'(irq_ue), 1, cycle);
    known("irq_fence", 64'(irq_fence), 1, cycle);
  endfunction

  // OUTPUTS IN RESET
  // Sampled from the first falling edge, after one rising edge has seen rst_n low.
  function automatic void low_in_reset(string name, logic [63:0] value, int unsigned width,
                                       int unsigned reset_cycle);
    for (int unsigned i = 0; i < width; i++)
    if (value[i] !== 1'b0)
      fail_once({"reset ", name, $sformatf("[%0d]", i)}, $sformatf(
                "%s[%0d] is %b in reset cycle %0d, must be low", name, i, value[i], reset_cycle));
  endfunction

  function automatic void check_reset(int unsigned reset_cycle);
    low_in_reset("cl_req_credit", 64'(cl_req_credit), NUM_CLUSTERS, reset_cycle);
    low_in_reset("cl_rspu_credit", 64'(cl_rspu_credit), NUM_CLUSTERS, reset_cycle);
    low_in_reset("cl_datu_credit", 64'(cl_datu_credit), NUM_CLUSTERS, reset_cycle);
    low_in_reset("io_awready", 64'(io_awready), NUM_IO_PORTS, reset_cycle);
    low_in_reset("io_wready", 64'(io_wready), NUM_IO_PORTS, reset_cycle);
    low_in_reset("io_arready", 64'(io_arready), NUM_IO_PORTS, reset_cycle);
    low_in_reset("mem_awvalid", 64'(mem_awvalid), 1, reset_cycle);
    low_in_reset("mem_wvalid", 64'(mem_wvalid), 1, reset_cycle);
    low_in_reset("mem_arvalid", 64'(mem_arvalid), 1, reset_cycle);
    low_in_reset("apb_pready", 64'(apb_pready), 1, reset_cycle);
  endfunction

  // IDLE OUTPUTS AFTER RESET
  function automatic void must_be(string name, logic [63:0] value, logic [63:0] expected,
                                  int unsigned width, int unsigned cycle, string rule);
    for (int unsigned i = 0; i < width; i++)
    if (value[i] !== expected[i])
      fail_once(
          {rule, " ", name, $sformatf("[%0d]", i)}, $sformatf(
          "%s[%0d] is %b in cycle %0d, must be %b (%s)", name, i, value[i], cycle, expected[i], rule
          ));
  endfunction

  function automatic void check_idle(int unsigned cycle);
    logic [63:0] ready = cycle >= READY_CYCLE ? '1 : '0;
    must_be("cl_snp_valid", 64'(cl_snp_valid), '0, NUM_CLUSTERS, cycle, "no traffic");
    must_be("cl_rspd_valid", 64'(cl_rspd_valid), '0, NUM_CLUSTERS, cycle, "no traffic");
    must_be("cl_datd_valid", 64'(cl_datd_valid), '0, NUM_CLUSTERS, cycle, "no traffic");
    must_be("io_bvalid", 64'(io_bvalid), '0, NUM_IO_PORTS, cycle, "no traffic");
    must_be("io_rvalid", 64'(io_rvalid), '0, NUM_IO_PORTS, cycle, "no traffic");
    must_be("mem_awvalid", 64'(mem_awvalid), '0, 1, cycle, "no memory access");
    must_be("mem_wvalid", 64'(mem_wvalid), '0, 1, cycle, "no memory access");
    must_be("mem_arvalid", 64'(mem_arvalid), '0, 1, cycle, "no memory access");
    must_be("irq_ce", 64'(irq_ce), '0, 1, cycle, "no error");
    must_be("irq_ue", 64'(irq_ue), '0, 1, cycle, "no error");
    must_be("irq_fence", 64'(irq_fence), '0, 1, cycle, "no error");
    must_be("io_wready", 64'(io_wready), '0, NUM_IO_PORTS, cycle, "no AW accepted");
    must_be("io_awready", 64'(io_awready), ready, NUM_IO_PORTS, cycle, $sformatf(
            "low to cycle %0d, then high", READY_CYCLE - 1));
    must_be("io_arready", 64'(io_arready), ready, NUM_IO_PORTS, cycle, $sformatf(
            "low to cycle %0d, then high", READY_CYCLE - 1));
    if (cycle >= 2) begin
      must_be("mem_bready", 64'(mem_bready), '1, 1, cycle,
              "high after the first cycle out of reset");
      must_be("mem_rready", 64'(mem_rready), '1, 1, cycle,
              "high after the first cycle out of reset");
    end
    if (cycle == 1) must_be("apb_pready", 64'(apb_pready), '0, 1, cycle, "low in the first cycle");
  endfunction

  // CREDITS
  // Each cluster gets its full count on every upstream channel, one pulse a cycle from the channel's
  // first cycle, and no other pulse.
  int unsigned credit_count[string];

  function automatic void credit_window(string channel, logic [NUM_CLUSTERS-1:0] pulses,
                                        int unsigned first, int unsigned count, int unsigned cycle);
    bit due = cycle >= first && cycle < first + count;
    for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
      if (pulses[c] === 1'b1) credit_count[$sformatf("%s %0d", channel, c)]++;
      if (pulses[c] !== due)
        fail_once($sformatf("credit %s %0d", channel, c), $sformatf(
                  "cluster %0d %s credit is %b in cycle %0d, expected one pulse a cycle in cycles %0d to %0d",
                  c,
                  channel,
                  pulses[c],
                  cycle,
                  first,
                  first + count - 1
                  ));
    end
  endfunction

  function automatic void check_credits(int unsigned cycle);
    credit_window("REQ", cl_req_credit, REQ_FIRST, REQ_CREDITS, cycle);
    credit_window("RSP up", cl_rspu_credit, UP_FIRST, RSPU_CREDITS, cycle);
    credit_window("DAT up", cl_datu_credit, UP_FIRST, DATU_CREDITS, cycle);
  endfunction

  function automatic void count_credits(string channel, int unsigned expected);
    for (int unsigned c = 0; c < NUM_CLUSTERS; c++) begin
      string key = $sformatf("%s %0d", channel, c);
      int unsigned seen = credit_count.exists(key) ? credit_count[key] : 0;
      if (seen != expected)
        fail($sformatf("cluster %0d got %0d %s credits, expected %0d", c, seen, channel, expected));
    end
  endfunction

  // REGISTER MAP
  // Offsets and the slice stride come from the C header, and reset values from the register summary of
  // the specification. Each slice's block is read in full.
  typedef struct {
    string                      name;
    int unsigned                slice;
    logic [PORT_APB_ADDR_W-1:0] address;
    logic [31:0]                expected;
  } register_t;

  logic [31:0] reset_value[string];
  register_t registers[$];
  int unsigned slice_stride;

  function automatic void read_reset_values();
    int    file = open_source("doc/registers.rst");
    string line;
    int    borders = -1;
    if (file == 0) return;
    while ($fgets(
        line, file
    ) && borders < 3) begin
      string text = trim(line);
      string name, access;
      logic [11:0] offset;
      logic [31:0] value, value_dh;
      if (text == "Register summary") borders = 0;
      if (borders < 0) continue;
      if (starts_with(text, "====")) begin
        borders++;
        continue;
      end
      if (borders != 2 || text == "") continue;
      if ($sscanf(text, "0x%h %s %s 0x%h", offset, name, access, value) != 4) begin
        fail($sformatf("register summary row not understood: %s", text));
        continue;
      end
      if (find(text, "(data handling)") >= 0) begin
        // BUILD has one value per build
        if ($sscanf(text.substr(find(text, "),") + 2, text.len() - 1), " 0x%h", value_dh) != 1)
          fail($sformatf("register summary row not understood: %s", text));
`ifdef EH_BUILD_DH
        value = value_dh;
`endif
      end
      reset_value[name] = value;
    end
    $fclose(file);
    if (reset_value.size() == 0) fail("no reset values read from the register summary");
  endfunction

  function automatic void read_register_map();
    int          file = open_source("sw/eh_regs.h");
    string       line;
    string       names [$];
    logic [31:0] offsets[$];
    read_reset_values();
    if (file == 0) return;
    while ($fgets(
        line, file
    )) begin
      string       symbol;
      logic [31:0] value;
      if ($sscanf(line, "#define EH_%s 0x%h", symbol, value) != 2) continue;
      if (symbol == "SLICE_STRIDE") slice_stride = value;
      if (!ends_with(symbol, "_OFFSET")) continue;
      names.push_back(symbol.substr(0, symbol.len() - 8));
      offsets.push_back(value);
    end
    $fclose(file);
    if (NUM_SLICES > 1 && slice_stride == 0) fail("no slice stride in the header");

    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
    foreach (names[i]) begin
      register_t entry;
      entry.name    = names[i];
      entry.slice   = slice;
      entry.address = PORT_APB_ADDR_W'(slice * slice_stride + offsets[i]);
      if (!reset_value.exists(entry.name)) begin
        if (slice == 0)
          fail($sformatf(
               "register %s of the header has no reset value in the register summary", entry.name));
        continue;
      end
      entry.expected = reset_value[entry.name];
      // INIT_DONE reads 1 once the initialization is over
      if (entry.name == "STATUS") entry.expected = 32'h1;
      // The summary gives the one-slice value. SLICE_ID holds the slice count over the slice index.
      if (entry.name == "SLICE_ID" && NUM_SLICES > 1)
        entry.expected = {16'h0, 8'(NUM_SLICES), 8'(slice)};
      // The register map gives SCRUB_PERIOD of the two-slice build below the register's table
      if (entry.name == "SCRUB_PERIOD" && NUM_SLICES > 1) entry.expected = 32'h48;
      registers.push_back(entry);
    end
    if (registers.size() != NUM_SLICES * reset_value.size())
      fail($sformatf(
           "%0d registers in the header, %0d in the register summary",
           registers.size() / NUM_SLICES,
           reset_value.size()
           ));
  endfunction

  // APB READS
  // Each read is a setup cycle and an access cycle, and must complete without wait states.
  typedef struct {
    int unsigned setup;
    register_t   target;
  } read_t;

  read_t       reads           [$];
  int unsigned read_count;
  int unsigned read_mismatches;
  int unsigned last_cycle;  // the idle run, longer where the read-back needs it

  // STATUS of each slice is read early, in the last cycles of the initialization and just after it.
  function automatic void schedule_reads();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      register_t status;
      status.name = "STATUS";
      status.slice = slice;
      status.address = PORT_APB_ADDR_W'(slice * slice_stride + 'h014);
      status.expected = 32'h0;
      reads.push_back('{setup: 1 + 2 * slice, target: status});
      reads.push_back('{setup: INIT_CYCLES - 2 * slice, target: status});
      status.expected = 32'h1;
      reads.push_back('{setup: INIT_CYCLES + 2 + 2 * slice, target: status});
    end
    foreach (registers[i])
    reads.push_back('{setup: READBACK_START + 2 * i, target: registers[i]});
    last_cycle = INIT_CYCLES + IDLE_CYCLES;
    if (READBACK_START + 2 * registers.size() > last_cycle)
      last_cycle = READBACK_START + 2 * registers.size();
  endfunction

  // Drives the APB inputs for this cycle, right after the falling edge.
  function automatic void drive_apb(int unsigned cycle);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    foreach (reads[i])
    if (reads[i].setup == cycle || reads[i].setup + 1 == cycle) begin
      apb_psel = 1'b1;
      apb_penable = reads[i].setup + 1 == cycle;
      apb_paddr = reads[i].target.address;
    end
  endfunction

  function automatic void check_apb(int unsigned cycle);
    foreach (reads[i]) begin
      if (reads[i].setup + 1 != cycle) continue;
      read_count++;
      if (apb_pready !== 1'b1 || apb_pslverr !== 1'b0 || apb_prdata !== reads[i].target.expected) begin
        read_mismatches++;
        fail($sformatf(
             "read of %s of slice %0d (0x%04h) set up in cycle %0d: PREADY %b PSLVERR %b PRDATA 0x%08h, expected 1 0 0x%08h",
             reads[i].target.name,
             reads[i].target.slice,
             reads[i].target.address,
             reads[i].setup,
             apb_pready,
             apb_pslverr,
             apb_prdata,
             reads[i].target.expected
             ));
      end
    end
  endfunction

  // RESET AND RUN
  initial begin
    int unsigned reset_cycles;
    int unsigned bits_checked;
    int unsigned reset_samples;

    derive_controls();
    read_register_map();
    schedule_reads();

    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 8;
    rst_n = 1'b0;
    for (int unsigned reset_cycle = 1; reset_cycle <= reset_cycles; reset_cycle++) begin
      @(negedge clk);
      if (reset_cycle == reset_cycles) break;
      #1ns;
      check_reset(reset_cycle);
      reset_samples++;
    end
    rst_n = 1'b1;

    // Cycle 1 is the first with rst_n high. Inputs change at each falling edge and outputs are read 1 ns
    // later, when settled.
    for (int unsigned cycle = 1; cycle <= last_cycle; cycle++) begin
      if (cycle > 1) @(negedge clk);
      drive_apb(cycle);
      #1ns;
      check_known(cycle);
      if (cycle == 1) bits_checked = cycle_bits;
      check_idle(cycle);
      check_credits(cycle);
      check_apb(cycle);
    end

    compare_controls(bits_checked);
    count_credits("REQ", REQ_CREDITS);
    count_credits("RSP up", RSPU_CREDITS);
    count_credits("DAT up", DATU_CREDITS);
    if (read_count != reads.size())
      fail($sformatf("%0d of %0d register reads done", read_count, reads.size()));

    $display("xstart %s: %0d reset cycles, %0d sampled in reset", BUILD_NAME, reset_cycles,
             reset_samples);
    $display(
        "xstart %s: %0d control output bits in the ports, %0d checked a cycle over %0d cycles, %0d unknown",
        BUILD_NAME, control_bits, bits_checked, last_cycle, unknown_bits);
    $display(
        "xstart %s: per cluster, REQ credits expected in cycles %0d to %0d, RSP up %0d to %0d, DAT up %0d to %0d",
        BUILD_NAME, REQ_FIRST, REQ_FIRST + REQ_CREDITS - 1, UP_FIRST, UP_FIRST + RSPU_CREDITS - 1,
        UP_FIRST, UP_FIRST + DATU_CREDITS - 1);
    $display(
        "xstart %s: AWREADY and ARREADY expected high from cycle %0d, %0d register reads, %0d wrong",
        BUILD_NAME, READY_CYCLE, read_count, read_mismatches);
    if (errors == 0) $display("TEST xstart PASS");
    else begin
      $display("TEST xstart FAIL (%0d errors)", errors);
      $error("xstart failed");
    end
    $finish;
  end

endmodule
