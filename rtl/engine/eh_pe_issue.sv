// Posting of snoops, downstream messages and memory requests, one of each a cycle.
module eh_pe_issue
  import eh_pkg::*;
  import eh_pe_pkg::*;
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
    input  logic         [NUM_TRK-1:0]                dn_main,
    input  dn_kind_e     [NUM_TRK-1:0]                dn_kind,
    input  cache_state_e [NUM_TRK-1:0]                dn_state,
    input  logic         [NUM_TRK-1:0][ACK_CNT_W-1:0] dn_ack,
    input  logic         [NUM_TRK-1:0][    BEATS-1:0] dn_poison,      // beats sent poisoned, any for AtomicData
    input  logic         [NUM_TRK-1:0]                dn_err,         // AtomicData: misaligned
    input  logic         [NUM_TRK-1:0][         63:0] dn_value,       // AtomicData: old value
    input  logic         [NUM_TRK-1:0]                dn_old_poison,  // AtomicData: old value poisoned
    output logic         [NUM_TRK-1:0]                dn_grant,
    output logic         [NUM_TRK-1:0]                dn_grant_main,

    // MEMORY
    input  logic                   f2_rd_valid,
    input  logic [      TRK_W-1:0] f2_rd_trk,
    input  logic [LINE_ADDR_W-1:0] f2_rd_line,
    input  logic [    NUM_TRK-1:0] rd_req,
    output logic [    NUM_TRK-1:0] rd_grant,
    input  logic [    NUM_TRK-1:0] wr_req,
    input  logic [    NUM_TRK-1:0] wr_masked,
    input  logic [    NUM_TRK-1:0] wr_poison,
    input  logic [    NUM_TRK-1:0][BEATS-1:0] wr_poison_beats,
    output logic [    NUM_TRK-1:0] wr_grant,

    // LOST LINES
    input  logic [    NUM_TRK-1:0] lost_req,
    output logic [    NUM_TRK-1:0] lost_grant,
    output logic                   lost,
    output logic [LINE_ADDR_W-1:0] lost_line,

    eh_snp_if.engine    snp,
    eh_dnmsg_if.source  dn,
    eh_memreq_if.engine mem
);

  // ---------------------------------------------------------------------------
  // SNOOPS
  // ---------------------------------------------------------------------------
  // A snoop is chosen into an offer register and goes out in the next cycle if every target queue still
  // has room. An offer that finds a queue full is dropped and the choice is made again. The offered
  // tracker is kept out of the next choice whether it went out or not, because a posted request still shows
  // the snoop just sent, and this keeps the post's room check off the choice. The round-robin pointer moves
  // on the post, so the queue count never reaches the pointer in one cycle.
  logic     [     NUM_TRK-1:0] snp_ready;
  logic     [     NUM_TRK-1:0] snp_open;
  logic     [     NUM_TRK-1:0] snp_after_q;
  logic     [     NUM_TRK-1:0] snp_pick;
  logic                        snp_any;
  snp_op_e                     snp_op_sel;
  logic     [MAX_CLUSTERS-1:0] snp_targets_sel;
  trk_req_t                    snp_entry;
  logic                        snp_offer_q;
  logic     [     NUM_TRK-1:0] snp_offer_pick_q;
  logic     [       TRK_W-1:0] snp_offer_trk_q;
  snp_op_e                     snp_offer_op_q;
  logic     [MAX_CLUSTERS-1:0] snp_offer_targets_q;
  logic     [ LINE_ADDR_W-1:0] snp_offer_line_q;
  logic     [     AGENT_W-1:0] snp_offer_agent_q;
  logic     [       TXN_W-1:0] snp_offer_txn_q;
  logic                        snp_post;

  // The pick reads whether each tracker's targets had room in the cycle before, to keep the fence state,
  // the snoop queue counts and the target compare off the offer path. Targets loaded in that cycle are
  // not seen yet. The post still checks the room of its own cycle, so a stale fit only costs a dropped
  // offer, and a stale miss a cycle.
  logic [NUM_TRK-1:0] snp_fits_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_fits_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TRK; t++) begin
        snp_fits_q[t] <= (snp_targets[t] & ~snp.room) == '0;
      end
    end
  end

  assign snp_ready = snp_req & snp_fits_q;

  assign snp_post = snp_offer_q && ((snp_offer_targets_q & ~snp.room) == '0);
  // the pick register is all zero whenever no offer is loaded
  assign snp_open = snp_ready & ~snp_offer_pick_q;
  assign snp_any  = snp_open != '0;
  assign snp_pick = rr_pick(snp_open, snp_after_q);

  always_comb begin
    snp_op_sel      = snp_op_e'('0);
    snp_targets_sel = '0;
    snp_entry       = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      snp_op_sel      = snp_op_e'(snp_op_sel | (snp_pick[t] ? snp_op[t] : snp_op_e'('0)));
      snp_targets_sel = snp_targets_sel | (snp_pick[t] ? snp_targets[t] : '0);
      snp_entry       = snp_entry | (snp_pick[t] ? entry[t] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_offer_q         <= 1'b0;
      snp_offer_pick_q    <= '0;
      snp_offer_trk_q     <= '0;
      snp_offer_op_q      <= snp_op_e'('0);
      snp_offer_targets_q <= '0;
      snp_offer_line_q    <= '0;
      snp_offer_agent_q   <= '0;
      snp_offer_txn_q     <= '0;
      snp_after_q         <= '0;
    end else begin
      snp_offer_q         <= snp_any;
      snp_offer_pick_q    <= snp_pick;
      snp_offer_trk_q     <= index_of(snp_pick);
      snp_offer_op_q      <= snp_op_sel;
      snp_offer_targets_q <= snp_targets_sel;
      snp_offer_line_q    <= line_of(snp_entry.addr);
      snp_offer_agent_q   <= snp_entry.agent;
      snp_offer_txn_q     <= snp_entry.txn_id;
      if (snp_post) begin
        snp_after_q <= spread_up(snp_offer_pick_q << 1);
      end
    end
  end

  assign snp.valid     = snp_post;
  assign snp.trk       = snp_offer_trk_q;
  assign snp.opcode    = snp_offer_op_q;
  assign snp.targets   = snp_offer_targets_q;
  assign snp.line      = snp_offer_line_q;
  assign snp.req_agent = snp_offer_agent_q;
  assign snp.req_txn   = snp_offer_txn_q;
  assign snp_grant     = snp_post ? snp_offer_pick_q : '0;

  // ---------------------------------------------------------------------------
  // DOWNSTREAM MESSAGES
  // ---------------------------------------------------------------------------
  // A message is chosen into an offer register and goes out in the next cycle if its cluster still
  // has room. An offer that finds no room is dropped and the choice is made again, so a full queue
  // never holds up the other clusters. The choice reads the room of the cycle before and always leaves
  // out the tracker on offer, so the router's queue counts reach neither the pick nor its pointer. A
  // dropped offer therefore waits one extra cycle before it is chosen again. The pointer moves past the
  // tracker on offer, a cycle after the choice, to keep the pick off its own feedback path.
  logic         [  NUM_TRK-1:0] dn_ready;
  logic         [  NUM_TRK-1:0] dn_open;
  logic         [  NUM_TRK-1:0] dn_after_q;
  logic         [  NUM_TRK-1:0] dn_pick;
  logic                         dn_any;
  logic                         dn_main_sel;
  dn_kind_e                     dn_kind_sel;
  cache_state_e                 dn_state_sel;
  logic         [ACK_CNT_W-1:0] dn_ack_sel;
  logic         [    BEATS-1:0] dn_poison_sel;
  logic                         dn_err_sel;
  logic         [         63:0] dn_value_sel;
  logic                         dn_old_poison_sel;
  logic         [  NUM_TRK-1:0] dn_atomic_each;  // AtomicData with the unit's old value
  logic         [  NUM_TRK-1:0] dn_err_each;
  logic         [  NUM_TRK-1:0][BEATS-1:0] dn_beats_each;
  logic         [  NUM_TRK-1:0][     63:0] dn_value_each;
  logic         [  NUM_TRK-1:0] dn_old_poison_each;
  trk_req_t                     dn_entry;
  logic                         dn_offer_q;
  logic         [  NUM_TRK-1:0] dn_offer_pick_q;
  logic                         dn_offer_main_q;
  logic         [          2:0] dn_offer_cluster_q;
  dn_msg_t                      dn_offer_msg_q;
  logic                         dn_post;

  // The room of each tracker's cluster is registered per tracker, so the pick starts from flops. An
  // entry's agent changes only when it opens, long before its first message is asked for.
  logic [NUM_TRK-1:0] dn_trk_room_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_trk_room_q <= '0;
    end else begin
      for (int t = 0; t < NUM_TRK; t++) begin
        dn_trk_room_q[t] <= dn.room[entry[t].agent[2:0]];
      end
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_dn_ready
    assign dn_ready[t] = dn_req[t] && dn_trk_room_q[t];
  end

  assign dn_post = dn_offer_q && dn.room[dn_offer_cluster_q];
  // the pick register is all zero whenever no offer is loaded
  assign dn_open = dn_ready & ~dn_offer_pick_q;
  assign dn_any  = dn_open != '0;
  assign dn_pick = rr_pick(dn_open, dn_after_q);

  // The message fields are settled per tracker beside the pick, so that the pick only selects them. The
  // kind chosen by the pick fanned out to all 64 value bits and missed the slow corner.
  // The unit's old value is stale for a misaligned atomic and for a lost line, so it is sent as 0.
  always_comb begin
    for (int t = 0; t < NUM_TRK; t++) begin
      dn_atomic_each[t]      = (dn_kind[t] == DN_ATOMIC_DATA) && !dn_err[t];
      dn_err_each[t]         = (dn_kind[t] == DN_ATOMIC_DATA) && dn_err[t];
      dn_beats_each[t]       = (dn_kind[t] == DN_COMP_DATA) ? dn_poison[t] : '0;
      dn_value_each[t]       = (dn_atomic_each[t] && (dn_poison[t] == '0)) ? dn_value[t] : '0;
      dn_old_poison_each[t]  = dn_atomic_each[t] && (dn_old_poison[t] || (dn_poison[t] != '0));
    end
  end

  always_comb begin
    dn_main_sel       = 1'b0;
    dn_kind_sel       = dn_kind_e'('0);
    dn_state_sel      = cache_state_e'('0);
    dn_ack_sel        = '0;
    dn_poison_sel     = '0;
    dn_err_sel        = 1'b0;
    dn_value_sel      = '0;
    dn_old_poison_sel = 1'b0;
    dn_entry          = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      dn_main_sel = dn_main_sel | (dn_pick[t] && dn_main[t]);
      dn_kind_sel = dn_kind_e'(dn_kind_sel | (dn_pick[t] ? dn_kind[t] : dn_kind_e'('0)));
      dn_state_sel = cache_state_e'(dn_state_sel | (dn_pick[t] ? dn_state[t] : cache_state_e'('0)));
      dn_ack_sel = dn_ack_sel | (dn_pick[t] ? dn_ack[t] : '0);
      dn_poison_sel = dn_poison_sel | (dn_pick[t] ? dn_beats_each[t] : '0);
      dn_err_sel = dn_err_sel | (dn_pick[t] && dn_err_each[t]);
      dn_value_sel = dn_value_sel | (dn_pick[t] ? dn_value_each[t] : '0);
      dn_old_poison_sel = dn_old_poison_sel | (dn_pick[t] && dn_old_poison_each[t]);
      dn_entry = dn_entry | (dn_pick[t] ? entry[t] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_offer_q         <= 1'b0;
      dn_offer_pick_q    <= '0;
      dn_offer_main_q    <= 1'b0;
      dn_offer_cluster_q <= '0;
      dn_offer_msg_q     <= '0;
      dn_after_q         <= '0;
    end else begin
      dn_offer_q               <= dn_any;
      dn_offer_pick_q          <= dn_pick;
      dn_offer_main_q          <= dn_main_sel;
      dn_offer_cluster_q       <= dn_entry.agent[2:0];
      dn_offer_msg_q           <= '0;
      dn_offer_msg_q.kind      <= dn_kind_sel;
      dn_offer_msg_q.txn_id    <= dn_entry.txn_id;
      dn_offer_msg_q.trk       <= index_of(dn_pick);
      dn_offer_msg_q.ack_count <= dn_ack_sel;
      dn_offer_msg_q.state     <= dn_state_sel;
      dn_offer_msg_q.poison_beats <= dn_poison_sel;
      dn_offer_msg_q.err       <= dn_err_sel;
      dn_offer_msg_q.value     <= dn_value_sel;
      dn_offer_msg_q.poison    <= dn_old_poison_sel;
      if (dn_offer_q) begin
        dn_after_q <= spread_up(dn_offer_pick_q << 1);
      end
    end
  end

  assign dn.valid      = dn_post;
  assign dn.cluster    = dn_offer_cluster_q;
  assign dn.msg        = dn_offer_msg_q;
  assign dn_grant      = dn_post ? dn_offer_pick_q : '0;
  assign dn_grant_main = (dn_post && dn_offer_main_q) ? dn_offer_pick_q : '0;

  // ---------------------------------------------------------------------------
  // MEMORY READS
  // ---------------------------------------------------------------------------
  // Tracker reads are chosen a cycle ahead into an offer register. The F2 read has the port whenever
  // it issues. An offer it displaces moves to a held register and posts from there ahead of the next
  // offer, so neither register nor the pointer waits on the F2 decision. Trackers in either register
  // are kept out of the next choice. The pointer moves past the offer a cycle after it is loaded, from
  // the offer register, so the spread is not behind the pick.
  logic                   rd_offer_q;
  logic [    NUM_TRK-1:0] rd_offer_pick_q;
  logic [      TRK_W-1:0] rd_offer_trk_q;
  logic [LINE_ADDR_W-1:0] rd_offer_line_q;
  logic                   rd_held_q;
  logic [    NUM_TRK-1:0] rd_held_pick_q;
  logic [      TRK_W-1:0] rd_held_trk_q;
  logic [LINE_ADDR_W-1:0] rd_held_line_q;
  logic [    NUM_TRK-1:0] rd_after_q;
  logic                   rd_fresh_q;  // the offer was loaded with a pick in the cycle before
  logic                   rd_waiting;
  logic                   rd_post;
  logic                   rd_load;
  logic [    NUM_TRK-1:0] rd_next_pick;
  logic [      TRK_W-1:0] rd_next_trk;
  logic [LINE_ADDR_W-1:0] rd_next_line;
  logic [    NUM_TRK-1:0] rd_open;
  logic [    NUM_TRK-1:0] rd_pick;
  logic                   rd_any;
  logic [LINE_ADDR_W-1:0] rd_line_sel;
  logic [    NUM_TRK-1:0] rd_kept_q;  // trackers in the offer or held register
  logic                   rd_held_next;
  logic [    NUM_TRK-1:0] rd_offer_pick_next;
  logic [    NUM_TRK-1:0] rd_held_pick_next;

  assign rd_waiting = rd_held_q || rd_offer_q;
  assign rd_post    = rd_waiting && !f2_rd_valid;
  assign rd_load    = !rd_offer_q || !rd_held_q;
  assign rd_open    = rd_req & ~rd_kept_q;
  assign rd_any     = rd_open != '0;
  assign rd_pick    = rr_pick(rd_open, rd_after_q);

  always_comb begin
    rd_line_sel = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      rd_line_sel = rd_line_sel | (rd_pick[t] ? line_of(entry[t].addr) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_offer_q      <= 1'b0;
      rd_offer_pick_q <= '0;
      rd_offer_trk_q  <= '0;
      rd_offer_line_q <= '0;
    end else if (rd_load) begin
      rd_offer_q      <= rd_any;
      rd_offer_pick_q <= rd_pick;
      rd_offer_trk_q  <= index_of(rd_pick);
      rd_offer_line_q <= rd_line_sel;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_fresh_q <= 1'b0;
      rd_after_q <= '0;
    end else begin
      rd_fresh_q <= rd_load && rd_any;
      if (rd_fresh_q) begin
        rd_after_q <= spread_up(rd_offer_pick_q << 1);
      end
    end
  end

  // an empty held register copies the offer every cycle, and only its valid bit sees the F2 read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_held_q      <= 1'b0;
      rd_held_pick_q <= '0;
      rd_held_trk_q  <= '0;
      rd_held_line_q <= '0;
    end else begin
      rd_held_q <= rd_waiting && f2_rd_valid;
      if (!rd_held_q) begin
        rd_held_pick_q <= rd_offer_pick_q;
        rd_held_trk_q  <= rd_offer_trk_q;
        rd_held_line_q <= rd_offer_line_q;
      end
    end
  end

  // Both registers' trackers are kept in one mask from their next state, so the held valid bit does not
  // fan out to the pick.
  assign rd_held_next       = rd_waiting && f2_rd_valid;
  assign rd_offer_pick_next = rd_load ? rd_pick : rd_offer_pick_q;
  assign rd_held_pick_next  = rd_held_q ? rd_held_pick_q : rd_offer_pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_kept_q <= '0;
    end else begin
      rd_kept_q <= rd_offer_pick_next | (rd_held_next ? rd_held_pick_next : '0);
    end
  end

  assign rd_next_pick = rd_held_q ? rd_held_pick_q : rd_offer_pick_q;
  assign rd_next_trk  = rd_held_q ? rd_held_trk_q : rd_offer_trk_q;
  assign rd_next_line = rd_held_q ? rd_held_line_q : rd_offer_line_q;

  assign mem.rd_valid = f2_rd_valid || rd_waiting;
  assign mem.rd_trk   = f2_rd_valid ? f2_rd_trk : rd_next_trk;
  assign mem.rd_line  = f2_rd_valid ? f2_rd_line : rd_next_line;
  assign rd_grant     = rd_post ? rd_next_pick : '0;

  // ---------------------------------------------------------------------------
  // MEMORY WRITES
  // ---------------------------------------------------------------------------
  // The port is driven from an offer register, which holds until the write is taken.
  logic                   wr_offer_q;
  logic [    NUM_TRK-1:0] wr_offer_pick_q;
  logic [      TRK_W-1:0] wr_offer_trk_q;
  logic [LINE_ADDR_W-1:0] wr_offer_line_q;
  logic                   wr_offer_masked_q;
  logic                   wr_offer_poison_q;
  logic [      BEATS-1:0] wr_offer_poison_beats_q;
  logic [    NUM_TRK-1:0] wr_after_q;
  logic                   wr_post;
  logic                   wr_load;
  logic [    NUM_TRK-1:0] wr_open;
  logic [    NUM_TRK-1:0] wr_pick;
  logic                   wr_any;
  logic [LINE_ADDR_W-1:0] wr_line_sel;
  logic [      BEATS-1:0] wr_poison_beats_sel;

  assign wr_post = wr_offer_q && mem.wr_ready;
  assign wr_load = !wr_offer_q || mem.wr_ready;
  assign wr_open = wr_req & ~wr_offer_pick_q;
  assign wr_any  = wr_open != '0;
  assign wr_pick = rr_pick(wr_open, wr_after_q);

  always_comb begin
    wr_line_sel         = '0;
    wr_poison_beats_sel = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      wr_line_sel         = wr_line_sel | (wr_pick[t] ? line_of(entry[t].addr) : '0);
      wr_poison_beats_sel = wr_poison_beats_sel | (wr_pick[t] ? wr_poison_beats[t] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_offer_q              <= 1'b0;
      wr_offer_pick_q         <= '0;
      wr_offer_trk_q          <= '0;
      wr_offer_line_q         <= '0;
      wr_offer_masked_q       <= 1'b0;
      wr_offer_poison_q       <= 1'b0;
      wr_offer_poison_beats_q <= '0;
      wr_after_q              <= '0;
    end else if (wr_load) begin
      wr_offer_q              <= wr_any;
      wr_offer_pick_q         <= wr_pick;
      wr_offer_trk_q          <= index_of(wr_pick);
      wr_offer_line_q         <= wr_line_sel;
      wr_offer_masked_q       <= (wr_pick & wr_masked) != '0;
      wr_offer_poison_q       <= (wr_pick & wr_poison) != '0;
      wr_offer_poison_beats_q <= wr_poison_beats_sel;
      if (wr_any) begin
        wr_after_q <= spread_up(wr_pick << 1);
      end
    end
  end

  assign mem.wr_valid        = wr_offer_q;
  assign mem.wr_trk          = wr_offer_trk_q;
  assign mem.wr_line         = wr_offer_line_q;
  assign mem.wr_masked       = wr_offer_masked_q;
  assign mem.wr_poison       = wr_offer_poison_q;
  assign mem.wr_poison_beats = wr_offer_poison_beats_q;
  assign wr_grant            = wr_post ? wr_offer_pick_q : '0;

  // ---------------------------------------------------------------------------
  // LOST LINES
  // ---------------------------------------------------------------------------
  // The pointer moves a cycle after the grant, from the registered grant, to keep the spread off the
  // pick. The granted tracker drops its request at once, so the late pointer cannot grant it twice.
  logic [    NUM_TRK-1:0] lost_after_q;
  logic [    NUM_TRK-1:0] lost_grant_q;
  logic [LINE_ADDR_W-1:0] lost_line_sel;

  assign lost_grant = rr_pick(lost_req, lost_after_q);

  always_comb begin
    lost_line_sel = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      lost_line_sel = lost_line_sel | (lost_grant[t] ? line_of(entry[t].addr) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_after_q <= '0;
      lost_grant_q <= '0;
      lost         <= 1'b0;
      lost_line    <= '0;
    end else begin
      lost         <= lost_req != '0;
      lost_line    <= lost_line_sel;
      lost_grant_q <= lost_grant;
      if (lost_grant_q != '0) begin
        lost_after_q <= spread_up(lost_grant_q << 1);
      end
    end
  end

endmodule
