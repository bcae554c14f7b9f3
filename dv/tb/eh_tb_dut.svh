// Ports and instance of the home node, shared by the RTL and netlist testbenches.
`ifdef EH_BUILD_DH
  localparam int unsigned NUM_CLUSTERS = 4;
  localparam int unsigned NUM_IO_PORTS = 6;
`else
  localparam int unsigned NUM_CLUSTERS = 8;
  localparam int unsigned NUM_IO_PORTS = 2;
`endif

  // The two-slice top carries the slice index on top of the htid, the memory IDs and PADDR.
  localparam int unsigned HTID_W = TRK_W + $clog2(NUM_SLICES);
  localparam int unsigned PORT_MEM_ID_W = MEM_ID_W + $clog2(NUM_SLICES);
  localparam int unsigned PORT_APB_ADDR_W = APB_ADDR_W + $clog2(NUM_SLICES);

  logic                                     clk;
  logic                                     rst_n;

  // CLUSTER REQ
  logic [NUM_CLUSTERS-1:0]                  cl_req_valid;
  logic [NUM_CLUSTERS-1:0][            2:0] cl_req_opcode;
  logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_req_txn_id;
  logic [NUM_CLUSTERS-1:0][     ADDR_W-1:0] cl_req_addr;
  logic [NUM_CLUSTERS-1:0]                  cl_req_allow_retry;
  logic [NUM_CLUSTERS-1:0][            2:0] cl_req_atomic_op;
  logic [NUM_CLUSTERS-1:0]                  cl_req_atomic_size;
  logic [NUM_CLUSTERS-1:0]                  cl_req_credit;

  // CLUSTER SNP
  logic [NUM_CLUSTERS-1:0]                  cl_snp_valid;
  logic [NUM_CLUSTERS-1:0][            2:0] cl_snp_opcode;
  logic [NUM_CLUSTERS-1:0][     HTID_W-1:0] cl_snp_htid;
  logic [NUM_CLUSTERS-1:0][LINE_ADDR_W-1:0] cl_snp_line;
  logic [NUM_CLUSTERS-1:0][    AGENT_W-1:0] cl_snp_req_agent;
  logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_snp_req_txn;
  logic [NUM_CLUSTERS-1:0]                  cl_snp_credit;

  // CLUSTER RSP UP
  logic [NUM_CLUSTERS-1:0]                  cl_rspu_valid;
  logic [NUM_CLUSTERS-1:0][            1:0] cl_rspu_opcode;
  logic [NUM_CLUSTERS-1:0][     HTID_W-1:0] cl_rspu_htid;
  logic [NUM_CLUSTERS-1:0]                  cl_rspu_held;
  logic [NUM_CLUSTERS-1:0]                  cl_rspu_dirty;
  logic [NUM_CLUSTERS-1:0]                  cl_rspu_fwd;
  logic [NUM_CLUSTERS-1:0]                  cl_rspu_shared;
  logic [NUM_CLUSTERS-1:0]                  cl_rspu_credit;

  // CLUSTER RSP DOWN
  logic [NUM_CLUSTERS-1:0]                  cl_rspd_valid;
  logic [NUM_CLUSTERS-1:0][            2:0] cl_rspd_opcode;
  logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_rspd_txn_id;
  logic [NUM_CLUSTERS-1:0][     HTID_W-1:0] cl_rspd_htid;
  logic [NUM_CLUSTERS-1:0][  ACK_CNT_W-1:0] cl_rspd_ack_count;
  logic [NUM_CLUSTERS-1:0][            1:0] cl_rspd_state;
  logic [NUM_CLUSTERS-1:0]                  cl_rspd_credit;

  // CLUSTER DAT UP
  logic [NUM_CLUSTERS-1:0]                  cl_datu_valid;
  logic [NUM_CLUSTERS-1:0][            1:0] cl_datu_opcode;
  logic [NUM_CLUSTERS-1:0][     HTID_W-1:0] cl_datu_htid;
  logic [NUM_CLUSTERS-1:0][     BEAT_W-1:0] cl_datu_beat;
  logic [NUM_CLUSTERS-1:0][            1:0] cl_datu_state;
  logic [NUM_CLUSTERS-1:0]                  cl_datu_dirty;
  logic [NUM_CLUSTERS-1:0]                  cl_datu_shared;
  logic [NUM_CLUSTERS-1:0]                  cl_datu_still_valid;
  logic [NUM_CLUSTERS-1:0]                  cl_datu_poison;
  logic [NUM_CLUSTERS-1:0][     DATA_W-1:0] cl_datu_data;
  logic [NUM_CLUSTERS-1:0]                  cl_datu_credit;

  // CLUSTER DAT DOWN
  logic [NUM_CLUSTERS-1:0]                  cl_datd_valid;
  logic [NUM_CLUSTERS-1:0]                  cl_datd_opcode;
  logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_datd_txn_id;
  logic [NUM_CLUSTERS-1:0][     HTID_W-1:0] cl_datd_htid;
  logic [NUM_CLUSTERS-1:0][     BEAT_W-1:0] cl_datd_beat;
  logic [NUM_CLUSTERS-1:0][            1:0] cl_datd_state;
  logic [NUM_CLUSTERS-1:0][  ACK_CNT_W-1:0] cl_datd_ack_count;
  logic [NUM_CLUSTERS-1:0]                  cl_datd_err;
  logic [NUM_CLUSTERS-1:0]                  cl_datd_poison;
  logic [NUM_CLUSTERS-1:0][     DATA_W-1:0] cl_datd_data;
  logic [NUM_CLUSTERS-1:0]                  cl_datd_credit;

  // I/O PORTS, AXI4 SLAVES
  logic [NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] io_awid;
  logic [NUM_IO_PORTS-1:0][     ADDR_W-1:0] io_awaddr;
  logic [NUM_IO_PORTS-1:0][            7:0] io_awlen;
  logic [NUM_IO_PORTS-1:0][            2:0] io_awsize;
  logic [NUM_IO_PORTS-1:0][            1:0] io_awburst;
  logic [NUM_IO_PORTS-1:0]                  io_awlock;
  logic [NUM_IO_PORTS-1:0][            3:0] io_awcache;
  logic [NUM_IO_PORTS-1:0][            2:0] io_awprot;
  logic [NUM_IO_PORTS-1:0]                  io_awvalid;
  logic [NUM_IO_PORTS-1:0]                  io_awready;
  logic [NUM_IO_PORTS-1:0][     DATA_W-1:0] io_wdata;
  logic [NUM_IO_PORTS-1:0][     STRB_W-1:0] io_wstrb;
  logic [NUM_IO_PORTS-1:0]                  io_wlast;
  logic [NUM_IO_PORTS-1:0]                  io_wvalid;
  logic [NUM_IO_PORTS-1:0]                  io_wready;
  logic [NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] io_bid;
  logic [NUM_IO_PORTS-1:0][            1:0] io_bresp;
  logic [NUM_IO_PORTS-1:0]                  io_bvalid;
  logic [NUM_IO_PORTS-1:0]                  io_bready;
  logic [NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] io_arid;
  logic [NUM_IO_PORTS-1:0][     ADDR_W-1:0] io_araddr;
  logic [NUM_IO_PORTS-1:0][            7:0] io_arlen;
  logic [NUM_IO_PORTS-1:0][            2:0] io_arsize;
  logic [NUM_IO_PORTS-1:0][            1:0] io_arburst;
  logic [NUM_IO_PORTS-1:0]                  io_arlock;
  logic [NUM_IO_PORTS-1:0][            3:0] io_arcache;
  logic [NUM_IO_PORTS-1:0][            2:0] io_arprot;
  logic [NUM_IO_PORTS-1:0]                  io_arvalid;
  logic [NUM_IO_PORTS-1:0]                  io_arready;
  logic [NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] io_rid;
  logic [NUM_IO_PORTS-1:0][     DATA_W-1:0] io_rdata;
  logic [NUM_IO_PORTS-1:0][            1:0] io_rresp;
  logic [NUM_IO_PORTS-1:0]                  io_rlast;
  logic [NUM_IO_PORTS-1:0]                  io_rvalid;
  logic [NUM_IO_PORTS-1:0]                  io_rready;

  // MEMORY PORT, AXI4 MASTER
  logic [PORT_MEM_ID_W-1:0]                  mem_awid;
  logic [      ADDR_W-1:0]                  mem_awaddr;
  logic [             7:0]                  mem_awlen;
  logic [             2:0]                  mem_awsize;
  logic [             1:0]                  mem_awburst;
  logic                                     mem_awlock;
  logic [             3:0]                  mem_awcache;
  logic [             2:0]                  mem_awprot;
  logic                                     mem_awvalid;
  logic                                     mem_awready;
  logic [      DATA_W-1:0]                  mem_wdata;
  logic [      STRB_W-1:0]                  mem_wstrb;
  logic                                     mem_wlast;
  logic                                     mem_wuser;
  logic                                     mem_wvalid;
  logic                                     mem_wready;
  logic [PORT_MEM_ID_W-1:0]                  mem_bid;
  logic [             1:0]                  mem_bresp;
  logic                                     mem_bvalid;
  logic                                     mem_bready;
  logic [PORT_MEM_ID_W-1:0]                  mem_arid;
  logic [      ADDR_W-1:0]                  mem_araddr;
  logic [             7:0]                  mem_arlen;
  logic [             2:0]                  mem_arsize;
  logic [             1:0]                  mem_arburst;
  logic                                     mem_arlock;
  logic [             3:0]                  mem_arcache;
  logic [             2:0]                  mem_arprot;
  logic                                     mem_arvalid;
  logic                                     mem_arready;
  logic [PORT_MEM_ID_W-1:0]                  mem_rid;
  logic [      DATA_W-1:0]                  mem_rdata;
  logic [             1:0]                  mem_rresp;
  logic                                     mem_rlast;
  logic                                     mem_ruser;
  logic                                     mem_rvalid;
  logic                                     mem_rready;

  // APB4 REGISTERS
  logic                                     apb_psel;
  logic                                     apb_penable;
  logic                                     apb_pwrite;
  logic [PORT_APB_ADDR_W-1:0]               apb_paddr;
  logic [  APB_DATA_W-1:0]                  apb_pwdata;
  logic [             3:0]                  apb_pstrb;
  logic [             2:0]                  apb_pprot;
  logic [  APB_DATA_W-1:0]                  apb_prdata;
  logic                                     apb_pready;
  logic                                     apb_pslverr;

  // INTERRUPTS
  logic                                     irq_ce;
  logic                                     irq_ue;
  logic                                     irq_fence;

  // HOME NODE
`ifdef EH_BUILD_DH
  eh_hn_datahandling u_dut (.*);
`elsif EH_TWO_SLICE
  eh_hn_payload_x2 u_dut (.*);
`else
  eh_hn_payload u_dut (.*);
`endif
