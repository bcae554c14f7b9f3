// Coherent home node: cluster links, I/O ports, memory port and registers around the shared units.
module eh_home_node
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2,
    parameter int unsigned SLICE        = 0,  // slice index, 0 in the one-slice builds
    parameter int unsigned SCRUB_PERIOD_RESET = 36
) (
    input logic clk,
    input logic rst_n,

    // CLUSTER REQ
    input  logic [NUM_CLUSTERS-1:0]                  cl_req_valid,
    input  logic [NUM_CLUSTERS-1:0][   REQ_OP_W-1:0] cl_req_opcode,
    input  logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_req_txn_id,
    input  logic [NUM_CLUSTERS-1:0][     ADDR_W-1:0] cl_req_addr,
    input  logic [NUM_CLUSTERS-1:0]                  cl_req_allow_retry,
    input  logic [NUM_CLUSTERS-1:0][ATOMIC_OP_W-1:0] cl_req_atomic_op,
    input  logic [NUM_CLUSTERS-1:0]                  cl_req_atomic_size,
    output logic [NUM_CLUSTERS-1:0]                  cl_req_credit,

    // CLUSTER SNP
    output logic [NUM_CLUSTERS-1:0]                  cl_snp_valid,
    output logic [NUM_CLUSTERS-1:0][   SNP_OP_W-1:0] cl_snp_opcode,
    output logic [NUM_CLUSTERS-1:0][      TRK_W-1:0] cl_snp_htid,
    output logic [NUM_CLUSTERS-1:0][LINE_ADDR_W-1:0] cl_snp_line,
    output logic [NUM_CLUSTERS-1:0][    AGENT_W-1:0] cl_snp_req_agent,
    output logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_snp_req_txn,
    input  logic [NUM_CLUSTERS-1:0]                  cl_snp_credit,

    // CLUSTER RSP UP
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_valid,
    input  logic [NUM_CLUSTERS-1:0][RSP_UP_OP_W-1:0] cl_rspu_opcode,
    input  logic [NUM_CLUSTERS-1:0][      TRK_W-1:0] cl_rspu_htid,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_held,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_dirty,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_fwd,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_shared,
    output logic [NUM_CLUSTERS-1:0]                  cl_rspu_credit,

    // CLUSTER RSP DOWN
    output logic [NUM_CLUSTERS-1:0]                  cl_rspd_valid,
    output logic [NUM_CLUSTERS-1:0][RSP_DN_OP_W-1:0] cl_rspd_opcode,
    output logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_rspd_txn_id,
    output logic [NUM_CLUSTERS-1:0][      TRK_W-1:0] cl_rspd_htid,
    output logic [NUM_CLUSTERS-1:0][  ACK_CNT_W-1:0] cl_rspd_ack_count,
    output logic [NUM_CLUSTERS-1:0][    STATE_W-1:0] cl_rspd_state,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspd_credit,

    // CLUSTER DAT UP
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_valid,
    input  logic [NUM_CLUSTERS-1:0][DAT_UP_OP_W-1:0] cl_datu_opcode,
    input  logic [NUM_CLUSTERS-1:0][      TRK_W-1:0] cl_datu_htid,
    input  logic [NUM_CLUSTERS-1:0][     BEAT_W-1:0] cl_datu_beat,
    input  logic [NUM_CLUSTERS-1:0][    STATE_W-1:0] cl_datu_state,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_dirty,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_shared,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_still_valid,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_poison,
    input  logic [NUM_CLUSTERS-1:0][     DATA_W-1:0] cl_datu_data,
    output logic [NUM_CLUSTERS-1:0]                  cl_datu_credit,

    // CLUSTER DAT DOWN
    output logic [NUM_CLUSTERS-1:0]                cl_datd_valid,
    output logic [NUM_CLUSTERS-1:0]                cl_datd_opcode,
    output logic [NUM_CLUSTERS-1:0][    TXN_W-1:0] cl_datd_txn_id,
    output logic [NUM_CLUSTERS-1:0][    TRK_W-1:0] cl_datd_htid,
    output logic [NUM_CLUSTERS-1:0][   BEAT_W-1:0] cl_datd_beat,
    output logic [NUM_CLUSTERS-1:0][  STATE_W-1:0] cl_datd_state,
    output logic [NUM_CLUSTERS-1:0][ACK_CNT_W-1:0] cl_datd_ack_count,
    output logic [NUM_CLUSTERS-1:0]                cl_datd_err,
    output logic [NUM_CLUSTERS-1:0]                cl_datd_poison,
    output logic [NUM_CLUSTERS-1:0][   DATA_W-1:0] cl_datd_data,
    input  logic [NUM_CLUSTERS-1:0]                cl_datd_credit,

    // I/O PORTS, AXI4 SLAVES
    input  logic [NUM_IO_PORTS-1:0][ AXI_ID_W-1:0] io_awid,
    input  logic [NUM_IO_PORTS-1:0][   ADDR_W-1:0] io_awaddr,
    input  logic [NUM_IO_PORTS-1:0][  AXLEN_W-1:0] io_awlen,
    input  logic [NUM_IO_PORTS-1:0][ AXSIZE_W-1:0] io_awsize,
    input  logic [NUM_IO_PORTS-1:0][AXBURST_W-1:0] io_awburst,
    input  logic [NUM_IO_PORTS-1:0]                io_awlock,
    input  logic [NUM_IO_PORTS-1:0][AXCACHE_W-1:0] io_awcache,
    input  logic [NUM_IO_PORTS-1:0][ AXPROT_W-1:0] io_awprot,
    input  logic [NUM_IO_PORTS-1:0]                io_awvalid,
    output logic [NUM_IO_PORTS-1:0]                io_awready,
    input  logic [NUM_IO_PORTS-1:0][   DATA_W-1:0] io_wdata,
    input  logic [NUM_IO_PORTS-1:0][   STRB_W-1:0] io_wstrb,
    input  logic [NUM_IO_PORTS-1:0]                io_wlast,
    input  logic [NUM_IO_PORTS-1:0]                io_wvalid,
    output logic [NUM_IO_PORTS-1:0]                io_wready,
    output logic [NUM_IO_PORTS-1:0][ AXI_ID_W-1:0] io_bid,
    output logic [NUM_IO_PORTS-1:0][  XRESP_W-1:0] io_bresp,
    output logic [NUM_IO_PORTS-1:0]                io_bvalid,
    input  logic [NUM_IO_PORTS-1:0]                io_bready,
    input  logic [NUM_IO_PORTS-1:0][ AXI_ID_W-1:0] io_arid,
    input  logic [NUM_IO_PORTS-1:0][   ADDR_W-1:0] io_araddr,
    input  logic [NUM_IO_PORTS-1:0][  AXLEN_W-1:0] io_arlen,
    input  logic [NUM_IO_PORTS-1:0][ AXSIZE_W-1:0] io_arsize,
    input  logic [NUM_IO_PORTS-1:0][AXBURST_W-1:0] io_arburst,
    input  logic [NUM_IO_PORTS-1:0]                io_arlock,
    input  logic [NUM_IO_PORTS-1:0][AXCACHE_W-1:0] io_arcache,
    input  logic [NUM_IO_PORTS-1:0][ AXPROT_W-1:0] io_arprot,
    input  logic [NUM_IO_PORTS-1:0]                io_arvalid,
    output logic [NUM_IO_PORTS-1:0]                io_arready,
    output logic [NUM_IO_PORTS-1:0][ AXI_ID_W-1:0] io_rid,
    output logic [NUM_IO_PORTS-1:0][   DATA_W-1:0] io_rdata,
    output logic [NUM_IO_PORTS-1:0][  XRESP_W-1:0] io_rresp,
    output logic [NUM_IO_PORTS-1:0]                io_rlast,
    output logic [NUM_IO_PORTS-1:0]                io_rvalid,
    input  logic [NUM_IO_PORTS-1:0]                io_rready,

    // MEMORY PORT, AXI4 MASTER
    output logic [ MEM_ID_W-1:0] mem_awid,
    output logic [   ADDR_W-1:0] mem_awaddr,
    output logic [  AXLEN_W-1:0] mem_awlen,
    output logic [ AXSIZE_W-1:0] mem_awsize,
    output logic [AXBURST_W-1:0] mem_awburst,
    output logic                 mem_awlock,
    output logic [AXCACHE_W-1:0] mem_awcache,
    output logic [ AXPROT_W-1:0] mem_awprot,
    output logic                 mem_awvalid,
    input  logic                 mem_awready,
    output logic [   DATA_W-1:0] mem_wdata,
    output logic [   STRB_W-1:0] mem_wstrb,
    output logic                 mem_wlast,
    output logic                 mem_wuser,
    output logic                 mem_wvalid,
    input  logic                 mem_wready,
    input  logic [ MEM_ID_W-1:0] mem_bid,
    input  logic [  XRESP_W-1:0] mem_bresp,
    input  logic                 mem_bvalid,
    output logic                 mem_bready,
    output logic [ MEM_ID_W-1:0] mem_arid,
    output logic [   ADDR_W-1:0] mem_araddr,
    output logic [  AXLEN_W-1:0] mem_arlen,
    output logic [ AXSIZE_W-1:0] mem_arsize,
    output logic [AXBURST_W-1:0] mem_arburst,
    output logic                 mem_arlock,
    output logic [AXCACHE_W-1:0] mem_arcache,
    output logic [ AXPROT_W-1:0] mem_arprot,
    output logic                 mem_arvalid,
    input  logic                 mem_arready,
    input  logic [ MEM_ID_W-1:0] mem_rid,
    input  logic [   DATA_W-1:0] mem_rdata,
    input  logic [  XRESP_W-1:0] mem_rresp,
    input  logic                 mem_rlast,
    input  logic                 mem_ruser,
    input  logic                 mem_rvalid,
    output logic                 mem_rready,

    // APB4 REGISTERS
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_STRB_W-1:0] apb_pstrb,
    input  logic [APB_PROT_W-1:0] apb_pprot,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pready,
    output logic                  apb_pslverr,

    // INTERRUPTS
    output logic irq_ce,
    output logic irq_ue,
    output logic irq_fence,

    // OTHER SLICE
    output logic init_done,  // filter initialization has ended
    output logic [NUM_CLUSTERS-1:0] cl_fenced,  // cluster isolated by this slice
    input logic [NUM_CLUSTERS-1:0] peer_fenced,  // cluster isolated by the other slice
    output logic [NUM_CLUSTERS-1:0] readmit_armed,  // READMIT taken, waiting for the other slice
    input logic [NUM_CLUSTERS-1:0] peer_readmit_armed
);

  // ---------------------------------------------------------------------------
  // LINK FLITS
  // ---------------------------------------------------------------------------
  req_flit_t    [NUM_CLUSTERS-1:0] req_flit;
  snp_flit_t    [NUM_CLUSTERS-1:0] snp_flit;
  rsp_up_flit_t [NUM_CLUSTERS-1:0] rspu_flit;
  rsp_dn_flit_t [NUM_CLUSTERS-1:0] rspd_flit;
  dat_up_flit_t [NUM_CLUSTERS-1:0] datu_flit;
  dat_dn_flit_t [NUM_CLUSTERS-1:0] datd_flit;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_link
    assign req_flit[c].opcode       = req_op_e'(cl_req_opcode[c]);
    assign req_flit[c].txn_id       = cl_req_txn_id[c];
    assign req_flit[c].addr         = cl_req_addr[c];
    assign req_flit[c].allow_retry  = cl_req_allow_retry[c];
    assign req_flit[c].atomic_op    = atomic_op_e'(cl_req_atomic_op[c]);
    assign req_flit[c].atomic_size  = cl_req_atomic_size[c];

    assign cl_snp_opcode[c]         = snp_flit[c].opcode;
    assign cl_snp_htid[c]           = snp_flit[c].htid;
    assign cl_snp_line[c]           = snp_flit[c].line;
    assign cl_snp_req_agent[c]      = snp_flit[c].req_agent;
    assign cl_snp_req_txn[c]        = snp_flit[c].req_txn;

    assign rspu_flit[c].opcode      = rsp_up_op_e'(cl_rspu_opcode[c]);
    assign rspu_flit[c].htid        = cl_rspu_htid[c];
    assign rspu_flit[c].held        = cl_rspu_held[c];
    assign rspu_flit[c].dirty       = cl_rspu_dirty[c];
    assign rspu_flit[c].fwd         = cl_rspu_fwd[c];
    assign rspu_flit[c].shared      = cl_rspu_shared[c];

    assign cl_rspd_opcode[c]        = rspd_flit[c].opcode;
    assign cl_rspd_txn_id[c]        = rspd_flit[c].txn_id;
    assign cl_rspd_htid[c]          = rspd_flit[c].htid;
    assign cl_rspd_ack_count[c]     = rspd_flit[c].ack_count;
    assign cl_rspd_state[c]         = rspd_flit[c].state;

    assign datu_flit[c].opcode      = dat_up_op_e'(cl_datu_opcode[c]);
    assign datu_flit[c].htid        = cl_datu_htid[c];
    assign datu_flit[c].beat        = cl_datu_beat[c];
    assign datu_flit[c].state       = cache_state_e'(cl_datu_state[c]);
    assign datu_flit[c].dirty       = cl_datu_dirty[c];
    assign datu_flit[c].shared      = cl_datu_shared[c];
    assign datu_flit[c].still_valid = cl_datu_still_valid[c];
    assign datu_flit[c].poison      = cl_datu_poison[c];
    assign datu_flit[c].data        = cl_datu_data[c];

    assign cl_datd_opcode[c]        = datd_flit[c].opcode;
    assign cl_datd_txn_id[c]        = datd_flit[c].txn_id;
    assign cl_datd_htid[c]          = datd_flit[c].htid;
    assign cl_datd_beat[c]          = datd_flit[c].beat;
    assign cl_datd_state[c]         = datd_flit[c].state;
    assign cl_datd_ack_count[c]     = datd_flit[c].ack_count;
    assign cl_datd_err[c]           = datd_flit[c].err;
    assign cl_datd_poison[c]        = datd_flit[c].poison;
    assign cl_datd_data[c]          = datd_flit[c].data;
  end

  // ---------------------------------------------------------------------------
  // UNIT INTERFACES
  // ---------------------------------------------------------------------------
  eh_alloc_if alloc_if ();
  eh_reissue_if reissue_if ();
  eh_busy_if busy_if ();
  eh_f2_if f2_if ();
  eh_trk_ctl_if trk_if ();
  eh_snp_if snp_if ();
  eh_upev_if up_if ();
  eh_dnmsg_if dn_if ();
  eh_dnmsg_if retry_if ();
  eh_memreq_if mem_if ();
  eh_io_if #(.NUM_IO_PORTS(NUM_IO_PORTS)) io_if ();
  eh_lb_wr_if lbw_mem_if ();
  eh_lb_wr_if lbw_up0_if ();
  eh_lb_wr_if lbw_up1_if ();
  eh_lb_wr_if lbw_io_if ();
  eh_lb_wr_if lbw_atomic_if ();
  eh_lb_rd_if lbr_dn_if ();
  eh_lb_rd_if lbr_mem_if ();
  eh_lb_rd_if lbr_io_if ();
  eh_mask_if mask_if ();
  eh_lb_rd_if lbr_atomic_if ();
  eh_atomic_if atomic_if ();
  eh_err_if err_if ();
  eh_csr_if csr_if ();
  eh_fence_if fence_if ();
  eh_walk_if walk_if ();
  eh_inject_if inject_if ();
  eh_walk_trk_if walk_trk_if ();

  assign init_done = alloc_if.init_done;

  // ---------------------------------------------------------------------------
  // REQUEST SIDE
  // ---------------------------------------------------------------------------
  eh_req_ingress #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_req_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .cl_req_valid (cl_req_valid),
      .cl_req_flit  (req_flit),
      .cl_req_credit(cl_req_credit),
      .io           (io_if.ingress),
      .alloc        (alloc_if.ingress),
      .trk          (trk_if.monitor),
      .retry        (retry_if.source),
      .fence        (fence_if.unit)
  );

  eh_tracker_table u_tracker_table (
      .clk    (clk),
      .rst_n  (rst_n),
      .alloc  (alloc_if.tracker),
      .reissue(reissue_if.tracker),
      .busy   (busy_if.tracker),
      .ctl    (trk_if.tracker),
      .walk   (walk_trk_if.tracker)
  );

  eh_filter_pipe u_filter_pipe (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc_if.filter),
      .reissue (reissue_if.filter),
      .busy    (busy_if.filter),
      .f2      (f2_if.filter),
      .err     (err_if.filter),
      .walk    (walk_if.filter),
      .walk_trk(walk_trk_if.walker),
      .inject  (inject_if.filter)
  );

  eh_protocol_engine #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_protocol_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .alloc(alloc_if.monitor),
      .f2   (f2_if.engine),
      .trk  (trk_if.engine),
      .snp  (snp_if.engine),
      .up   (up_if.sink),
      .dn   (dn_if.source),
      .mem  (mem_if.engine),
      .io   (io_if.engine),
      .fence (fence_if.engine),
      .walk  (walk_if.monitor),
      .err   (err_if.engine),
      .atomic(atomic_if.engine)
  );

  eh_snoop_unit #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_snoop_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .snp          (snp_if.snoop),
      .up           (up_if.sink),
      .fence        (fence_if.snoop),
      .cl_snp_valid (cl_snp_valid),
      .cl_snp_flit  (snp_flit),
      .cl_snp_credit(cl_snp_credit)
  );

  // ---------------------------------------------------------------------------
  // DATA SIDE
  // ---------------------------------------------------------------------------
  eh_rsp_router #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_rsp_router (
      .clk           (clk),
      .rst_n         (rst_n),
      .init          (alloc_if.init),
      .fence         (fence_if.router),
      .cl_rspu_valid (cl_rspu_valid),
      .cl_rspu_flit  (rspu_flit),
      .cl_rspu_credit(cl_rspu_credit),
      .cl_datu_valid (cl_datu_valid),
      .cl_datu_flit  (datu_flit),
      .cl_datu_credit(cl_datu_credit),
      .cl_rspd_valid (cl_rspd_valid),
      .cl_rspd_flit  (rspd_flit),
      .cl_rspd_credit(cl_rspd_credit),
      .cl_datd_valid (cl_datd_valid),
      .cl_datd_flit  (datd_flit),
      .cl_datd_credit(cl_datd_credit),
      .up            (up_if.router),
      .dn            (dn_if.router),
      .retry         (retry_if.router),
      .lbw0          (lbw_up0_if.writer),
      .lbw1          (lbw_up1_if.writer),
      .lbr           (lbr_dn_if.reader)
  );

  eh_line_buffer u_line_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_mem   (lbw_mem_if.buffer),
      .wr_up0   (lbw_up0_if.buffer),
      .wr_up1   (lbw_up1_if.buffer),
      .wr_io    (lbw_io_if.buffer),
      .wr_atomic(lbw_atomic_if.buffer),
      .rd_dn    (lbr_dn_if.buffer),
      .rd_mem   (lbr_mem_if.buffer),
      .rd_io    (lbr_io_if.buffer),
      .rd_atomic(lbr_atomic_if.buffer),
      .inj      (inject_if.lbuf),
      .err      (err_if.lbuf)
  );

  eh_atomic_unit u_atomic_unit (
      .clk   (clk),
      .rst_n (rst_n),
      .atomic(atomic_if.unit),
      .entry (trk_if.entry),
      .up    (up_if.sink),
      .lane0 (lbw_up0_if.monitor),
      .lane1 (lbw_up1_if.monitor),
      .lbr   (lbr_atomic_if.reader),
      .lbw   (lbw_atomic_if.writer)
  );

  eh_mem_if u_mem_if (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (alloc_if.init),
      .req        (mem_if.mem),
      .lbw        (lbw_mem_if.writer),
      .lbr        (lbr_mem_if.reader),
      .err        (err_if.mem),
      .mask       (mask_if.reader),
      .mem_awid   (mem_awid),
      .mem_awaddr (mem_awaddr),
      .mem_awlen  (mem_awlen),
      .mem_awsize (mem_awsize),
      .mem_awburst(mem_awburst),
      .mem_awlock (mem_awlock),
      .mem_awcache(mem_awcache),
      .mem_awprot (mem_awprot),
      .mem_awvalid(mem_awvalid),
      .mem_awready(mem_awready),
      .mem_wdata  (mem_wdata),
      .mem_wstrb  (mem_wstrb),
      .mem_wlast  (mem_wlast),
      .mem_wuser  (mem_wuser),
      .mem_wvalid (mem_wvalid),
      .mem_wready (mem_wready),
      .mem_bid    (mem_bid),
      .mem_bresp  (mem_bresp),
      .mem_bvalid (mem_bvalid),
      .mem_bready (mem_bready),
      .mem_arid   (mem_arid),
      .mem_araddr (mem_araddr),
      .mem_arlen  (mem_arlen),
      .mem_arsize (mem_arsize),
      .mem_arburst(mem_arburst),
      .mem_arlock (mem_arlock),
      .mem_arcache(mem_arcache),
      .mem_arprot (mem_arprot),
      .mem_arvalid(mem_arvalid),
      .mem_arready(mem_arready),
      .mem_rid    (mem_rid),
      .mem_rdata  (mem_rdata),
      .mem_rresp  (mem_rresp),
      .mem_rlast  (mem_rlast),
      .mem_ruser  (mem_ruser),
      .mem_rvalid (mem_rvalid),
      .mem_rready (mem_rready)
  );

  eh_io_bridge #(
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_io_bridge (
      .clk       (clk),
      .rst_n     (rst_n),
      .init      (alloc_if.init),
      .io        (io_if.bridge),
      .lbw       (lbw_io_if.writer),
      .lbr       (lbr_io_if.reader),
      .up        (up_if.sink),
      .mask      (mask_if.store),
      .io_awid   (io_awid),
      .io_awaddr (io_awaddr),
      .io_awlen  (io_awlen),
      .io_awsize (io_awsize),
      .io_awburst(io_awburst),
      .io_awlock (io_awlock),
      .io_awcache(io_awcache),
      .io_awprot (io_awprot),
      .io_awvalid(io_awvalid),
      .io_awready(io_awready),
      .io_wdata  (io_wdata),
      .io_wstrb  (io_wstrb),
      .io_wlast  (io_wlast),
      .io_wvalid (io_wvalid),
      .io_wready (io_wready),
      .io_bid    (io_bid),
      .io_bresp  (io_bresp),
      .io_bvalid (io_bvalid),
      .io_bready (io_bready),
      .io_arid   (io_arid),
      .io_araddr (io_araddr),
      .io_arlen  (io_arlen),
      .io_arsize (io_arsize),
      .io_arburst(io_arburst),
      .io_arlock (io_arlock),
      .io_arcache(io_arcache),
      .io_arprot (io_arprot),
      .io_arvalid(io_arvalid),
      .io_arready(io_arready),
      .io_rid    (io_rid),
      .io_rdata  (io_rdata),
      .io_rresp  (io_rresp),
      .io_rlast  (io_rlast),
      .io_rvalid (io_rvalid),
      .io_rready (io_rready)
  );

  // ---------------------------------------------------------------------------
  // SIGNALS WITHOUT A READER
  // ---------------------------------------------------------------------------
  logic unused_features;
  assign unused_features = ^{
    trk_if.relook, trk_if.park_err, snp_if.proxy, trk_if.reclaim_trk, trk_if.reclaim_line,
    err_if.scrub_ce, err_if.scrub_ce_set, err_if.scrub_ce_way, err_if.scrub_ue, err_if.scrub_ue_set,
    err_if.scrub_ue_way, err_if.scrub_plru_err, err_if.scrub_plru_err_set, err_if.lb_ce, err_if.lb_ce_trk,
    err_if.lost, err_if.lost_line, err_if.broadcast, err_if.fence, err_if.fence_cluster,
    err_if.fence_cause, err_if.fence_line,
    fence_if.limit, fence_if.force_fence, fence_if.readmit_req, fence_if.snp_timeout,
    fence_if.snp_timeout_trk, fence_if.trk_timeout, fence_if.trk_timeout_trk, fence_if.link_timeout,
    fence_if.link_timeout_trk, fence_if.fenced, fence_if.fence_now, fence_if.readmit,
    walk_if.scrub_en, walk_if.scrub_period, walk_if.scrub_row, walk_if.scrub_pass, walk_if.clear_start,
    walk_if.clear_busy, walk_if.err_parked, walk_if.sweep_req, walk_if.sweep_busy, walk_if.sweep_done,
    inject_if.filt_arm, inject_if.filt_any_set, inject_if.filt_set, inject_if.filt_way,
    inject_if.filt_bit0, inject_if.filt_bit1, inject_if.filt_two, inject_if.filt_done, inject_if.lb_done
  };

  // ---------------------------------------------------------------------------
  // ERRORS AND REGISTERS
  // ---------------------------------------------------------------------------
  eh_fence_ctl #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_fence_ctl (
      .clk  (clk),
      .rst_n(rst_n),
      .fence(fence_if.ctl),
      .walk (walk_if.fence),
      .err  (err_if.fencing),
      .trk  (trk_if.monitor)
  );

  // OTHER SLICE
  assign fence_if.peer_fenced = MAX_CLUSTERS'(peer_fenced);
  assign fence_if.peer_armed  = MAX_CLUSTERS'(peer_readmit_armed);
  assign cl_fenced            = fence_if.fenced[NUM_CLUSTERS-1:0];
  assign readmit_armed        = fence_if.armed[NUM_CLUSTERS-1:0];

  eh_err_mgr u_err_mgr (
      .clk       (clk),
      .rst_n     (rst_n),
      .err       (err_if.mgr),
      .csr       (csr_if.mgr),
      .err_parked(walk_if.err_parked),
      .irq_ce    (irq_ce),
      .irq_ue    (irq_ue),
      .irq_fence (irq_fence)
  );

  eh_regs #(
      .NUM_CLUSTERS      (NUM_CLUSTERS),
      .NUM_IO_PORTS      (NUM_IO_PORTS),
      .SLICE             (SLICE),
      .SCRUB_PERIOD_RESET(SCRUB_PERIOD_RESET)
  ) u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (alloc_if.init),
      .csr        (csr_if.regs),
      .walk       (walk_if.regs),
      .fence      (fence_if.regs),
      .inject     (inject_if.regs),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr)
  );

  // EVENT COUNTERS
  logic [NUM_CLUSTERS-1:0] datd_poison;
  logic [NUM_IO_PORTS-1:0] io_poison;

  assign datd_poison = cl_datd_valid & cl_datd_poison;

  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_io_poison
    assign io_poison[p] = io_rvalid[p] && io_rready[p] && io_rresp[p] == eh_io_pkg::AXI_RESP_SLVERR;
  end

  eh_event_counters #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_event_counters (
      .clk        (clk),
      .rst_n      (rst_n),
      .csr        (csr_if.counters),
      .alloc      (alloc_if.monitor),
      .trk        (trk_if.monitor),
      .snp        (snp_if.monitor),
      .retry      (retry_if.monitor),
      .up         (up_if.sink),
      .mem        (mem_if.monitor),
      .err        (err_if.mgr),
      .walk       (walk_if.monitor),
      .fence      (fence_if.monitor),
      .datd_poison(datd_poison),
      .io_poison  (io_poison)
  );

endmodule
