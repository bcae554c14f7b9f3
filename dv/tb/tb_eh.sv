// Testbench top: the home node with its monitor, cluster, I/O and memory models, and a watchdog.
module tb_eh;
  import eh_pkg::*;
  import eh_tb_pkg::*;
  import eh_tb_cluster_pkg::*;
  import eh_tb_axi_pkg::*;
  import eh_tb_env_pkg::*;
  import eh_tb_test_pkg::*;

  `include "eh_tb_dut.svh"

  localparam int unsigned INIT_CYCLES = NUM_SETS / NUM_BANKS;  // filter initialization

  // CLOCK, 64 MHz
  initial clk = 1'b0;
  always #7.8125ns clk = ~clk;

  // MONITOR AND COVERAGE
  eh_tb_monitor #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_monitor (
      .*
  );

  eh_tb_cover #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_cover (
      .*
  );

  // MODEL BUSES
  eh_tb_ctl_if ctl (.clk(clk));
  eh_tb_link_if link[NUM_CLUSTERS] (.clk(clk));
  eh_tb_axi_if io_bus[NUM_IO_PORTS] (.clk(clk));
  eh_tb_axi_if mem_bus (.clk(clk));

  assign rst_n       = ctl.rst_n;
  assign apb_psel    = ctl.psel;
  assign apb_penable = ctl.penable;
  assign apb_pwrite  = ctl.pwrite;
  assign apb_pwdata  = ctl.pwdata;
  assign apb_pstrb   = ctl.pstrb;
  assign apb_pprot   = ctl.pprot;
  assign ctl.prdata  = apb_prdata;
  assign ctl.pready  = apb_pready;
  assign ctl.pslverr = apb_pslverr;
  assign ctl.irq_ce    = irq_ce;
  assign ctl.irq_ue    = irq_ue;
  assign ctl.irq_fence = irq_fence;

  if (NUM_SLICES > 1) begin : g_paddr_slice
    assign apb_paddr = {ctl.pslice, ctl.paddr};
  end else begin : g_paddr
    assign apb_paddr = ctl.paddr;
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    assign cl_req_valid[c] = link[c].req_valid;
    assign cl_req_opcode[c] = link[c].req_opcode;
    assign cl_req_txn_id[c] = link[c].req_txn_id;
    assign cl_req_addr[c] = link[c].req_addr;
    assign cl_req_allow_retry[c] = link[c].req_allow_retry;
    assign cl_req_atomic_op[c] = link[c].req_atomic_op;
    assign cl_req_atomic_size[c] = link[c].req_atomic_size;
    assign link[c].req_credit = cl_req_credit[c];
    assign link[c].snp_valid = cl_snp_valid[c];
    assign link[c].snp_opcode = cl_snp_opcode[c];
    assign link[c].snp_htid = cl_snp_htid[c];
    assign link[c].snp_line = cl_snp_line[c];
    assign link[c].snp_req_agent = cl_snp_req_agent[c];
    assign link[c].snp_req_txn = cl_snp_req_txn[c];
    assign cl_snp_credit[c] = link[c].snp_credit;
    assign cl_rspu_valid[c] = link[c].rspu_valid;
    assign cl_rspu_opcode[c] = link[c].rspu_opcode;
    assign cl_rspu_htid[c] = link[c].rspu_htid;
    assign cl_rspu_held[c] = link[c].rspu_held;
    assign cl_rspu_dirty[c] = link[c].rspu_dirty;
    assign cl_rspu_fwd[c] = link[c].rspu_fwd;
    assign cl_rspu_shared[c] = link[c].rspu_shared;
    assign link[c].rspu_credit = cl_rspu_credit[c];
    assign link[c].rspd_valid = cl_rspd_valid[c];
    assign link[c].rspd_opcode = cl_rspd_opcode[c];
    assign link[c].rspd_txn_id = cl_rspd_txn_id[c];
    assign link[c].rspd_htid = cl_rspd_htid[c];
    assign link[c].rspd_ack_count = cl_rspd_ack_count[c];
    assign link[c].rspd_state = cl_rspd_state[c];
    assign cl_rspd_credit[c] = link[c].rspd_credit;
    assign cl_datu_valid[c] = link[c].datu_valid;
    assign cl_datu_opcode[c] = link[c].datu_opcode;
    assign cl_datu_htid[c] = link[c].datu_htid;
    assign cl_datu_beat[c] = link[c].datu_beat;
    assign cl_datu_state[c] = link[c].datu_state;
    assign cl_datu_dirty[c] = link[c].datu_dirty;
    assign cl_datu_shared[c] = link[c].datu_shared;
    assign cl_datu_still_valid[c] = link[c].datu_still_valid;
    assign cl_datu_poison[c] = link[c].datu_poison;
    assign cl_datu_data[c] = link[c].datu_data;
    assign link[c].datu_credit = cl_datu_credit[c];
    assign link[c].datd_valid = cl_datd_valid[c];
    assign link[c].datd_opcode = cl_datd_opcode[c];
    assign link[c].datd_txn_id = cl_datd_txn_id[c];
    assign link[c].datd_htid = cl_datd_htid[c];
    assign link[c].datd_beat = cl_datd_beat[c];
    assign link[c].datd_state = cl_datd_state[c];
    assign link[c].datd_ack_count = cl_datd_ack_count[c];
    assign link[c].datd_err = cl_datd_err[c];
    assign link[c].datd_poison = cl_datd_poison[c];
    assign link[c].datd_data = cl_datd_data[c];
    assign cl_datd_credit[c] = link[c].datd_credit;

    initial tests.clusters[c] = new(c, link[c]);
  end

  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_io
    assign io_awid[p] = io_bus[p].awid[AXI_ID_W-1:0];
    assign io_awaddr[p] = io_bus[p].awaddr;
    assign io_awlen[p] = io_bus[p].awlen;
    assign io_awsize[p] = io_bus[p].awsize;
    assign io_awburst[p] = io_bus[p].awburst;
    assign io_awlock[p] = io_bus[p].awlock;
    assign io_awcache[p] = io_bus[p].awcache;
    assign io_awprot[p] = io_bus[p].awprot;
    assign io_awvalid[p] = io_bus[p].awvalid;
    assign io_bus[p].awready = io_awready[p];
    assign io_wdata[p] = io_bus[p].wdata;
    assign io_wstrb[p] = io_bus[p].wstrb;
    assign io_wlast[p] = io_bus[p].wlast;
    assign io_wvalid[p] = io_bus[p].wvalid;
    assign io_bus[p].wready = io_wready[p];
    assign io_bus[p].bid = {2'b0, io_bid[p]};
    assign io_bus[p].bresp = io_bresp[p];
    assign io_bus[p].bvalid = io_bvalid[p];
    assign io_bready[p] = io_bus[p].bready;
    assign io_arid[p] = io_bus[p].arid[AXI_ID_W-1:0];
    assign io_araddr[p] = io_bus[p].araddr;
    assign io_arlen[p] = io_bus[p].arlen;
    assign io_arsize[p] = io_bus[p].arsize;
    assign io_arburst[p] = io_bus[p].arburst;
    assign io_arlock[p] = io_bus[p].arlock;
    assign io_arcache[p] = io_bus[p].arcache;
    assign io_arprot[p] = io_bus[p].arprot;
    assign io_arvalid[p] = io_bus[p].arvalid;
    assign io_bus[p].arready = io_arready[p];
    assign io_bus[p].rid = {2'b0, io_rid[p]};
    assign io_bus[p].rdata = io_rdata[p];
    assign io_bus[p].rresp = io_rresp[p];
    assign io_bus[p].rlast = io_rlast[p];
    assign io_bus[p].rvalid = io_rvalid[p];
    assign io_rready[p] = io_bus[p].rready;

    initial tests.masters[p] = new(p, io_bus[p]);
  end

  assign mem_bus.awid = 6'(mem_awid);
  assign mem_bus.awaddr = mem_awaddr;
  assign mem_bus.awlen = mem_awlen;
  assign mem_bus.awsize = mem_awsize;
  assign mem_bus.awburst = mem_awburst;
  assign mem_bus.awlock = mem_awlock;
  assign mem_bus.awcache = mem_awcache;
  assign mem_bus.awprot = mem_awprot;
  assign mem_bus.awvalid = mem_awvalid;
  assign mem_awready = mem_bus.awready;
  assign mem_bus.wdata = mem_wdata;
  assign mem_bus.wstrb = mem_wstrb;
  assign mem_bus.wlast = mem_wlast;
  assign mem_bus.wuser = mem_wuser;
  assign mem_bus.wvalid = mem_wvalid;
  assign mem_wready = mem_bus.wready;
  assign mem_bid = PORT_MEM_ID_W'(mem_bus.bid);
  assign mem_bresp = mem_bus.bresp;
  assign mem_bvalid = mem_bus.bvalid;
  assign mem_bus.bready = mem_bready;
  assign mem_bus.arid = 6'(mem_arid);
  assign mem_bus.araddr = mem_araddr;
  assign mem_bus.arlen = mem_arlen;
  assign mem_bus.arsize = mem_arsize;
  assign mem_bus.arburst = mem_arburst;
  assign mem_bus.arlock = mem_arlock;
  assign mem_bus.arcache = mem_arcache;
  assign mem_bus.arprot = mem_arprot;
  assign mem_bus.arvalid = mem_arvalid;
  assign mem_arready = mem_bus.arready;
  assign mem_rid = PORT_MEM_ID_W'(mem_bus.rid);
  assign mem_rdata = mem_bus.rdata;
  assign mem_rresp = mem_bus.rresp;
  assign mem_rlast = mem_bus.rlast;
  assign mem_ruser = mem_bus.ruser;
  assign mem_rvalid = mem_bus.rvalid;
  assign mem_bus.rready = mem_rready;

  initial tests.memory = new(mem_bus);

  // MODELS RUN ON EVERY EDGE
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) reset_cycle = cycle;
    for (int c = 0; c < NUM_CLUSTERS; c++)
    if (!rst_n) tests.clusters[c].reset();
    else tests.clusters[c].tick();
    for (int p = 0; p < NUM_IO_PORTS; p++)
    if (!rst_n) tests.masters[p].reset();
    else tests.masters[p].tick();
    if (!rst_n) tests.memory.reset();
    else tests.memory.tick();
  end

  // NOTHING ACCEPTED BEFORE THE FILTER IS INITIALIZED
  int unsigned since_reset;
  int unsigned in_reset;
  logic        accepting;

  assign accepting = (|cl_req_credit) === 1'b1 || (|cl_rspu_credit) === 1'b1 ||
                     (|cl_datu_credit) === 1'b1 || (|io_awready) === 1'b1 || (|io_wready) === 1'b1 ||
                     (|io_arready) === 1'b1 || mem_arvalid === 1'b1 || mem_awvalid === 1'b1 ||
                     mem_wvalid === 1'b1;

  always @(posedge clk) begin
    // The first edge of a reset still shows the outputs of the cycle before it.
    if (!rst_n) begin
      since_reset   <= 0;
      in_reset      <= in_reset + 1;
      ctl.init_done <= 1'b0;
      if (accepting && in_reset > 0)
        fail("a credit, READY or memory VALID while reset is asserted");
    end else begin
      in_reset    <= 0;
      since_reset <= since_reset + 1;
      if (accepting && !ctl.init_done) begin
        ctl.init_done   <= 1'b1;
        ctl.init_cycles <= since_reset;
        if (since_reset < INIT_CYCLES)
          fail($sformatf(
               "a credit, READY or memory VALID %0d cycles after reset, before the filter is initialized",
               since_reset
               ));
      end
      if (!ctl.init_done && since_reset == INIT_CYCLES + 256)
        fail("no credit or READY within 256 cycles of the filter initialization");
    end
  end

  // TEST AND WATCHDOG
  import "DPI-C" function int eh_tb_sva_count();
  import "DPI-C" function void eh_tb_watch_errors();
  import "DPI-C" function int eh_tb_sim_errors();

  string       test_name;
  int unsigned max_cycles;
  int          assertions;  // -1 when the simulator stops on a failed assertion itself

  initial begin
    int monitor_errors;
    int sim_errors;
    ctl.rst_n   = 1'b0;
    ctl.psel    = 1'b0;
    ctl.penable = 1'b0;
    ctl.pwrite  = 1'b0;
    ctl.paddr   = '0;
    ctl.pslice  = 1'b0;
    ctl.pwdata  = '0;
    ctl.pstrb   = '0;
    ctl.pprot   = '0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    tests.num_clusters = NUM_CLUSTERS;
    tests.num_io       = NUM_IO_PORTS;
    tests.ctl          = ctl;
    assertions         = eh_tb_sva_count();
    eh_tb_watch_errors();
    #1ns;
    $display("test %s on %0d clusters and %0d I/O ports", test_name, NUM_CLUSTERS, NUM_IO_PORTS);
    tests.run(test_name);
    tests.summary();
    monitor_errors = u_monitor.end_of_test();

    // Assertions of the last edges report in later time steps, so let two more edges pass.
    repeat (2) @(posedge clk);
    #1ns;
    sim_errors = eh_tb_sim_errors();
`ifndef EH_GATE_LEVEL
    if (assertions == 0) fail("no bound assertion found");
`endif
    if (sim_errors < 0) fail("the simulator reports no errors to the testbench");
    if (errors == 0 && monitor_errors == 0 && sim_errors <= 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display(
          "TEST %s FAIL (%0d testbench errors, %0d monitor errors, %0d errors reported by the simulator)",
          test_name, errors, monitor_errors, sim_errors);
      $error("test %s failed", test_name);
    end
    $finish;
  end

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, max_cycles));
      tests.report_open();
      $display("TEST %s FAIL (watchdog)", test_name);
      $finish;
    end
  end

endmodule
