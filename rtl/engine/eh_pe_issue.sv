// Posting of snoops, downstream messages and memory requests, one of each a cycle.
module eh_pe_issue
  import eh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input trk_req_t [NUM_TRK-1:0] entry,

    // SNOOPS
    input  logic    [NUM_TRK-1:0]                   snp_req,
    input  snp_op_e [NUM_TRK-1:0]                   snp_op,
    input  logic    [NUM_TRK-1:0][MAX_CLUSTERS-1:0] snp_targets,
    output logic    [NUM_TRK-1:0]                   snp_grant,

    // DOWNSTREAM MESSAGES
    input  logic         [NUM_TRK-1:0]                dn_req,
    input  dn_kind_e     [NUM_TRK-1:0]                dn_kind,
    input  cache_state_e [NUM_TRK-1:0]                dn_state,
    input  logic         [NUM_TRK-1:0][ACK_CNT_W-1:0] dn_ack,
    output logic         [NUM_TRK-1:0]                dn_grant,

    // MEMORY
    input  logic                   f2_rd_valid,
    input  logic [      TRK_W-1:0] f2_rd_trk,
    input  logic [LINE_ADDR_W-1:0] f2_rd_line,
    input  logic [    NUM_TRK-1:0] rd_req,
    output logic [    NUM_TRK-1:0] rd_grant,
    input  logic [    NUM_TRK-1:0] wr_req,
    input  logic [    NUM_TRK-1:0] wr_masked,
    output logic [    NUM_TRK-1:0] wr_grant,

    eh_snp_if.engine    snp,
    eh_dnmsg_if.source  dn,
    eh_memreq_if.engine mem
);

  // ---------------------------------------------------------------------------
  // SNOOPS
  // ---------------------------------------------------------------------------
  // A multicast is offered only when all its queues have room, so an offer is always taken.
  logic [NUM_TRK-1:0] snp_ready;
  logic               snp_any;
  logic [NUM_TRK-1:0] snp_pick;
  logic [  TRK_W-1:0] snp_index;

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_snp_ready
    assign snp_ready[t] = snp_req[t] && ((snp_targets[t] & ~snp.room) == '0);
  end

  eh_rr_arb #(
      .N(NUM_TRK)
  ) u_snp_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (snp_ready),
      .accept(snp_any),
      .any   (snp_any),
      .grant (snp_pick),
      .index (snp_index)
  );

  assign snp.valid     = snp_any;
  assign snp.trk       = snp_index;
  assign snp.opcode    = snp_op[snp_index];
  assign snp.targets   = snp_targets[snp_index];
  assign snp.line      = line_of(entry[snp_index].addr);
  assign snp.req_agent = entry[snp_index].agent;
  assign snp.req_txn   = entry[snp_index].txn_id;
  assign snp_grant     = snp_any ? snp_pick : '0;

  // ---------------------------------------------------------------------------
  // DOWNSTREAM MESSAGES
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0] dn_ready;
  logic               dn_any;
  logic [NUM_TRK-1:0] dn_pick;
  logic [  TRK_W-1:0] dn_index;

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_dn_ready
    assign dn_ready[t] = dn_req[t] && dn.room[entry[t].agent[2:0]];
  end

  eh_rr_arb #(
      .N(NUM_TRK)
  ) u_dn_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (dn_ready),
      .accept(dn_any),
      .any   (dn_any),
      .grant (dn_pick),
      .index (dn_index)
  );

  always_comb begin
    dn.msg           = '0;
    dn.msg.kind      = dn_kind[dn_index];
    dn.msg.txn_id    = entry[dn_index].txn_id;
    dn.msg.trk       = dn_index;
    dn.msg.ack_count = dn_ack[dn_index];
    dn.msg.state     = dn_state[dn_index];
    dn.msg.err       = dn_kind[dn_index] == DN_ATOMIC_DATA;
  end

  assign dn.valid   = dn_any;
  assign dn.cluster = entry[dn_index].agent[2:0];
  assign dn_grant   = dn_any ? dn_pick : '0;

  // ---------------------------------------------------------------------------
  // MEMORY READS
  // ---------------------------------------------------------------------------
  // The F2 read has the port whenever it issues, later reads take the cycles it leaves.
  logic               rd_any;
  logic [NUM_TRK-1:0] rd_pick;
  logic [  TRK_W-1:0] rd_index;

  eh_rr_arb #(
      .N(NUM_TRK)
  ) u_rd_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rd_req),
      .accept(!f2_rd_valid),
      .any   (rd_any),
      .grant (rd_pick),
      .index (rd_index)
  );

  assign mem.rd_valid = f2_rd_valid || rd_any;
  assign mem.rd_trk   = f2_rd_valid ? f2_rd_trk : rd_index;
  assign mem.rd_line  = f2_rd_valid ? f2_rd_line : line_of(entry[rd_index].addr);
  assign rd_grant     = (rd_any && !f2_rd_valid) ? rd_pick : '0;

  // ---------------------------------------------------------------------------
  // MEMORY WRITES
  // ---------------------------------------------------------------------------
  // An offer that was not taken stays on the port unchanged until it is.
  logic               wr_hold;
  logic [NUM_TRK-1:0] wr_hold_pick;
  logic [NUM_TRK-1:0] wr_offer;
  logic               wr_any;
  logic [NUM_TRK-1:0] wr_pick;
  logic [  TRK_W-1:0] wr_index;

  assign wr_offer = wr_hold ? wr_hold_pick : wr_req;

  eh_rr_arb #(
      .N(NUM_TRK)
  ) u_wr_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (wr_offer),
      .accept(mem.wr_ready),
      .any   (wr_any),
      .grant (wr_pick),
      .index (wr_index)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_hold      <= 1'b0;
      wr_hold_pick <= '0;
    end else begin
      wr_hold      <= wr_any && !mem.wr_ready;
      wr_hold_pick <= wr_pick;
    end
  end

  assign mem.wr_valid  = wr_any;
  assign mem.wr_trk    = wr_index;
  assign mem.wr_line   = line_of(entry[wr_index].addr);
  assign mem.wr_masked = wr_masked[wr_index];
  assign mem.wr_poison = 1'b0;
  assign wr_grant      = (wr_any && mem.wr_ready) ? wr_pick : '0;

endmodule
