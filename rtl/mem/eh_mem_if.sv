// Memory interface: AXI4 master for line reads into, and line writes from, the tracker slots.
module eh_mem_if
  import eh_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eh_alloc_if.init   init,
          eh_memreq_if.mem   req,
          eh_lb_wr_if.writer lbw,
          eh_lb_rd_if.reader lbr,
          eh_err_if.mem      err,
          eh_mask_if.reader  mask,

    // AXI4 MASTER
    output logic [MEM_ID_W-1:0] mem_awid,
    output logic [ADDR_W-1:0] mem_awaddr,
    output logic [7:0] mem_awlen,
    output logic [2:0] mem_awsize,
    output logic [1:0] mem_awburst,
    output logic mem_awlock,
    output logic [3:0] mem_awcache,
    output logic [2:0] mem_awprot,
    output logic mem_awvalid,
    input logic mem_awready,
    output logic [DATA_W-1:0] mem_wdata,
    output logic [STRB_W-1:0] mem_wstrb,
    output logic mem_wlast,
    output logic mem_wuser,
    output logic mem_wvalid,
    input logic mem_wready,
    input logic [MEM_ID_W-1:0] mem_bid,
    input logic [1:0] mem_bresp,
    input logic mem_bvalid,
    output logic mem_bready,
    output logic [MEM_ID_W-1:0] mem_arid,
    output logic [ADDR_W-1:0] mem_araddr,
    output logic [7:0] mem_arlen,
    output logic [2:0] mem_arsize,
    output logic [1:0] mem_arburst,
    output logic mem_arlock,
    output logic [3:0] mem_arcache,
    output logic [2:0] mem_arprot,
    output logic mem_arvalid,
    input logic mem_arready,
    input logic [MEM_ID_W-1:0] mem_rid,
    input logic [DATA_W-1:0] mem_rdata,
    input logic [1:0] mem_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic mem_rlast,  // beats are counted per ID, the checker compares RLAST
    /* verilator lint_on UNUSEDSIGNAL */
    input logic mem_ruser,
    input logic mem_rvalid,
    output logic mem_rready
);

  // ---------------------------------------------------------------------------
  // BURST CONSTANTS
  // ---------------------------------------------------------------------------
  localparam logic [7:0] BURST_LEN = 8'(BEATS - 1);
  localparam logic [2:0] BURST_SIZE = 3'($clog2(STRB_W));
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic LOCK_NORMAL = 1'b0;
  localparam logic [3:0] CACHE_NORMAL_NONCACHEABLE_BUFFERABLE = 4'b0011;
  localparam logic [2:0] PROT_DATA_SECURE_UNPRIVILEGED = 3'b000;

  assign mem_arlen   = BURST_LEN;
  assign mem_arsize  = BURST_SIZE;
  assign mem_arburst = BURST_INCR;
  assign mem_arlock  = LOCK_NORMAL;
  assign mem_arcache = CACHE_NORMAL_NONCACHEABLE_BUFFERABLE;
  assign mem_arprot  = PROT_DATA_SECURE_UNPRIVILEGED;
  assign mem_awlen   = BURST_LEN;
  assign mem_awsize  = BURST_SIZE;
  assign mem_awburst = BURST_INCR;
  assign mem_awlock  = LOCK_NORMAL;
  assign mem_awcache = CACHE_NORMAL_NONCACHEABLE_BUFFERABLE;
  assign mem_awprot  = PROT_DATA_SECURE_UNPRIVILEGED;

  // ---------------------------------------------------------------------------
  // READS
  // ---------------------------------------------------------------------------
  eh_mem_rd u_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init.init_done),
      .rd_valid      (req.rd_valid),
      .rd_trk        (req.rd_trk),
      .rd_line       (req.rd_line),
      .rd_done       (req.rd_done),
      .rd_done_trk   (req.rd_done_trk),
      .rd_done_poison(req.rd_done_poison),
      .lbw_valid     (lbw.valid),
      .lbw_trk       (lbw.trk),
      .lbw_beat      (lbw.beat),
      .lbw_data      (lbw.data),
      .lbw_poison    (lbw.poison),
      .mem_poison    (err.mem_poison),
      .mem_poison_trk(err.mem_poison_trk),
      .mem_arid      (mem_arid),
      .mem_araddr    (mem_araddr),
      .mem_arvalid   (mem_arvalid),
      .mem_arready   (mem_arready),
      .mem_rid       (mem_rid),
      .mem_rdata     (mem_rdata),
      .mem_rresp     (mem_rresp),
      .mem_ruser     (mem_ruser),
      .mem_rvalid    (mem_rvalid),
      .mem_rready    (mem_rready)
  );

  // ---------------------------------------------------------------------------
  // WRITES
  // ---------------------------------------------------------------------------
  eh_mem_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .init_done  (init.init_done),
      .wr_valid   (req.wr_valid),
      .wr_ready   (req.wr_ready),
      .wr_trk     (req.wr_trk),
      .wr_line    (req.wr_line),
      .wr_poison  (req.wr_poison),
      .wr_poison_beats(req.wr_poison_beats),
      .wr_masked  (req.wr_masked),
      .wr_done    (req.wr_done),
      .wr_done_trk(req.wr_done_trk),
      .wr_done_err(req.wr_done_err),
      .lbr_valid  (lbr.valid),
      .lbr_ready  (lbr.ready),
      .lbr_trk    (lbr.trk),
      .lbr_beat   (lbr.beat),
      .lbr_nocheck(lbr.nocheck),
      .lbr_rvalid (lbr.rvalid),
      .lbr_rdata  (lbr.rdata),
      .lbr_rpoison(lbr.rpoison),
      .mask_trk   (mask.trk),
      .mask_beat  (mask.beat),
      .mask_strb  (mask.strb),
      .mem_awid   (mem_awid),
      .mem_awaddr (mem_awaddr),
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
      .mem_bready (mem_bready)
  );

endmodule
