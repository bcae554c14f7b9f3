// Payload build with two home slices, each line homed in the slice that its address hashes to.
module eh_hn_payload_x2
  import eh_pkg::*;
#(
    localparam int unsigned NUM_CLUSTERS = 8,
    localparam int unsigned NUM_IO_PORTS = 2,
    localparam int unsigned SCRUB_PERIOD_RESET = 72  // a slice's pass takes as long as the one-slice pass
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
    output logic [NUM_CLUSTERS-1:0][ TOP_HTID_W-1:0] cl_snp_htid,
    output logic [NUM_CLUSTERS-1:0][LINE_ADDR_W-1:0] cl_snp_line,
    output logic [NUM_CLUSTERS-1:0][    AGENT_W-1:0] cl_snp_req_agent,
    output logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_snp_req_txn,
    input  logic [NUM_CLUSTERS-1:0]                  cl_snp_credit,

    // CLUSTER RSP UP
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_valid,
    input  logic [NUM_CLUSTERS-1:0][RSP_UP_OP_W-1:0] cl_rspu_opcode,
    input  logic [NUM_CLUSTERS-1:0][ TOP_HTID_W-1:0] cl_rspu_htid,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_held,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_dirty,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_fwd,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspu_shared,
    output logic [NUM_CLUSTERS-1:0]                  cl_rspu_credit,

    // CLUSTER RSP DOWN
    output logic [NUM_CLUSTERS-1:0]                  cl_rspd_valid,
    output logic [NUM_CLUSTERS-1:0][RSP_DN_OP_W-1:0] cl_rspd_opcode,
    output logic [NUM_CLUSTERS-1:0][      TXN_W-1:0] cl_rspd_txn_id,
    output logic [NUM_CLUSTERS-1:0][ TOP_HTID_W-1:0] cl_rspd_htid,
    output logic [NUM_CLUSTERS-1:0][  ACK_CNT_W-1:0] cl_rspd_ack_count,
    output logic [NUM_CLUSTERS-1:0][    STATE_W-1:0] cl_rspd_state,
    input  logic [NUM_CLUSTERS-1:0]                  cl_rspd_credit,

    // CLUSTER DAT UP
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_valid,
    input  logic [NUM_CLUSTERS-1:0][DAT_UP_OP_W-1:0] cl_datu_opcode,
    input  logic [NUM_CLUSTERS-1:0][ TOP_HTID_W-1:0] cl_datu_htid,
    input  logic [NUM_CLUSTERS-1:0][     BEAT_W-1:0] cl_datu_beat,
    input  logic [NUM_CLUSTERS-1:0][    STATE_W-1:0] cl_datu_state,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_dirty,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_shared,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_still_valid,
    input  logic [NUM_CLUSTERS-1:0]                  cl_datu_poison,
    input  logic [NUM_CLUSTERS-1:0][     DATA_W-1:0] cl_datu_data,
    output logic [NUM_CLUSTERS-1:0]                  cl_datu_credit,

    // CLUSTER DAT DOWN
    output logic [NUM_CLUSTERS-1:0]                 cl_datd_valid,
    output logic [NUM_CLUSTERS-1:0]                 cl_datd_opcode,
    output logic [NUM_CLUSTERS-1:0][     TXN_W-1:0] cl_datd_txn_id,
    output logic [NUM_CLUSTERS-1:0][TOP_HTID_W-1:0] cl_datd_htid,
    output logic [NUM_CLUSTERS-1:0][    BEAT_W-1:0] cl_datd_beat,
    output logic [NUM_CLUSTERS-1:0][   STATE_W-1:0] cl_datd_state,
    output logic [NUM_CLUSTERS-1:0][ ACK_CNT_W-1:0] cl_datd_ack_count,
    output logic [NUM_CLUSTERS-1:0]                 cl_datd_err,
    output logic [NUM_CLUSTERS-1:0]                 cl_datd_poison,
    output logic [NUM_CLUSTERS-1:0][    DATA_W-1:0] cl_datd_data,
    input  logic [NUM_CLUSTERS-1:0]                 cl_datd_credit,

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
    output logic [TOP_MEM_ID_W-1:0] mem_awid,
    output logic [      ADDR_W-1:0] mem_awaddr,
    output logic [     AXLEN_W-1:0] mem_awlen,
    output logic [    AXSIZE_W-1:0] mem_awsize,
    output logic [   AXBURST_W-1:0] mem_awburst,
    output logic                    mem_awlock,
    output logic [   AXCACHE_W-1:0] mem_awcache,
    output logic [    AXPROT_W-1:0] mem_awprot,
    output logic                    mem_awvalid,
    input  logic                    mem_awready,
    output logic [      DATA_W-1:0] mem_wdata,
    output logic [      STRB_W-1:0] mem_wstrb,
    output logic                    mem_wlast,
    output logic                    mem_wuser,
    output logic                    mem_wvalid,
    input  logic                    mem_wready,
    input  logic [TOP_MEM_ID_W-1:0] mem_bid,
    input  logic [     XRESP_W-1:0] mem_bresp,
    input  logic                    mem_bvalid,
    output logic                    mem_bready,
    output logic [TOP_MEM_ID_W-1:0] mem_arid,
    output logic [      ADDR_W-1:0] mem_araddr,
    output logic [     AXLEN_W-1:0] mem_arlen,
    output logic [    AXSIZE_W-1:0] mem_arsize,
    output logic [   AXBURST_W-1:0] mem_arburst,
    output logic                    mem_arlock,
    output logic [   AXCACHE_W-1:0] mem_arcache,
    output logic [    AXPROT_W-1:0] mem_arprot,
    output logic                    mem_arvalid,
    input  logic                    mem_arready,
    input  logic [TOP_MEM_ID_W-1:0] mem_rid,
    input  logic [      DATA_W-1:0] mem_rdata,
    input  logic [     XRESP_W-1:0] mem_rresp,
    input  logic                    mem_rlast,
    input  logic                    mem_ruser,
    input  logic                    mem_rvalid,
    output logic                    mem_rready,

    // APB4 REGISTERS
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [TOP_APB_ADDR_W-1:0] apb_paddr,
    input  logic [    APB_DATA_W-1:0] apb_pwdata,
    input  logic [    APB_STRB_W-1:0] apb_pstrb,
    input  logic [    APB_PROT_W-1:0] apb_pprot,
    output logic [    APB_DATA_W-1:0] apb_prdata,
    output logic                      apb_pready,
    output logic                      apb_pslverr,

    // INTERRUPTS
    output logic irq_ce,
    output logic irq_ue,
    output logic irq_fence
);

  if (NUM_SLICES != 2) begin : g_slices_error
    $error("eh_hn_payload_x2 needs the two-slice package, built with EH_TWO_SLICE");
  end

  // ---------------------------------------------------------------------------
  // SLICE STATUS
  // ---------------------------------------------------------------------------
  logic [  NUM_SLICES-1:0]                   slice_init_done;
  logic [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0] slice_fenced;
  logic [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0] slice_readmit_armed;
  logic                                      init_done;
  logic [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0] link_fenced;  // by cluster, as each slice sees it

  assign init_done = &slice_init_done;

  // ---------------------------------------------------------------------------
  // SIGNALS BETWEEN THE SPLITS AND THE SLICES
  // ---------------------------------------------------------------------------
  // link split side, by cluster and slice
  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_req_valid;
  req_flit_t    [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_req_flit;
  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_req_credit;

  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_snp_valid;
  snp_flit_t    [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_snp_flit;
  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_snp_credit;

  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_rspu_valid;
  rsp_up_flit_t [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_rspu_flit;
  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_rspu_credit;

  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_rspd_valid;
  rsp_dn_flit_t [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_rspd_flit;
  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_rspd_credit;

  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_datu_valid;
  dat_up_flit_t [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_datu_flit;
  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_datu_credit;

  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_datd_valid;
  dat_dn_flit_t [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_datd_flit;
  logic         [NUM_CLUSTERS-1:0][  NUM_SLICES-1:0]                  link_datd_credit;

  // slice side, by slice and cluster
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_req_valid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][   REQ_OP_W-1:0] slice_req_opcode;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TXN_W-1:0] slice_req_txn_id;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][     ADDR_W-1:0] slice_req_addr;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_req_allow_retry;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][ATOMIC_OP_W-1:0] slice_req_atomic_op;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_req_atomic_size;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_req_credit;

  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_snp_valid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][   SNP_OP_W-1:0] slice_snp_opcode;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TRK_W-1:0] slice_snp_htid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][LINE_ADDR_W-1:0] slice_snp_line;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][    AGENT_W-1:0] slice_snp_req_agent;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TXN_W-1:0] slice_snp_req_txn;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_snp_credit;

  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspu_valid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][RSP_UP_OP_W-1:0] slice_rspu_opcode;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TRK_W-1:0] slice_rspu_htid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspu_held;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspu_dirty;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspu_fwd;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspu_shared;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspu_credit;

  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspd_valid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][RSP_DN_OP_W-1:0] slice_rspd_opcode;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TXN_W-1:0] slice_rspd_txn_id;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TRK_W-1:0] slice_rspd_htid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][  ACK_CNT_W-1:0] slice_rspd_ack_count;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][    STATE_W-1:0] slice_rspd_state;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_rspd_credit;

  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datu_valid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][DAT_UP_OP_W-1:0] slice_datu_opcode;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TRK_W-1:0] slice_datu_htid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][     BEAT_W-1:0] slice_datu_beat;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][    STATE_W-1:0] slice_datu_state;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datu_dirty;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datu_shared;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datu_still_valid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datu_poison;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][     DATA_W-1:0] slice_datu_data;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datu_credit;

  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datd_valid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datd_opcode;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TXN_W-1:0] slice_datd_txn_id;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][      TRK_W-1:0] slice_datd_htid;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][     BEAT_W-1:0] slice_datd_beat;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][    STATE_W-1:0] slice_datd_state;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][  ACK_CNT_W-1:0] slice_datd_ack_count;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datd_err;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datd_poison;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0][     DATA_W-1:0] slice_datd_data;
  logic         [  NUM_SLICES-1:0][NUM_CLUSTERS-1:0]                  slice_datd_credit;

  // I/O split side, by port and slice
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0][   AXI_ID_W-1:0] split_io_awid;
  axi_ax_t      [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_aw;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_awvalid;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_awready;

  axi_w_t       [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_w;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_wvalid;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_wready;

  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0][   AXI_ID_W-1:0] split_io_bid;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0][    XRESP_W-1:0] split_io_bresp;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_bvalid;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_bready;

  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0][   AXI_ID_W-1:0] split_io_arid;
  axi_ax_t      [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_ar;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_arvalid;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_arready;

  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0][   AXI_ID_W-1:0] split_io_rid;
  axi_r_t       [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_r;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_rvalid;
  logic         [NUM_IO_PORTS-1:0][  NUM_SLICES-1:0]                  split_io_rready;

  // slice side, by slice and port
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] slice_io_awid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][     ADDR_W-1:0] slice_io_awaddr;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][    AXLEN_W-1:0] slice_io_awlen;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXSIZE_W-1:0] slice_io_awsize;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][  AXBURST_W-1:0] slice_io_awburst;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_awlock;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][  AXCACHE_W-1:0] slice_io_awcache;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXPROT_W-1:0] slice_io_awprot;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_awvalid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_awready;

  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][     DATA_W-1:0] slice_io_wdata;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][     STRB_W-1:0] slice_io_wstrb;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_wlast;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_wvalid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_wready;

  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] slice_io_bid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][    XRESP_W-1:0] slice_io_bresp;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_bvalid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_bready;

  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] slice_io_arid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][     ADDR_W-1:0] slice_io_araddr;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][    AXLEN_W-1:0] slice_io_arlen;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXSIZE_W-1:0] slice_io_arsize;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][  AXBURST_W-1:0] slice_io_arburst;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_arlock;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][  AXCACHE_W-1:0] slice_io_arcache;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXPROT_W-1:0] slice_io_arprot;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_arvalid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_arready;

  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][   AXI_ID_W-1:0] slice_io_rid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][     DATA_W-1:0] slice_io_rdata;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0][    XRESP_W-1:0] slice_io_rresp;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_rlast;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_rvalid;
  logic         [  NUM_SLICES-1:0][NUM_IO_PORTS-1:0]                  slice_io_rready;

  // memory merge, by slice
  logic         [  NUM_SLICES-1:0][    MEM_ID_W-1:0]                  slice_mem_awid;
  logic         [  NUM_SLICES-1:0][      ADDR_W-1:0]                  slice_mem_awaddr;
  logic         [  NUM_SLICES-1:0][     AXLEN_W-1:0]                  slice_mem_awlen;
  logic         [  NUM_SLICES-1:0][    AXSIZE_W-1:0]                  slice_mem_awsize;
  logic         [  NUM_SLICES-1:0][   AXBURST_W-1:0]                  slice_mem_awburst;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_awlock;
  logic         [  NUM_SLICES-1:0][   AXCACHE_W-1:0]                  slice_mem_awcache;
  logic         [  NUM_SLICES-1:0][    AXPROT_W-1:0]                  slice_mem_awprot;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_awvalid;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_awready;

  logic         [  NUM_SLICES-1:0][      DATA_W-1:0]                  slice_mem_wdata;
  logic         [  NUM_SLICES-1:0][      STRB_W-1:0]                  slice_mem_wstrb;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_wlast;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_wuser;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_wvalid;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_wready;

  logic         [  NUM_SLICES-1:0][    MEM_ID_W-1:0]                  slice_mem_bid;
  logic         [  NUM_SLICES-1:0][     XRESP_W-1:0]                  slice_mem_bresp;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_bvalid;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_bready;

  logic         [  NUM_SLICES-1:0][    MEM_ID_W-1:0]                  slice_mem_arid;
  logic         [  NUM_SLICES-1:0][      ADDR_W-1:0]                  slice_mem_araddr;
  logic         [  NUM_SLICES-1:0][     AXLEN_W-1:0]                  slice_mem_arlen;
  logic         [  NUM_SLICES-1:0][    AXSIZE_W-1:0]                  slice_mem_arsize;
  logic         [  NUM_SLICES-1:0][   AXBURST_W-1:0]                  slice_mem_arburst;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_arlock;
  logic         [  NUM_SLICES-1:0][   AXCACHE_W-1:0]                  slice_mem_arcache;
  logic         [  NUM_SLICES-1:0][    AXPROT_W-1:0]                  slice_mem_arprot;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_arvalid;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_arready;

  logic         [  NUM_SLICES-1:0][    MEM_ID_W-1:0]                  slice_mem_rid;
  logic         [  NUM_SLICES-1:0][      DATA_W-1:0]                  slice_mem_rdata;
  logic         [  NUM_SLICES-1:0][     XRESP_W-1:0]                  slice_mem_rresp;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_rlast;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_ruser;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_rvalid;
  logic         [  NUM_SLICES-1:0]                                    slice_mem_rready;

  axi_ax_t      [  NUM_SLICES-1:0]                                    slice_mem_aw;
  axi_w_t       [  NUM_SLICES-1:0]                                    slice_mem_w;
  axi_ax_t      [  NUM_SLICES-1:0]                                    slice_mem_ar;
  axi_r_t       [  NUM_SLICES-1:0]                                    slice_mem_r;
  axi_ax_t                                                            merged_aw;
  axi_w_t                                                             merged_w;
  axi_ax_t                                                            merged_ar;
  axi_r_t                                                             merged_r;

  // registers and interrupts, by slice
  logic         [  NUM_SLICES-1:0]                                    slice_apb_psel;
  logic         [  NUM_SLICES-1:0]                                    slice_apb_penable;
  logic         [  NUM_SLICES-1:0]                                    slice_apb_pwrite;
  logic         [  NUM_SLICES-1:0][  APB_ADDR_W-1:0]                  slice_apb_paddr;
  logic         [  NUM_SLICES-1:0][  APB_DATA_W-1:0]                  slice_apb_pwdata;
  logic         [  NUM_SLICES-1:0][  APB_STRB_W-1:0]                  slice_apb_pstrb;
  logic         [  NUM_SLICES-1:0][  APB_PROT_W-1:0]                  slice_apb_pprot;
  logic         [  NUM_SLICES-1:0][  APB_DATA_W-1:0]                  slice_apb_prdata;
  logic         [  NUM_SLICES-1:0]                                    slice_apb_pready;
  logic         [  NUM_SLICES-1:0]                                    slice_apb_pslverr;

  logic         [  NUM_SLICES-1:0]                                    slice_irq_ce;
  logic         [  NUM_SLICES-1:0]                                    slice_irq_ue;
  logic         [  NUM_SLICES-1:0]                                    slice_irq_fence;

  // ---------------------------------------------------------------------------
  // CLUSTER LINK SPLITS
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    req_flit_t    req_flit;
    snp_flit_t    snp_flit;
    rsp_up_flit_t rspu_flit;
    rsp_dn_flit_t rspd_flit;
    dat_up_flit_t datu_flit;
    dat_dn_flit_t datd_flit;
    logic         snp_slice;
    logic         rspd_slice;
    logic         datd_slice;

    // flat ports to flits, the slice bit split off the htid
    assign req_flit.opcode       = req_op_e'(cl_req_opcode[c]);
    assign req_flit.txn_id       = cl_req_txn_id[c];
    assign req_flit.addr         = cl_req_addr[c];
    assign req_flit.allow_retry  = cl_req_allow_retry[c];
    assign req_flit.atomic_op    = atomic_op_e'(cl_req_atomic_op[c]);
    assign req_flit.atomic_size  = cl_req_atomic_size[c];

    assign cl_snp_opcode[c]      = snp_flit.opcode;
    assign cl_snp_htid[c]        = {snp_slice, snp_flit.htid};
    assign cl_snp_line[c]        = snp_flit.line;
    assign cl_snp_req_agent[c]   = snp_flit.req_agent;
    assign cl_snp_req_txn[c]     = snp_flit.req_txn;

    assign rspu_flit.opcode      = rsp_up_op_e'(cl_rspu_opcode[c]);
    assign rspu_flit.htid        = cl_rspu_htid[c][TRK_W-1:0];
    assign rspu_flit.held        = cl_rspu_held[c];
    assign rspu_flit.dirty       = cl_rspu_dirty[c];
    assign rspu_flit.fwd         = cl_rspu_fwd[c];
    assign rspu_flit.shared      = cl_rspu_shared[c];

    assign cl_rspd_opcode[c]     = rspd_flit.opcode;
    assign cl_rspd_txn_id[c]     = rspd_flit.txn_id;
    assign cl_rspd_htid[c]       = {rspd_slice, rspd_flit.htid};
    assign cl_rspd_ack_count[c]  = rspd_flit.ack_count;
    assign cl_rspd_state[c]      = rspd_flit.state;

    assign datu_flit.opcode      = dat_up_op_e'(cl_datu_opcode[c]);
    assign datu_flit.htid        = cl_datu_htid[c][TRK_W-1:0];
    assign datu_flit.beat        = cl_datu_beat[c];
    assign datu_flit.state       = cache_state_e'(cl_datu_state[c]);
    assign datu_flit.dirty       = cl_datu_dirty[c];
    assign datu_flit.shared      = cl_datu_shared[c];
    assign datu_flit.still_valid = cl_datu_still_valid[c];
    assign datu_flit.poison      = cl_datu_poison[c];
    assign datu_flit.data        = cl_datu_data[c];

    assign cl_datd_opcode[c]     = datd_flit.opcode;
    assign cl_datd_txn_id[c]     = datd_flit.txn_id;
    assign cl_datd_htid[c]       = {datd_slice, datd_flit.htid};
    assign cl_datd_beat[c]       = datd_flit.beat;
    assign cl_datd_state[c]      = datd_flit.state;
    assign cl_datd_ack_count[c]  = datd_flit.ack_count;
    assign cl_datd_err[c]        = datd_flit.err;
    assign cl_datd_poison[c]     = datd_flit.poison;
    assign cl_datd_data[c]       = datd_flit.data;

    eh_link_split u_link_split (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done     (init_done),
        .fenced        (link_fenced[c]),
        .cl_req_valid  (cl_req_valid[c]),
        .cl_req_flit   (req_flit),
        .cl_req_credit (cl_req_credit[c]),
        .cl_snp_valid  (cl_snp_valid[c]),
        .cl_snp_flit   (snp_flit),
        .cl_snp_slice  (snp_slice),
        .cl_snp_credit (cl_snp_credit[c]),
        .cl_rspu_valid (cl_rspu_valid[c]),
        .cl_rspu_flit  (rspu_flit),
        .cl_rspu_slice (cl_rspu_htid[c][TRK_W]),
        .cl_rspu_credit(cl_rspu_credit[c]),
        .cl_rspd_valid (cl_rspd_valid[c]),
        .cl_rspd_flit  (rspd_flit),
        .cl_rspd_slice (rspd_slice),
        .cl_rspd_credit(cl_rspd_credit[c]),
        .cl_datu_valid (cl_datu_valid[c]),
        .cl_datu_flit  (datu_flit),
        .cl_datu_slice (cl_datu_htid[c][TRK_W]),
        .cl_datu_credit(cl_datu_credit[c]),
        .cl_datd_valid (cl_datd_valid[c]),
        .cl_datd_flit  (datd_flit),
        .cl_datd_slice (datd_slice),
        .cl_datd_credit(cl_datd_credit[c]),
        .sl_req_valid  (link_req_valid[c]),
        .sl_req_flit   (link_req_flit[c]),
        .sl_req_credit (link_req_credit[c]),
        .sl_snp_valid  (link_snp_valid[c]),
        .sl_snp_flit   (link_snp_flit[c]),
        .sl_snp_credit (link_snp_credit[c]),
        .sl_rspu_valid (link_rspu_valid[c]),
        .sl_rspu_flit  (link_rspu_flit[c]),
        .sl_rspu_credit(link_rspu_credit[c]),
        .sl_rspd_valid (link_rspd_valid[c]),
        .sl_rspd_flit  (link_rspd_flit[c]),
        .sl_rspd_credit(link_rspd_credit[c]),
        .sl_datu_valid (link_datu_valid[c]),
        .sl_datu_flit  (link_datu_flit[c]),
        .sl_datu_credit(link_datu_credit[c]),
        .sl_datd_valid (link_datd_valid[c]),
        .sl_datd_flit  (link_datd_flit[c]),
        .sl_datd_credit(link_datd_credit[c])
    );

    // link split to each slice
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_link
      assign link_fenced[c][s]              = slice_fenced[s][c];

      assign slice_req_valid[s][c]          = link_req_valid[c][s];
      assign slice_req_opcode[s][c]         = link_req_flit[c][s].opcode;
      assign slice_req_txn_id[s][c]         = link_req_flit[c][s].txn_id;
      assign slice_req_addr[s][c]           = link_req_flit[c][s].addr;
      assign slice_req_allow_retry[s][c]    = link_req_flit[c][s].allow_retry;
      assign slice_req_atomic_op[s][c]      = link_req_flit[c][s].atomic_op;
      assign slice_req_atomic_size[s][c]    = link_req_flit[c][s].atomic_size;
      assign link_req_credit[c][s]          = slice_req_credit[s][c];

      assign link_snp_valid[c][s]           = slice_snp_valid[s][c];
      assign link_snp_flit[c][s].opcode     = snp_op_e'(slice_snp_opcode[s][c]);
      assign link_snp_flit[c][s].htid       = slice_snp_htid[s][c];
      assign link_snp_flit[c][s].line       = slice_snp_line[s][c];
      assign link_snp_flit[c][s].req_agent  = slice_snp_req_agent[s][c];
      assign link_snp_flit[c][s].req_txn    = slice_snp_req_txn[s][c];
      assign slice_snp_credit[s][c]         = link_snp_credit[c][s];

      assign slice_rspu_valid[s][c]         = link_rspu_valid[c][s];
      assign slice_rspu_opcode[s][c]        = link_rspu_flit[c][s].opcode;
      assign slice_rspu_htid[s][c]          = link_rspu_flit[c][s].htid;
      assign slice_rspu_held[s][c]          = link_rspu_flit[c][s].held;
      assign slice_rspu_dirty[s][c]         = link_rspu_flit[c][s].dirty;
      assign slice_rspu_fwd[s][c]           = link_rspu_flit[c][s].fwd;
      assign slice_rspu_shared[s][c]        = link_rspu_flit[c][s].shared;
      assign link_rspu_credit[c][s]         = slice_rspu_credit[s][c];

      assign link_rspd_valid[c][s]          = slice_rspd_valid[s][c];
      assign link_rspd_flit[c][s].opcode    = rsp_dn_op_e'(slice_rspd_opcode[s][c]);
      assign link_rspd_flit[c][s].txn_id    = slice_rspd_txn_id[s][c];
      assign link_rspd_flit[c][s].htid      = slice_rspd_htid[s][c];
      assign link_rspd_flit[c][s].ack_count = slice_rspd_ack_count[s][c];
      assign link_rspd_flit[c][s].state     = cache_state_e'(slice_rspd_state[s][c]);
      assign slice_rspd_credit[s][c]        = link_rspd_credit[c][s];

      assign slice_datu_valid[s][c]         = link_datu_valid[c][s];
      assign slice_datu_opcode[s][c]        = link_datu_flit[c][s].opcode;
      assign slice_datu_htid[s][c]          = link_datu_flit[c][s].htid;
      assign slice_datu_beat[s][c]          = link_datu_flit[c][s].beat;
      assign slice_datu_state[s][c]         = link_datu_flit[c][s].state;
      assign slice_datu_dirty[s][c]         = link_datu_flit[c][s].dirty;
      assign slice_datu_shared[s][c]        = link_datu_flit[c][s].shared;
      assign slice_datu_still_valid[s][c]   = link_datu_flit[c][s].still_valid;
      assign slice_datu_poison[s][c]        = link_datu_flit[c][s].poison;
      assign slice_datu_data[s][c]          = link_datu_flit[c][s].data;
      assign link_datu_credit[c][s]         = slice_datu_credit[s][c];

      assign link_datd_valid[c][s]          = slice_datd_valid[s][c];
      assign link_datd_flit[c][s].opcode    = dat_dn_op_e'(slice_datd_opcode[s][c]);
      assign link_datd_flit[c][s].txn_id    = slice_datd_txn_id[s][c];
      assign link_datd_flit[c][s].htid      = slice_datd_htid[s][c];
      assign link_datd_flit[c][s].beat      = slice_datd_beat[s][c];
      assign link_datd_flit[c][s].state     = cache_state_e'(slice_datd_state[s][c]);
      assign link_datd_flit[c][s].ack_count = slice_datd_ack_count[s][c];
      assign link_datd_flit[c][s].err       = slice_datd_err[s][c];
      assign link_datd_flit[c][s].poison    = slice_datd_poison[s][c];
      assign link_datd_flit[c][s].data      = slice_datd_data[s][c];
      assign slice_datd_credit[s][c]        = link_datd_credit[c][s];
    end
  end

  // ---------------------------------------------------------------------------
  // I/O PORT SPLITS
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_io_port
    axi_ax_t port_aw;
    axi_w_t  port_w;
    axi_ax_t port_ar;
    axi_r_t  port_r;

    assign port_aw.addr  = io_awaddr[p];
    assign port_aw.len   = io_awlen[p];
    assign port_aw.size  = io_awsize[p];
    assign port_aw.burst = io_awburst[p];
    assign port_aw.lock  = io_awlock[p];
    assign port_aw.cache = io_awcache[p];
    assign port_aw.prot  = io_awprot[p];

    assign port_w.data   = io_wdata[p];
    assign port_w.strb   = io_wstrb[p];
    assign port_w.last   = io_wlast[p];

    assign port_ar.addr  = io_araddr[p];
    assign port_ar.len   = io_arlen[p];
    assign port_ar.size  = io_arsize[p];
    assign port_ar.burst = io_arburst[p];
    assign port_ar.lock  = io_arlock[p];
    assign port_ar.cache = io_arcache[p];
    assign port_ar.prot  = io_arprot[p];

    assign io_rdata[p]   = port_r.data;
    assign io_rresp[p]   = port_r.resp;
    assign io_rlast[p]   = port_r.last;

    eh_io_split u_io_split (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_done (init_done),
        .io_awid   (io_awid[p]),
        .io_aw     (port_aw),
        .io_awvalid(io_awvalid[p]),
        .io_awready(io_awready[p]),
        .io_w      (port_w),
        .io_wvalid (io_wvalid[p]),
        .io_wready (io_wready[p]),
        .io_bid    (io_bid[p]),
        .io_bresp  (io_bresp[p]),
        .io_bvalid (io_bvalid[p]),
        .io_bready (io_bready[p]),
        .io_arid   (io_arid[p]),
        .io_ar     (port_ar),
        .io_arvalid(io_arvalid[p]),
        .io_arready(io_arready[p]),
        .io_rid    (io_rid[p]),
        .io_r      (port_r),
        .io_rvalid (io_rvalid[p]),
        .io_rready (io_rready[p]),
        .sl_awid   (split_io_awid[p]),
        .sl_aw     (split_io_aw[p]),
        .sl_awvalid(split_io_awvalid[p]),
        .sl_awready(split_io_awready[p]),
        .sl_w      (split_io_w[p]),
        .sl_wvalid (split_io_wvalid[p]),
        .sl_wready (split_io_wready[p]),
        .sl_bid    (split_io_bid[p]),
        .sl_bresp  (split_io_bresp[p]),
        .sl_bvalid (split_io_bvalid[p]),
        .sl_bready (split_io_bready[p]),
        .sl_arid   (split_io_arid[p]),
        .sl_ar     (split_io_ar[p]),
        .sl_arvalid(split_io_arvalid[p]),
        .sl_arready(split_io_arready[p]),
        .sl_rid    (split_io_rid[p]),
        .sl_r      (split_io_r[p]),
        .sl_rvalid (split_io_rvalid[p]),
        .sl_rready (split_io_rready[p])
    );

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_port
      assign slice_io_awid[s][p]    = split_io_awid[p][s];
      assign slice_io_awaddr[s][p]  = split_io_aw[p][s].addr;
      assign slice_io_awlen[s][p]   = split_io_aw[p][s].len;
      assign slice_io_awsize[s][p]  = split_io_aw[p][s].size;
      assign slice_io_awburst[s][p] = split_io_aw[p][s].burst;
      assign slice_io_awlock[s][p]  = split_io_aw[p][s].lock;
      assign slice_io_awcache[s][p] = split_io_aw[p][s].cache;
      assign slice_io_awprot[s][p]  = split_io_aw[p][s].prot;
      assign slice_io_awvalid[s][p] = split_io_awvalid[p][s];
      assign split_io_awready[p][s] = slice_io_awready[s][p];

      assign slice_io_wdata[s][p]   = split_io_w[p][s].data;
      assign slice_io_wstrb[s][p]   = split_io_w[p][s].strb;
      assign slice_io_wlast[s][p]   = split_io_w[p][s].last;
      assign slice_io_wvalid[s][p]  = split_io_wvalid[p][s];
      assign split_io_wready[p][s]  = slice_io_wready[s][p];

      assign split_io_bid[p][s]     = slice_io_bid[s][p];
      assign split_io_bresp[p][s]   = slice_io_bresp[s][p];
      assign split_io_bvalid[p][s]  = slice_io_bvalid[s][p];
      assign slice_io_bready[s][p]  = split_io_bready[p][s];

      assign slice_io_arid[s][p]    = split_io_arid[p][s];
      assign slice_io_araddr[s][p]  = split_io_ar[p][s].addr;
      assign slice_io_arlen[s][p]   = split_io_ar[p][s].len;
      assign slice_io_arsize[s][p]  = split_io_ar[p][s].size;
      assign slice_io_arburst[s][p] = split_io_ar[p][s].burst;
      assign slice_io_arlock[s][p]  = split_io_ar[p][s].lock;
      assign slice_io_arcache[s][p] = split_io_ar[p][s].cache;
      assign slice_io_arprot[s][p]  = split_io_ar[p][s].prot;
      assign slice_io_arvalid[s][p] = split_io_arvalid[p][s];
      assign split_io_arready[p][s] = slice_io_arready[s][p];

      assign split_io_rid[p][s]     = slice_io_rid[s][p];
      assign split_io_r[p][s].data  = slice_io_rdata[s][p];
      assign split_io_r[p][s].resp  = slice_io_rresp[s][p];
      assign split_io_r[p][s].last  = slice_io_rlast[s][p];
      assign split_io_rvalid[p][s]  = slice_io_rvalid[s][p];
      assign slice_io_rready[s][p]  = split_io_rready[p][s];
    end
  end

  // ---------------------------------------------------------------------------
  // SLICES
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    // memory channels of this slice as records
    assign slice_mem_aw[s].addr  = slice_mem_awaddr[s];
    assign slice_mem_aw[s].len   = slice_mem_awlen[s];
    assign slice_mem_aw[s].size  = slice_mem_awsize[s];
    assign slice_mem_aw[s].burst = slice_mem_awburst[s];
    assign slice_mem_aw[s].lock  = slice_mem_awlock[s];
    assign slice_mem_aw[s].cache = slice_mem_awcache[s];
    assign slice_mem_aw[s].prot  = slice_mem_awprot[s];

    assign slice_mem_w[s].data   = slice_mem_wdata[s];
    assign slice_mem_w[s].strb   = slice_mem_wstrb[s];
    assign slice_mem_w[s].last   = slice_mem_wlast[s];

    assign slice_mem_ar[s].addr  = slice_mem_araddr[s];
    assign slice_mem_ar[s].len   = slice_mem_arlen[s];
    assign slice_mem_ar[s].size  = slice_mem_arsize[s];
    assign slice_mem_ar[s].burst = slice_mem_arburst[s];
    assign slice_mem_ar[s].lock  = slice_mem_arlock[s];
    assign slice_mem_ar[s].cache = slice_mem_arcache[s];
    assign slice_mem_ar[s].prot  = slice_mem_arprot[s];

    assign slice_mem_rdata[s]    = slice_mem_r[s].data;
    assign slice_mem_rresp[s]    = slice_mem_r[s].resp;
    assign slice_mem_rlast[s]    = slice_mem_r[s].last;

    eh_home_node #(
        .NUM_CLUSTERS(NUM_CLUSTERS),
        .NUM_IO_PORTS(NUM_IO_PORTS),
        .SLICE       (s),
        .SCRUB_PERIOD_RESET(SCRUB_PERIOD_RESET)
    ) u_slice (
        .clk                (clk),
        .rst_n              (rst_n),
        .cl_req_valid       (slice_req_valid[s]),
        .cl_req_opcode      (slice_req_opcode[s]),
        .cl_req_txn_id      (slice_req_txn_id[s]),
        .cl_req_addr        (slice_req_addr[s]),
        .cl_req_allow_retry (slice_req_allow_retry[s]),
        .cl_req_atomic_op   (slice_req_atomic_op[s]),
        .cl_req_atomic_size (slice_req_atomic_size[s]),
        .cl_req_credit      (slice_req_credit[s]),
        .cl_snp_valid       (slice_snp_valid[s]),
        .cl_snp_opcode      (slice_snp_opcode[s]),
        .cl_snp_htid        (slice_snp_htid[s]),
        .cl_snp_line        (slice_snp_line[s]),
        .cl_snp_req_agent   (slice_snp_req_agent[s]),
        .cl_snp_req_txn     (slice_snp_req_txn[s]),
        .cl_snp_credit      (slice_snp_credit[s]),
        .cl_rspu_valid      (slice_rspu_valid[s]),
        .cl_rspu_opcode     (slice_rspu_opcode[s]),
        .cl_rspu_htid       (slice_rspu_htid[s]),
        .cl_rspu_held       (slice_rspu_held[s]),
        .cl_rspu_dirty      (slice_rspu_dirty[s]),
        .cl_rspu_fwd        (slice_rspu_fwd[s]),
        .cl_rspu_shared     (slice_rspu_shared[s]),
        .cl_rspu_credit     (slice_rspu_credit[s]),
        .cl_rspd_valid      (slice_rspd_valid[s]),
        .cl_rspd_opcode     (slice_rspd_opcode[s]),
        .cl_rspd_txn_id     (slice_rspd_txn_id[s]),
        .cl_rspd_htid       (slice_rspd_htid[s]),
        .cl_rspd_ack_count  (slice_rspd_ack_count[s]),
        .cl_rspd_state      (slice_rspd_state[s]),
        .cl_rspd_credit     (slice_rspd_credit[s]),
        .cl_datu_valid      (slice_datu_valid[s]),
        .cl_datu_opcode     (slice_datu_opcode[s]),
        .cl_datu_htid       (slice_datu_htid[s]),
        .cl_datu_beat       (slice_datu_beat[s]),
        .cl_datu_state      (slice_datu_state[s]),
        .cl_datu_dirty      (slice_datu_dirty[s]),
        .cl_datu_shared     (slice_datu_shared[s]),
        .cl_datu_still_valid(slice_datu_still_valid[s]),
        .cl_datu_poison     (slice_datu_poison[s]),
        .cl_datu_data       (slice_datu_data[s]),
        .cl_datu_credit     (slice_datu_credit[s]),
        .cl_datd_valid      (slice_datd_valid[s]),
        .cl_datd_opcode     (slice_datd_opcode[s]),
        .cl_datd_txn_id     (slice_datd_txn_id[s]),
        .cl_datd_htid       (slice_datd_htid[s]),
        .cl_datd_beat       (slice_datd_beat[s]),
        .cl_datd_state      (slice_datd_state[s]),
        .cl_datd_ack_count  (slice_datd_ack_count[s]),
        .cl_datd_err        (slice_datd_err[s]),
        .cl_datd_poison     (slice_datd_poison[s]),
        .cl_datd_data       (slice_datd_data[s]),
        .cl_datd_credit     (slice_datd_credit[s]),
        .io_awid            (slice_io_awid[s]),
        .io_awaddr          (slice_io_awaddr[s]),
        .io_awlen           (slice_io_awlen[s]),
        .io_awsize          (slice_io_awsize[s]),
        .io_awburst         (slice_io_awburst[s]),
        .io_awlock          (slice_io_awlock[s]),
        .io_awcache         (slice_io_awcache[s]),
        .io_awprot          (slice_io_awprot[s]),
        .io_awvalid         (slice_io_awvalid[s]),
        .io_awready         (slice_io_awready[s]),
        .io_wdata           (slice_io_wdata[s]),
        .io_wstrb           (slice_io_wstrb[s]),
        .io_wlast           (slice_io_wlast[s]),
        .io_wvalid          (slice_io_wvalid[s]),
        .io_wready          (slice_io_wready[s]),
        .io_bid             (slice_io_bid[s]),
        .io_bresp           (slice_io_bresp[s]),
        .io_bvalid          (slice_io_bvalid[s]),
        .io_bready          (slice_io_bready[s]),
        .io_arid            (slice_io_arid[s]),
        .io_araddr          (slice_io_araddr[s]),
        .io_arlen           (slice_io_arlen[s]),
        .io_arsize          (slice_io_arsize[s]),
        .io_arburst         (slice_io_arburst[s]),
        .io_arlock          (slice_io_arlock[s]),
        .io_arcache         (slice_io_arcache[s]),
        .io_arprot          (slice_io_arprot[s]),
        .io_arvalid         (slice_io_arvalid[s]),
        .io_arready         (slice_io_arready[s]),
        .io_rid             (slice_io_rid[s]),
        .io_rdata           (slice_io_rdata[s]),
        .io_rresp           (slice_io_rresp[s]),
        .io_rlast           (slice_io_rlast[s]),
        .io_rvalid          (slice_io_rvalid[s]),
        .io_rready          (slice_io_rready[s]),
        .mem_awid           (slice_mem_awid[s]),
        .mem_awaddr         (slice_mem_awaddr[s]),
        .mem_awlen          (slice_mem_awlen[s]),
        .mem_awsize         (slice_mem_awsize[s]),
        .mem_awburst        (slice_mem_awburst[s]),
        .mem_awlock         (slice_mem_awlock[s]),
        .mem_awcache        (slice_mem_awcache[s]),
        .mem_awprot         (slice_mem_awprot[s]),
        .mem_awvalid        (slice_mem_awvalid[s]),
        .mem_awready        (slice_mem_awready[s]),
        .mem_wdata          (slice_mem_wdata[s]),
        .mem_wstrb          (slice_mem_wstrb[s]),
        .mem_wlast          (slice_mem_wlast[s]),
        .mem_wuser          (slice_mem_wuser[s]),
        .mem_wvalid         (slice_mem_wvalid[s]),
        .mem_wready         (slice_mem_wready[s]),
        .mem_bid            (slice_mem_bid[s]),
        .mem_bresp          (slice_mem_bresp[s]),
        .mem_bvalid         (slice_mem_bvalid[s]),
        .mem_bready         (slice_mem_bready[s]),
        .mem_arid           (slice_mem_arid[s]),
        .mem_araddr         (slice_mem_araddr[s]),
        .mem_arlen          (slice_mem_arlen[s]),
        .mem_arsize         (slice_mem_arsize[s]),
        .mem_arburst        (slice_mem_arburst[s]),
        .mem_arlock         (slice_mem_arlock[s]),
        .mem_arcache        (slice_mem_arcache[s]),
        .mem_arprot         (slice_mem_arprot[s]),
        .mem_arvalid        (slice_mem_arvalid[s]),
        .mem_arready        (slice_mem_arready[s]),
        .mem_rid            (slice_mem_rid[s]),
        .mem_rdata          (slice_mem_rdata[s]),
        .mem_rresp          (slice_mem_rresp[s]),
        .mem_rlast          (slice_mem_rlast[s]),
        .mem_ruser          (slice_mem_ruser[s]),
        .mem_rvalid         (slice_mem_rvalid[s]),
        .mem_rready         (slice_mem_rready[s]),
        .apb_psel           (slice_apb_psel[s]),
        .apb_penable        (slice_apb_penable[s]),
        .apb_pwrite         (slice_apb_pwrite[s]),
        .apb_paddr          (slice_apb_paddr[s]),
        .apb_pwdata         (slice_apb_pwdata[s]),
        .apb_pstrb          (slice_apb_pstrb[s]),
        .apb_pprot          (slice_apb_pprot[s]),
        .apb_prdata         (slice_apb_prdata[s]),
        .apb_pready         (slice_apb_pready[s]),
        .apb_pslverr        (slice_apb_pslverr[s]),
        .irq_ce             (slice_irq_ce[s]),
        .irq_ue             (slice_irq_ue[s]),
        .irq_fence          (slice_irq_fence[s]),
        .init_done          (slice_init_done[s]),
        .cl_fenced          (slice_fenced[s]),
        .peer_fenced        (slice_fenced[NUM_SLICES-1-s]),
        .readmit_armed      (slice_readmit_armed[s]),
        .peer_readmit_armed (slice_readmit_armed[NUM_SLICES-1-s])
    );
  end

  // ---------------------------------------------------------------------------
  // MEMORY MERGE
  // ---------------------------------------------------------------------------
  eh_mem_merge u_mem_merge (
      .clk        (clk),
      .rst_n      (rst_n),
      .sl_awid    (slice_mem_awid),
      .sl_aw      (slice_mem_aw),
      .sl_awvalid (slice_mem_awvalid),
      .sl_awready (slice_mem_awready),
      .sl_w       (slice_mem_w),
      .sl_wuser   (slice_mem_wuser),
      .sl_wvalid  (slice_mem_wvalid),
      .sl_wready  (slice_mem_wready),
      .sl_bid     (slice_mem_bid),
      .sl_bresp   (slice_mem_bresp),
      .sl_bvalid  (slice_mem_bvalid),
      .sl_bready  (slice_mem_bready),
      .sl_arid    (slice_mem_arid),
      .sl_ar      (slice_mem_ar),
      .sl_arvalid (slice_mem_arvalid),
      .sl_arready (slice_mem_arready),
      .sl_rid     (slice_mem_rid),
      .sl_r       (slice_mem_r),
      .sl_ruser   (slice_mem_ruser),
      .sl_rvalid  (slice_mem_rvalid),
      .sl_rready  (slice_mem_rready),
      .mem_awid   (mem_awid),
      .mem_aw     (merged_aw),
      .mem_awvalid(mem_awvalid),
      .mem_awready(mem_awready),
      .mem_w      (merged_w),
      .mem_wuser  (mem_wuser),
      .mem_wvalid (mem_wvalid),
      .mem_wready (mem_wready),
      .mem_bid    (mem_bid),
      .mem_bresp  (mem_bresp),
      .mem_bvalid (mem_bvalid),
      .mem_bready (mem_bready),
      .mem_arid   (mem_arid),
      .mem_ar     (merged_ar),
      .mem_arvalid(mem_arvalid),
      .mem_arready(mem_arready),
      .mem_rid    (mem_rid),
      .mem_r      (merged_r),
      .mem_ruser  (mem_ruser),
      .mem_rvalid (mem_rvalid),
      .mem_rready (mem_rready)
  );

  assign mem_awaddr    = merged_aw.addr;
  assign mem_awlen     = merged_aw.len;
  assign mem_awsize    = merged_aw.size;
  assign mem_awburst   = merged_aw.burst;
  assign mem_awlock    = merged_aw.lock;
  assign mem_awcache   = merged_aw.cache;
  assign mem_awprot    = merged_aw.prot;

  assign mem_wdata     = merged_w.data;
  assign mem_wstrb     = merged_w.strb;
  assign mem_wlast     = merged_w.last;

  assign mem_araddr    = merged_ar.addr;
  assign mem_arlen     = merged_ar.len;
  assign mem_arsize    = merged_ar.size;
  assign mem_arburst   = merged_ar.burst;
  assign mem_arlock    = merged_ar.lock;
  assign mem_arcache   = merged_ar.cache;
  assign mem_arprot    = merged_ar.prot;

  assign merged_r.data = mem_rdata;
  assign merged_r.resp = mem_rresp;
  assign merged_r.last = mem_rlast;

  // ---------------------------------------------------------------------------
  // REGISTERS AND INTERRUPTS
  // ---------------------------------------------------------------------------
  eh_apb_split u_apb_split (
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .sl_psel    (slice_apb_psel),
      .sl_penable (slice_apb_penable),
      .sl_pwrite  (slice_apb_pwrite),
      .sl_paddr   (slice_apb_paddr),
      .sl_pwdata  (slice_apb_pwdata),
      .sl_pstrb   (slice_apb_pstrb),
      .sl_pprot   (slice_apb_pprot),
      .sl_prdata  (slice_apb_prdata),
      .sl_pready  (slice_apb_pready),
      .sl_pslverr (slice_apb_pslverr)
  );

  assign irq_ce    = |slice_irq_ce;
  assign irq_ue    = |slice_irq_ue;
  assign irq_fence = |slice_irq_fence;

endmodule
