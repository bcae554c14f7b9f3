// I/O coherence bridge: AXI4 slave ports turned into line requests, with the shared line buffer paths.
module eh_io_bridge
  import eh_pkg::*;
  import eh_io_pkg::*;
#(
    parameter int unsigned NUM_IO_PORTS = 2
) (
    input logic              clk,
    input logic              rst_n,
          eh_alloc_if.init   init,
          eh_io_if.bridge    io,
          eh_lb_wr_if.writer lbw,
          eh_lb_rd_if.reader lbr,
          eh_upev_if.sink    up,
          eh_mask_if.store   mask,

    // AXI4 SLAVES
    input  logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_awid,
    input  logic [NUM_IO_PORTS-1:0][  ADDR_W-1:0] io_awaddr,
    input  logic [NUM_IO_PORTS-1:0][         7:0] io_awlen,
    input  logic [NUM_IO_PORTS-1:0][         2:0] io_awsize,
    input  logic [NUM_IO_PORTS-1:0][         1:0] io_awburst,
    input  logic [NUM_IO_PORTS-1:0]               io_awlock,
    input  logic [NUM_IO_PORTS-1:0][         3:0] io_awcache,
    input  logic [NUM_IO_PORTS-1:0][         2:0] io_awprot,
    input  logic [NUM_IO_PORTS-1:0]               io_awvalid,
    output logic [NUM_IO_PORTS-1:0]               io_awready,
    input  logic [NUM_IO_PORTS-1:0][  DATA_W-1:0] io_wdata,
    input  logic [NUM_IO_PORTS-1:0][  STRB_W-1:0] io_wstrb,
    input  logic [NUM_IO_PORTS-1:0]               io_wlast,
    input  logic [NUM_IO_PORTS-1:0]               io_wvalid,
    output logic [NUM_IO_PORTS-1:0]               io_wready,
    output logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_bid,
    output logic [NUM_IO_PORTS-1:0][         1:0] io_bresp,
    output logic [NUM_IO_PORTS-1:0]               io_bvalid,
    input  logic [NUM_IO_PORTS-1:0]               io_bready,
    input  logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_arid,
    input  logic [NUM_IO_PORTS-1:0][  ADDR_W-1:0] io_araddr,
    input  logic [NUM_IO_PORTS-1:0][         7:0] io_arlen,
    input  logic [NUM_IO_PORTS-1:0][         2:0] io_arsize,
    input  logic [NUM_IO_PORTS-1:0][         1:0] io_arburst,
    input  logic [NUM_IO_PORTS-1:0]               io_arlock,
    input  logic [NUM_IO_PORTS-1:0][         3:0] io_arcache,
    input  logic [NUM_IO_PORTS-1:0][         2:0] io_arprot,
    input  logic [NUM_IO_PORTS-1:0]               io_arvalid,
    output logic [NUM_IO_PORTS-1:0]               io_arready,
    output logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] io_rid,
    output logic [NUM_IO_PORTS-1:0][  DATA_W-1:0] io_rdata,
    output logic [NUM_IO_PORTS-1:0][         1:0] io_rresp,
    output logic [NUM_IO_PORTS-1:0]               io_rlast,
    output logic [NUM_IO_PORTS-1:0]               io_rvalid,
    input  logic [NUM_IO_PORTS-1:0]               io_rready
);

  localparam int unsigned FIRST_AGENT = NUM_AGENTS - NUM_IO_PORTS;

  logic [NUM_IO_PORTS-1:0]              wbeat_valid;
  logic [NUM_IO_PORTS-1:0]              wbeat_ready;
  logic [NUM_IO_PORTS-1:0][  TRK_W-1:0] wbeat_trk;
  logic [NUM_IO_PORTS-1:0][ BEAT_W-1:0] wbeat_idx;
  logic [NUM_IO_PORTS-1:0][ DATA_W-1:0] wbeat_data;
  logic [NUM_IO_PORTS-1:0][ STRB_W-1:0] wbeat_strb;
  logic [NUM_IO_PORTS-1:0]              wbeat_poison;
  logic [NUM_IO_PORTS-1:0]              wbeat_last;
  logic [NUM_IO_PORTS-1:0]              wgrant;
  logic [NUM_IO_PORTS-1:0]              rbeat_valid;
  logic [NUM_IO_PORTS-1:0]              rbeat_grant;
  logic [NUM_IO_PORTS-1:0][  TRK_W-1:0] rbeat_trk;
  logic [NUM_IO_PORTS-1:0][ BEAT_W-1:0] rbeat_idx;
  logic [NUM_IO_PORTS-1:0]              rgrant;
  logic [NUM_IO_PORTS-1:0][NUM_TRK-1:0] rdata_taken;
  logic [     NUM_TRK-1:0]              wdata_done_q;
  logic [     NUM_TRK-1:0]              owner_data_q;
  logic                                 wr_last;
  logic [      STRB_W-1:0]              wr_strb;
  logic                                 unused_axi;

  // Lock, cache and protection attributes do not change how a line is handled, and WLAST follows from AWLEN.
  assign unused_axi = ^{io_awlock, io_awcache, io_awprot, io_wlast, io_arlock, io_arcache, io_arprot};

  // PORTS
  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_port
    eh_io_port #(
        .AGENT(FIRST_AGENT + p)
    ) u_port (
        .clk         (clk),
        .rst_n       (rst_n),
        .init_done   (init.init_done),
        .awid        (io_awid[p]),
        .awaddr      (io_awaddr[p]),
        .awlen       (io_awlen[p]),
        .awsize      (io_awsize[p]),
        .awburst     (io_awburst[p]),
        .awvalid     (io_awvalid[p]),
        .awready     (io_awready[p]),
        .wdata       (io_wdata[p]),
        .wstrb       (io_wstrb[p]),
        .wvalid      (io_wvalid[p]),
        .wready      (io_wready[p]),
        .bid         (io_bid[p]),
        .bresp       (io_bresp[p]),
        .bvalid      (io_bvalid[p]),
        .bready      (io_bready[p]),
        .arid        (io_arid[p]),
        .araddr      (io_araddr[p]),
        .arlen       (io_arlen[p]),
        .arsize      (io_arsize[p]),
        .arburst     (io_arburst[p]),
        .arvalid     (io_arvalid[p]),
        .arready     (io_arready[p]),
        .rid         (io_rid[p]),
        .rdata       (io_rdata[p]),
        .rresp       (io_rresp[p]),
        .rlast       (io_rlast[p]),
        .rvalid      (io_rvalid[p]),
        .rready      (io_rready[p]),
        .req_valid   (io.req_valid[p]),
        .req_ready   (io.req_ready[p]),
        .req         (io.req[p]),
        .alloc_valid (io.alloc_valid[p]),
        .alloc_trk   (io.alloc_trk[p]),
        .ordered     (io.ordered),
        .wr_resp     (io.wr_resp),
        .wr_err      (io.wr_err),
        .rdata_ready (io.rdata_ready),
        .rdata_taken (rdata_taken[p]),
        .owner_data  (owner_data_q),
        .wbeat_valid (wbeat_valid[p]),
        .wbeat_ready (wbeat_ready[p]),
        .wbeat_trk   (wbeat_trk[p]),
        .wbeat_idx   (wbeat_idx[p]),
        .wbeat_data  (wbeat_data[p]),
        .wbeat_strb  (wbeat_strb[p]),
        .wbeat_poison(wbeat_poison[p]),
        .wbeat_last  (wbeat_last[p]),
        .rbeat_valid (rbeat_valid[p]),
        .rbeat_grant (rbeat_grant[p]),
        .rbeat_trk   (rbeat_trk[p]),
        .rbeat_idx   (rbeat_idx[p]),
        .lb_rvalid   (lbr.rvalid),
        .lb_rdata    (lbr.rdata),
        .lb_rpoison  (lbr.rpoison)
    );
  end

  // LINE BUFFER WRITES
  eh_io_rr_arb #(
      .N(NUM_IO_PORTS)
  ) u_warb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(wbeat_valid),
      .taken  (lbw.ready),
      .grant  (wgrant)
  );

  always_comb begin
    lbw.valid  = 1'b0;
    lbw.trk    = '0;
    lbw.beat   = '0;
    lbw.data   = '0;
    lbw.poison = 1'b0;
    wr_strb    = '0;
    wr_last    = 1'b0;
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      if (wgrant[p] && wbeat_valid[p]) begin
        lbw.valid  = 1'b1;
        lbw.trk    = wbeat_trk[p];
        lbw.beat   = wbeat_idx[p];
        lbw.data   = wbeat_data[p];
        lbw.poison = wbeat_poison[p];
        wr_strb    = wbeat_strb[p];
        wr_last    = wbeat_last[p];
      end
    end
  end

  assign wbeat_ready = lbw.ready ? (wgrant & wbeat_valid) : '0;

  // The engine may read the slot from the cycle after this pulse, when the last beat is written.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdata_done_q <= '0;
    end else begin
      wdata_done_q <= '0;
      if (lbw.valid && lbw.ready && wr_last) begin
        wdata_done_q[lbw.trk] <= 1'b1;
      end
    end
  end

  assign io.wdata_done = wdata_done_q;

  // BYTE MASKS
  eh_io_mask u_mask (
      .clk     (clk),
      .wr_valid(lbw.valid && lbw.ready),
      .wr_trk  (lbw.trk),
      .wr_beat (lbw.beat),
      .wr_strb (wr_strb),
      .rd      (mask)
  );

  // OWNER DATA
  // The owner's last SnpRespData beat is in the slot. Registering the pulse lines it up with the engine's
  // order pulse, which follows the beat by a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_data_q <= '0;
    end else begin
      owner_data_q <= '0;
      for (int l = 0; l < up.LANES; l++) begin
        if (up.dat_valid[l] && up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA
            && up.dat_hdr[l].beat == BEAT_W'(BEATS - 1)) begin
          owner_data_q[up.dat_hdr[l].htid] <= 1'b1;
        end
      end
    end
  end

  // LINE BUFFER READS
  eh_io_rr_arb #(
      .N(NUM_IO_PORTS)
  ) u_rarb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(rbeat_valid),
      .taken  (lbr.ready),
      .grant  (rgrant)
  );

  always_comb begin
    lbr.valid   = 1'b0;
    lbr.trk     = '0;
    lbr.beat    = '0;
    lbr.nocheck = 1'b0;
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      if (rgrant[p] && rbeat_valid[p]) begin
        lbr.valid = 1'b1;
        lbr.trk   = rbeat_trk[p];
        lbr.beat  = rbeat_idx[p];
      end
    end
  end

  assign rbeat_grant = lbr.ready ? (rgrant & rbeat_valid) : '0;

  // TRACKER EVENTS
  always_comb begin
    io.rdata_taken = '0;
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      io.rdata_taken = io.rdata_taken | rdata_taken[p];
    end
  end

endmodule
