// Passive monitor that hands every message crossing the home node's ports to the reference model.
module eh_tb_monitor
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2,
    localparam int unsigned HTID_W = TRK_W + $clog2(NUM_SLICES),
    localparam int unsigned PORT_MEM_ID_W = MEM_ID_W + $clog2(NUM_SLICES),
    localparam int unsigned PORT_APB_ADDR_W = APB_ADDR_W + $clog2(NUM_SLICES)
) (
    input logic clk,
    input logic rst_n,

    // CLUSTER REQ
    input logic [NUM_CLUSTERS-1:0]             cl_req_valid,
    input logic [NUM_CLUSTERS-1:0][       2:0] cl_req_opcode,
    input logic [NUM_CLUSTERS-1:0][ TXN_W-1:0] cl_req_txn_id,
    input logic [NUM_CLUSTERS-1:0][ADDR_W-1:0] cl_req_addr,
    input logic [NUM_CLUSTERS-1:0]             cl_req_allow_retry,
    input logic [NUM_CLUSTERS-1:0][       2:0] cl_req_atomic_op,
    input logic [NUM_CLUSTERS-1:0]             cl_req_atomic_size,
    input logic [NUM_CLUSTERS-1:0]             cl_req_credit,

    // CLUSTER SNP
    input logic [NUM_CLUSTERS-1:0]                  cl_snp_valid,
    input logic [NUM_CLUSTERS-1:0][            2:0] cl_snp_opcode,
    input logic [NUM_CLUSTERS-1:0][      HTID_W-1:0] cl_snp_htid,
    input logic [NUM_CLUSTERS-1:0][LINE_ADDR_W-1:0] cl_snp_line,
    input logic [NUM_CLUSTERS-1:0][    AGENT_W-1:0] cl_snp_req_agent,
    input logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_snp_req_txn,
    input logic [NUM_CLUSTERS-1:0]                  cl_snp_credit,

    // CLUSTER RSP UP
    input logic [NUM_CLUSTERS-1:0]            cl_rspu_valid,
    input logic [NUM_CLUSTERS-1:0][      1:0] cl_rspu_opcode,
    input logic [NUM_CLUSTERS-1:0][HTID_W-1:0] cl_rspu_htid,
    input logic [NUM_CLUSTERS-1:0]            cl_rspu_held,
    input logic [NUM_CLUSTERS-1:0]            cl_rspu_dirty,
    input logic [NUM_CLUSTERS-1:0]            cl_rspu_fwd,
    input logic [NUM_CLUSTERS-1:0]            cl_rspu_shared,
    input logic [NUM_CLUSTERS-1:0]            cl_rspu_credit,

    // CLUSTER RSP DOWN
    input logic [NUM_CLUSTERS-1:0]                cl_rspd_valid,
    input logic [NUM_CLUSTERS-1:0][          2:0] cl_rspd_opcode,
    input logic [NUM_CLUSTERS-1:0][    TXN_W-1:0] cl_rspd_txn_id,
    input logic [NUM_CLUSTERS-1:0][    HTID_W-1:0] cl_rspd_htid,
    input logic [NUM_CLUSTERS-1:0][ACK_CNT_W-1:0] cl_rspd_ack_count,
    input logic [NUM_CLUSTERS-1:0][          1:0] cl_rspd_state,
    input logic [NUM_CLUSTERS-1:0]                cl_rspd_credit,

    // CLUSTER DAT UP
    input logic [NUM_CLUSTERS-1:0]             cl_datu_valid,
    input logic [NUM_CLUSTERS-1:0][       1:0] cl_datu_opcode,
    input logic [NUM_CLUSTERS-1:0][ HTID_W-1:0] cl_datu_htid,
    input logic [NUM_CLUSTERS-1:0][BEAT_W-1:0] cl_datu_beat,
    input logic [NUM_CLUSTERS-1:0][       1:0] cl_datu_state,
    input logic [NUM_CLUSTERS-1:0]             cl_datu_dirty,
    input logic [NUM_CLUSTERS-1:0]             cl_datu_shared,
    input logic [NUM_CLUSTERS-1:0]             cl_datu_still_valid,
    input logic [NUM_CLUSTERS-1:0]             cl_datu_poison,
    input logic [NUM_CLUSTERS-1:0][DATA_W-1:0] cl_datu_data,
    input logic [NUM_CLUSTERS-1:0]             cl_datu_credit,

    // CLUSTER DAT DOWN
    input logic [NUM_CLUSTERS-1:0]                cl_datd_valid,
    input logic [NUM_CLUSTERS-1:0]                cl_datd_opcode,
    input logic [NUM_CLUSTERS-1:0][    TXN_W-1:0] cl_datd_txn_id,
    input logic [NUM_CLUSTERS-1:0][    HTID_W-1:0] cl_datd_htid,
    input logic [NUM_CLUSTERS-1:0][   BEAT_W-1:0] cl_datd_beat,
    input logic [NUM_CLUSTERS-1:0][          1:0] cl_datd_state,
    input logic [NUM_CLUSTERS-1:0][ACK_CNT_W-1:0] cl_datd_ack_count,
    input logic [NUM_CLUSTERS-1:0]                cl_datd_err,
    input logic [NUM_CLUSTERS-1:0]                cl_datd_poison,
    input logic [NUM_CLUSTERS-1:0][   DATA_W-1:0] cl_datd_data,
    input logic [NUM_CLUSTERS-1:0]                cl_datd_credit,

    // I/O PORTS, AXI4 SLAVES
    input logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_awid,
    input logic [NUM_IO_PORTS-1:0][  ADDR_W-1:0] io_awaddr,
    input logic [NUM_IO_PORTS-1:0][         7:0] io_awlen,
    input logic [NUM_IO_PORTS-1:0][         2:0] io_awsize,
    input logic [NUM_IO_PORTS-1:0][         1:0] io_awburst,
    input logic [NUM_IO_PORTS-1:0]               io_awlock,
    input logic [NUM_IO_PORTS-1:0][         3:0] io_awcache,
    input logic [NUM_IO_PORTS-1:0][         2:0] io_awprot,
    input logic [NUM_IO_PORTS-1:0]               io_awvalid,
    input logic [NUM_IO_PORTS-1:0]               io_awready,
    input logic [NUM_IO_PORTS-1:0][  DATA_W-1:0] io_wdata,
    input logic [NUM_IO_PORTS-1:0][  STRB_W-1:0] io_wstrb,
    input logic [NUM_IO_PORTS-1:0]               io_wlast,
    input logic [NUM_IO_PORTS-1:0]               io_wvalid,
    input logic [NUM_IO_PORTS-1:0]               io_wready,
    input logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_bid,
    input logic [NUM_IO_PORTS-1:0][         1:0] io_bresp,
    input logic [NUM_IO_PORTS-1:0]               io_bvalid,
    input logic [NUM_IO_PORTS-1:0]               io_bready,
    input logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_arid,
    input logic [NUM_IO_PORTS-1:0][  ADDR_W-1:0] io_araddr,
    input logic [NUM_IO_PORTS-1:0][         7:0] io_arlen,
    input logic [NUM_IO_PORTS-1:0][         2:0] io_arsize,
    input logic [NUM_IO_PORTS-1:0][         1:0] io_arburst,
    input logic [NUM_IO_PORTS-1:0]               io_arlock,
    input logic [NUM_IO_PORTS-1:0][         3:0] io_arcache,
    input logic [NUM_IO_PORTS-1:0][         2:0] io_arprot,
    input logic [NUM_IO_PORTS-1:0]               io_arvalid,
    input logic [NUM_IO_PORTS-1:0]               io_arready,
    input logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_rid,
    input logic [NUM_IO_PORTS-1:0][  DATA_W-1:0] io_rdata,
    input logic [NUM_IO_PORTS-1:0][         1:0] io_rresp,
    input logic [NUM_IO_PORTS-1:0]               io_rlast,
    input logic [NUM_IO_PORTS-1:0]               io_rvalid,
    input logic [NUM_IO_PORTS-1:0]               io_rready,

    // MEMORY PORT, AXI4 MASTER
    input logic [PORT_MEM_ID_W-1:0] mem_awid,
    input logic [  ADDR_W-1:0] mem_awaddr,
    input logic [         7:0] mem_awlen,
    input logic [         2:0] mem_awsize,
    input logic [         1:0] mem_awburst,
    input logic                mem_awlock,
    input logic [         3:0] mem_awcache,
    input logic [         2:0] mem_awprot,
    input logic                mem_awvalid,
    input logic                mem_awready,
    input logic [  DATA_W-1:0] mem_wdata,
    input logic [  STRB_W-1:0] mem_wstrb,
    input logic                mem_wlast,
    input logic                mem_wuser,
    input logic                mem_wvalid,
    input logic                mem_wready,
    input logic [PORT_MEM_ID_W-1:0] mem_bid,
    input logic [         1:0] mem_bresp,
    input logic                mem_bvalid,
    input logic                mem_bready,
    input logic [PORT_MEM_ID_W-1:0] mem_arid,
    input logic [  ADDR_W-1:0] mem_araddr,
    input logic [         7:0] mem_arlen,
    input logic [         2:0] mem_arsize,
    input logic [         1:0] mem_arburst,
    input logic                mem_arlock,
    input logic [         3:0] mem_arcache,
    input logic [         2:0] mem_arprot,
    input logic                mem_arvalid,
    input logic                mem_arready,
    input logic [PORT_MEM_ID_W-1:0] mem_rid,
    input logic [  DATA_W-1:0] mem_rdata,
    input logic [         1:0] mem_rresp,
    input logic                mem_rlast,
    input logic                mem_ruser,
    input logic                mem_rvalid,
    input logic                mem_rready,

    // APB4 REGISTERS
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [PORT_APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic [           2:0] apb_pprot,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,

    // INTERRUPTS
    input logic irq_ce,
    input logic irq_ue,
    input logic irq_fence
);

  // The monitor takes every port of the home node. Of the credits it uses REQ alone, and it has no use for
  // APB or interrupts.
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // MODEL CALLS
  // ---------------------------------------------------------------------------
  import "DPI-C" function void eh_ref_init(
    input int num_clusters,
    input int num_io_ports
  );
  import "DPI-C" function void eh_ref_set_slices(input int num_slices);
  import "DPI-C" function void eh_ref_reset();
  import "DPI-C" function void eh_ref_cycle(input int cycle);
  import "DPI-C" function int eh_ref_end();
  import "DPI-C" function int eh_ref_pending_errors();
  import "DPI-C" function string eh_ref_next_error();
  import "DPI-C" function void eh_ref_set_verbose(input int level);

  import "DPI-C" function int eh_ref_req(
    input int cluster,
    input int opcode,
    input int txn_id,
    input int unsigned addr,
    input int allow_retry,
    input int atomic_op,
    input int atomic_size
  );
  import "DPI-C" function int eh_ref_snp(
    input int cluster,
    input int opcode,
    input int htid,
    input int unsigned line,
    input int req_agent,
    input int req_txn
  );
  import "DPI-C" function int eh_ref_rsp_up(
    input int cluster,
    input int opcode,
    input int htid,
    input int held,
    input int dirty,
    input int fwd,
    input int shared
  );
  import "DPI-C" function int eh_ref_rsp_dn(
    input int cluster,
    input int opcode,
    input int txn_id,
    input int htid,
    input int ack_count,
    input int state
  );
  import "DPI-C" function int eh_ref_dat_up(
    input int cluster,
    input int opcode,
    input int htid,
    input int beat,
    input int state,
    input int dirty,
    input int shared,
    input int still_valid,
    input int poison,
    input bit [DATA_W-1:0] data
  );
  import "DPI-C" function int eh_ref_dat_dn(
    input int cluster,
    input int opcode,
    input int txn_id,
    input int htid,
    input int beat,
    input int state,
    input int ack_count,
    input int err,
    input int poison,
    input bit [DATA_W-1:0] data
  );

  import "DPI-C" function int eh_ref_mem_ar(
    input int id,
    input int unsigned addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int eh_ref_mem_r(
    input int id,
    input bit [DATA_W-1:0] data,
    input int resp,
    input int last,
    input int user
  );
  import "DPI-C" function int eh_ref_mem_aw(
    input int id,
    input int unsigned addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int eh_ref_mem_w(
    input bit [DATA_W-1:0] data,
    input int strb,
    input int last,
    input int user
  );
  import "DPI-C" function int eh_ref_mem_b(
    input int id,
    input int resp
  );

  import "DPI-C" function int eh_ref_io_aw(
    input int port,
    input int id,
    input int unsigned addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int eh_ref_io_w(
    input int port,
    input bit [DATA_W-1:0] data,
    input int strb,
    input int last
  );
  import "DPI-C" function int eh_ref_io_b(
    input int port,
    input int id,
    input int resp
  );
  import "DPI-C" function int eh_ref_io_ar(
    input int port,
    input int id,
    input int unsigned addr,
    input int len,
    input int size,
    input int burst
  );
  import "DPI-C" function int eh_ref_io_r(
    input int port,
    input int id,
    input bit [DATA_W-1:0] data,
    input int resp,
    input int last
  );

  // ---------------------------------------------------------------------------
  // SETUP
  // ---------------------------------------------------------------------------
  int cycle;
  bit ended;
  int verbose;

  initial begin
    ended   = 1'b0;
    cycle   = 0;
    if (!$value$plusargs("eh_ref_verbose=%d", verbose)) verbose = 0;
    eh_ref_init(NUM_CLUSTERS, NUM_IO_PORTS);
    eh_ref_set_slices(NUM_SLICES);
    eh_ref_set_verbose(verbose);
  end

  // REQ CREDITS
  // The home discards a REQ flit sent while its cluster holds no REQ credit, so such a flit is kept from the
  // model. The count is capped at the 4 credits a cluster may hold. After a re-admission it can run above
  // the cluster's own count for a few cycles, which can only let a flit through, never hold one back.
  int unsigned req_held[NUM_CLUSTERS];
  int unsigned req_uncredited[NUM_CLUSTERS];

  function automatic bit req_credited(int c);
    bit credited = cl_req_valid[c] === 1'b1 && req_held[c] > 0;
    if (cl_req_valid[c] === 1'b1 && !credited) req_uncredited[c]++;
    if (credited) req_held[c]--;
    if (cl_req_credit[c] === 1'b1 && req_held[c] < REQ_CREDITS) req_held[c]++;
    return credited;
  endfunction

  // Errors are raised here rather than in C so that the simulator counts them and fails the run.
  function automatic void report_errors();
    while (eh_ref_pending_errors() > 0) $error("eh_ref: %s", eh_ref_next_error());
  endfunction

  function automatic int end_of_test();
    int errors;
    if (ended) return eh_ref_end();
    ended  = 1'b1;
    errors = eh_ref_end();
    report_errors();
    $display("eh_tb_monitor: %0d reference model errors in %0d cycles", errors, cycle);
    foreach (req_uncredited[c])
      if (req_uncredited[c] > 0)
        $display("eh_tb_monitor: cluster %0d sent %0d REQ flits without a credit, kept from the model", c,
                 req_uncredited[c]);
    return errors;
  endfunction

  final begin
    if (!ended) begin
      $display("eh_tb_monitor: end_of_test() was not called, checking at the end of simulation");
      void'(end_of_test());
    end
  end

  // ---------------------------------------------------------------------------
  // DECODE, INPUTS BEFORE OUTPUTS
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!ended) begin
      if (rst_n !== 1'b1) begin
        eh_ref_reset();
        req_held = '{default: 0};
      end else begin
        eh_ref_cycle(cycle);

        // cluster answers, then requests, because a cluster may reuse a txn_id in the cycle it completes
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (cl_rspu_valid[c] === 1'b1) begin
            void'(eh_ref_rsp_up(
                c,
                int'(cl_rspu_opcode[c]),
                int'(cl_rspu_htid[c]),
                int'(cl_rspu_held[c]),
                int'(cl_rspu_dirty[c]),
                int'(cl_rspu_fwd[c]),
                int'(cl_rspu_shared[c])
            ));
          end
          if (cl_datu_valid[c] === 1'b1) begin
            void'(eh_ref_dat_up(
                c,
                int'(cl_datu_opcode[c]),
                int'(cl_datu_htid[c]),
                int'(cl_datu_beat[c]),
                int'(cl_datu_state[c]),
                int'(cl_datu_dirty[c]),
                int'(cl_datu_shared[c]),
                int'(cl_datu_still_valid[c]),
                int'(cl_datu_poison[c]),
                cl_datu_data[c]
            ));
          end
          if (req_credited(c)) begin
            void'(eh_ref_req(
                c,
                int'(cl_req_opcode[c]),
                int'(cl_req_txn_id[c]),
                cl_req_addr[c],
                int'(cl_req_allow_retry[c]),
                int'(cl_req_atomic_op[c]),
                int'(cl_req_atomic_size[c])
            ));
          end
        end

        // memory answers
        if (mem_rvalid === 1'b1 && mem_rready === 1'b1) begin
          void'(eh_ref_mem_r(int'(mem_rid), mem_rdata, int'(mem_rresp), int'(mem_rlast),
                             int'(mem_ruser)));
        end
        if (mem_bvalid === 1'b1 && mem_bready === 1'b1) begin
          void'(eh_ref_mem_b(int'(mem_bid), int'(mem_bresp)));
        end

        // I/O requests
        for (int p = 0; p < NUM_IO_PORTS; p++) begin
          if (io_awvalid[p] === 1'b1 && io_awready[p] === 1'b1) begin
            void'(eh_ref_io_aw(
                p,
                int'(io_awid[p]),
                io_awaddr[p],
                int'(io_awlen[p]),
                int'(io_awsize[p]),
                int'(io_awburst[p])
            ));
          end
          if (io_wvalid[p] === 1'b1 && io_wready[p] === 1'b1) begin
            void'(eh_ref_io_w(p, io_wdata[p], int'(io_wstrb[p]), int'(io_wlast[p])));
          end
          if (io_arvalid[p] === 1'b1 && io_arready[p] === 1'b1) begin
            void'(eh_ref_io_ar(
                p,
                int'(io_arid[p]),
                io_araddr[p],
                int'(io_arlen[p]),
                int'(io_arsize[p]),
                int'(io_arburst[p])
            ));
          end
        end

        // home to clusters
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (cl_snp_valid[c] === 1'b1) begin
            void'(eh_ref_snp(
                c,
                int'(cl_snp_opcode[c]),
                int'(cl_snp_htid[c]),
                32'(cl_snp_line[c]),
                int'(cl_snp_req_agent[c]),
                int'(cl_snp_req_txn[c])
            ));
          end
          if (cl_rspd_valid[c] === 1'b1) begin
            void'(eh_ref_rsp_dn(
                c,
                int'(cl_rspd_opcode[c]),
                int'(cl_rspd_txn_id[c]),
                int'(cl_rspd_htid[c]),
                int'(cl_rspd_ack_count[c]),
                int'(cl_rspd_state[c])
            ));
          end
          if (cl_datd_valid[c] === 1'b1) begin
            void'(eh_ref_dat_dn(
                c,
                int'(cl_datd_opcode[c]),
                int'(cl_datd_txn_id[c]),
                int'(cl_datd_htid[c]),
                int'(cl_datd_beat[c]),
                int'(cl_datd_state[c]),
                int'(cl_datd_ack_count[c]),
                int'(cl_datd_err[c]),
                int'(cl_datd_poison[c]),
                cl_datd_data[c]
            ));
          end
        end

        // home to memory
        if (mem_arvalid === 1'b1 && mem_arready === 1'b1) begin
          void'(eh_ref_mem_ar(int'(mem_arid), mem_araddr, int'(mem_arlen), int'(mem_arsize),
                              int'(mem_arburst)));
        end
        if (mem_awvalid === 1'b1 && mem_awready === 1'b1) begin
          void'(eh_ref_mem_aw(int'(mem_awid), mem_awaddr, int'(mem_awlen), int'(mem_awsize),
                              int'(mem_awburst)));
        end
        if (mem_wvalid === 1'b1 && mem_wready === 1'b1) begin
          void'(eh_ref_mem_w(mem_wdata, int'(mem_wstrb), int'(mem_wlast), int'(mem_wuser)));
        end

        // home to I/O masters
        for (int p = 0; p < NUM_IO_PORTS; p++) begin
          if (io_rvalid[p] === 1'b1 && io_rready[p] === 1'b1) begin
            void'(
                eh_ref_io_r(p, int'(io_rid[p]), io_rdata[p], int'(io_rresp[p]), int'(io_rlast[p])));
          end
          if (io_bvalid[p] === 1'b1 && io_bready[p] === 1'b1) begin
            void'(eh_ref_io_b(p, int'(io_bid[p]), int'(io_bresp[p])));
          end
        end

        report_errors();
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
