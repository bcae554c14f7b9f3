// Bound checker of the protocol engine, built from what it sees on the interfaces.
module eh_protocol_engine_sva
  import eh_pkg::*;
  import eh_pe_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input logic                clk,
    input logic                rst_n,
          eh_alloc_if.monitor  alloc,
          eh_f2_if.engine      f2,
          eh_trk_ctl_if.engine trk,
          eh_snp_if.engine     snp,
          eh_upev_if.sink      up,
          eh_dnmsg_if.source   dn,
          eh_memreq_if.engine  mem,
          eh_io_if.engine      io,
          eh_fence_if.engine   fence,
          eh_walk_if.monitor   walk,
          eh_err_if.engine     err,
    input logic                fenced_err
);

  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);
  localparam int unsigned CNT_W = 4;

  function automatic logic is_read_type(input trk_op_e op);
    return (op == TOP_READ_SHARED) || (op == TOP_READ_UNIQUE) || (op == TOP_CLEAN_UNIQUE);
  endfunction

  function automatic logic [CNT_W-1:0] count_ones(input logic [MAX_CLUSTERS-1:0] bits);
    logic [CNT_W-1:0] sum;
    sum = '0;
    for (int i = 0; i < MAX_CLUSTERS; i++) begin
      sum = sum + CNT_W'(bits[i]);
    end
    return sum;
  endfunction

  // ---------------------------------------------------------------------------
  // EVENTS
  // ---------------------------------------------------------------------------
  f2_outcome_e outcome;
  logic        proceed;
  logic        snp_post;
  logic        dn_post;
  logic        wr_post;
  logic        grant_post;

  assign outcome    = f2.outcome;
  assign proceed    = f2.valid && (outcome == F2_PROCEED);
  assign snp_post   = snp.valid && ((snp.targets & ~snp.room) == '0);
  assign dn_post    = dn.valid && dn.room[dn.cluster];
  assign wr_post    = mem.wr_valid && mem.wr_ready;
  assign grant_post = dn_post && ((dn.msg.kind == DN_COMP) || (dn.msg.kind == DN_COMP_DATA));

  // ---------------------------------------------------------------------------
  // SHADOW STATE PER TRACKER
  // ---------------------------------------------------------------------------
  logic    [NUM_TRK-1:0]                flow_open;
  trk_op_e [NUM_TRK-1:0]                flow_op;
  logic    [NUM_TRK-1:0]                ack_seen;
  logic    [NUM_TRK-1:0]                rd_out;
  logic    [NUM_TRK-1:0]                rd_seen;
  logic    [NUM_TRK-1:0]                wr_out;
  logic    [NUM_TRK-1:0]                wb_seen;
  logic    [NUM_TRK-1:0]                wdata_seen;
  logic    [NUM_TRK-1:0]                taken_seen;
  logic    [NUM_TRK-1:0]                operand_seen;
  logic    [NUM_TRK-1:0]                snp_data_seen;
  logic    [NUM_TRK-1:0][    BEATS-1:0] fwd_beats;
  logic    [NUM_TRK-1:0][    CNT_W-1:0] grants;
  logic    [NUM_TRK-1:0][ACK_CNT_W-1:0] grant_ack;
  logic    [NUM_TRK-1:0][    CNT_W-1:0] invs_sent;
  logic    [NUM_TRK-1:0][    CNT_W-1:0] invs_got;
  logic    [NUM_TRK-1:0][    CNT_W-1:0] invs_relayed;
  logic    [NUM_TRK-1:0]                relook_seen;   // the next lookup is the second one of a broadcast
  logic    [NUM_TRK-1:0]                req_fenced;    // the requester was fenced while the flow ran
  logic    [NUM_TRK-1:0]                last_inv;      // the last snoop posted was SnpInv
  logic    [NUM_TRK-1:0][    BEATS-1:0] grant_poison;

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_shadow
    logic start;
    logic rsp_here;
    logic fenced_now;

    assign fenced_now = (trk.entry[t].agent < AGENT_W'(NUM_CLUSTERS)) && fence.fenced[trk.entry[t].agent[2:0]];

    assign start    = (proceed && (f2.lk.trk == TRK_W'(t))) ||
                      (trk.victim_valid && (trk.int_free_trk == TRK_W'(t))) ||
                      (trk.reclaim_valid && (trk.reclaim_trk == TRK_W'(t)));
    assign rsp_here = up.rsp_valid && (up.rsp.htid == TRK_W'(t));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        flow_open[t]     <= 1'b0;
        flow_op[t]       <= TOP_READ_SHARED;
        ack_seen[t]      <= 1'b0;
        rd_seen[t]       <= 1'b0;
        wb_seen[t]       <= 1'b0;
        taken_seen[t]    <= 1'b0;
        operand_seen[t]  <= 1'b0;
        snp_data_seen[t] <= 1'b0;
        fwd_beats[t]     <= '0;
        grants[t]        <= '0;
        grant_ack[t]     <= '0;
        invs_sent[t]     <= '0;
        invs_got[t]      <= '0;
        invs_relayed[t]  <= '0;
        relook_seen[t]   <= 1'b0;
        req_fenced[t]    <= 1'b0;
        last_inv[t]      <= 1'b0;
        grant_poison[t]  <= '0;
      end else if (start) begin
        flow_open[t]     <= 1'b1;
        flow_op[t]       <= (proceed && (f2.lk.trk == TRK_W'(t))) ? f2.lk.req.op :
                            (trk.victim_valid && (trk.int_free_trk == TRK_W'(t))) ? TOP_VICTIM : TOP_RECLAIM;
        ack_seen[t]      <= 1'b0;
        rd_seen[t]       <= 1'b0;
        wb_seen[t]       <= 1'b0;
        taken_seen[t]    <= 1'b0;
        operand_seen[t]  <= relook_seen[t] && operand_seen[t];
        snp_data_seen[t] <= relook_seen[t] && snp_data_seen[t];
        fwd_beats[t]     <= '0;
        grants[t]        <= '0;
        grant_ack[t]     <= '0;
        invs_sent[t]     <= '0;
        invs_got[t]      <= '0;
        invs_relayed[t]  <= '0;
        relook_seen[t]   <= 1'b0;
        req_fenced[t]    <= fenced_now;
        last_inv[t]      <= 1'b0;
        grant_poison[t]  <= '0;
      end else begin
        if (trk.close[t]) begin
          flow_open[t] <= 1'b0;
        end
        if (trk.relook[t]) begin
          relook_seen[t] <= 1'b1;
        end
        if (fenced_now) begin
          req_fenced[t] <= 1'b1;
        end
        if (snp_post && (snp.trk == TRK_W'(t))) begin
          last_inv[t] <= snp.opcode == SNP_INV;
        end
        if (rsp_here && (up.rsp.opcode == RSPU_COMP_ACK)) begin
          ack_seen[t] <= 1'b1;
        end
        // A fence's answer and a cluster's InvAck can reach one tracker in the same cycle.
        invs_got[t] <= invs_got[t] + $bits(invs_got[t])'(snp.proxy[t] && last_inv[t])
                                   + $bits(invs_got[t])'(rsp_here && (up.rsp.opcode == RSPU_INV_ACK));
        if (mem.rd_done && (mem.rd_done_trk == TRK_W'(t))) begin
          rd_seen[t] <= 1'b1;
        end
        if (io.rdata_taken[t]) begin
          taken_seen[t] <= 1'b1;
        end
        for (int l = 0; l < up.LANES; l++) begin
          if (up.dat_valid[l] && (up.dat_hdr[l].htid == TRK_W'(t))) begin
            if (up.dat_hdr[l].opcode == DATU_FWD_DATA) begin
              fwd_beats[t][up.dat_hdr[l].beat] <= 1'b1;
            end
            if ((up.dat_hdr[l].opcode == DATU_WRITE_DATA) && (up.dat_hdr[l].beat == BEAT_W'(BEATS - 1))) begin
              wb_seen[t] <= 1'b1;
            end
            if (up.dat_hdr[l].opcode == DATU_ATOMIC_DATA) begin
              operand_seen[t] <= 1'b1;
            end
            if ((up.dat_hdr[l].opcode == DATU_SNP_RESP_DATA) && (up.dat_hdr[l].beat == BEAT_W'(BEATS - 1))) begin
              snp_data_seen[t] <= 1'b1;
            end
          end
        end
        if (grant_post && (dn.msg.trk == TRK_W'(t))) begin
          grants[t]    <= grants[t] + 1'b1;
          grant_ack[t] <= dn.msg.ack_count;
          grant_poison[t] <= dn.msg.poison_beats;
        end
        if (dn_post && (dn.msg.trk == TRK_W'(t)) && (dn.msg.kind == DN_INV_ACK)) begin
          invs_relayed[t] <= invs_relayed[t] + 1'b1;
        end
        if (snp_post && (snp.trk == TRK_W'(t)) && (snp.opcode == SNP_INV) && is_read_type(
                flow_op[t]
            )) begin
          invs_sent[t] <= invs_sent[t] + count_ones(snp.targets);
        end
      end
    end

    // memory requests and I/O write data are followed from the request itself
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rd_out[t]     <= 1'b0;
        wr_out[t]     <= 1'b0;
        wdata_seen[t] <= 1'b0;
      end else begin
        if (mem.rd_valid && (mem.rd_trk == TRK_W'(t))) begin
          rd_out[t] <= 1'b1;
        end else if (mem.rd_done && (mem.rd_done_trk == TRK_W'(t))) begin
          rd_out[t] <= 1'b0;
        end
        if (wr_post && (mem.wr_trk == TRK_W'(t))) begin
          wr_out[t] <= 1'b1;
        end else if (mem.wr_done && (mem.wr_done_trk == TRK_W'(t))) begin
          wr_out[t] <= 1'b0;
        end
        if (alloc.fire && (alloc.trk == TRK_W'(t))) begin
          wdata_seen[t] <= 1'b0;
        end else if (io.wdata_done[t]) begin
          wdata_seen[t] <= 1'b1;
        end
      end
    end

    // -------------------------------------------------------------------------
    // FORWARD WAIT
    // -------------------------------------------------------------------------
    // While the flow waits on its owner's SnpResp or FwdData beats, the snoop stays pending, so the
    // owner's answer timer covers the wait until the owner is fenced.
    logic                    fwd_posted;
    logic [MAX_CLUSTERS-1:0] fwd_owner;
    logic                    fwd_resp_seen;
    logic                    fwd_line_due;  // the SnpResp said held 1, fwd 1
    logic                    fwd_owner_fenced;
    logic                    fwd_waits;

    always_ff @(posedge clk) begin
      if (!rst_n || start) begin
        fwd_posted       <= 1'b0;
        fwd_owner        <= '0;
        fwd_resp_seen    <= 1'b0;
        fwd_line_due     <= 1'b0;
        fwd_owner_fenced <= 1'b0;
      end else begin
        if (snp_post && (snp.trk == TRK_W'(t)) &&
            ((snp.opcode == SNP_FWD_SHARED) || (snp.opcode == SNP_FWD_UNIQUE))) begin
          fwd_posted <= 1'b1;
          fwd_owner  <= snp.targets;
        end
        if (fwd_posted && rsp_here && (up.rsp.opcode == RSPU_SNP_RESP) && !fwd_resp_seen) begin
          fwd_resp_seen <= 1'b1;
          fwd_line_due  <= up.rsp.held && up.rsp.fwd;
        end
        if ((fence.fenced & fwd_owner) != '0) begin
          fwd_owner_fenced <= 1'b1;
        end
      end
    end

    assign fwd_waits = flow_open[t] && fwd_posted && !fwd_owner_fenced && ((fence.fenced & fwd_owner) == '0) &&
                       (!fwd_resp_seen || (fwd_line_due && (fwd_beats[t] != '1)));

    a_fwd_wait_timed :
    assert property (@(posedge clk) disable iff (!rst_n) fwd_waits |-> snp.pending[t])
    else $error("tracker %0d waits on its forward with no snoop answer pending", t);

    // -------------------------------------------------------------------------
    // CLOSE RULE
    // -------------------------------------------------------------------------
    a_close_started :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk.close[t] |-> flow_open[t] && trk.open[t]);

    a_close_snoops :
    assert property (@(posedge clk) disable iff (!rst_n) trk.close[t] |-> !snp.pending[t]);

    a_close_memory :
    assert property (@(posedge clk) disable iff (!rst_n) trk.close[t] |-> !rd_out[t] && !wr_out[t]);

    a_close_forward :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk.close[t] |-> (fwd_beats[t] == '0) || ((fwd_beats[t] | grant_poison[t]) == '1));

    a_close_read :
    assert property (@(posedge clk) disable iff (!rst_n) trk.close[t] && is_read_type(
        flow_op[t]
    ) && !req_fenced[t] |-> ack_seen[t] && (grants[t] == CNT_W'(1)) && (CNT_W'(grant_ack[t]) == invs_sent[t]) &&
        (invs_relayed[t] == invs_got[t]));

    a_close_not_read :
    assert property (@(posedge clk) disable iff (!rst_n) trk.close[t] && !is_read_type(
        flow_op[t]
    ) |-> (invs_relayed[t] == '0));

    a_close_write_back :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk.close[t] && (flow_op[t] == TOP_WRITE_BACK) |-> wb_seen[t] || req_fenced[t]);

    a_close_atomic :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk.close[t] && (flow_op[t] == TOP_ATOMIC) |-> operand_seen[t] || req_fenced[t]);

    a_atomic_snoop_after_operand :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp_post && (snp.trk == TRK_W'(t)) && (flow_op[t] == TOP_ATOMIC) |-> operand_seen[t] || req_fenced[t]);

    a_close_relook :
    assert property (@(posedge clk) disable iff (!rst_n) trk.close[t] |-> !relook_seen[t]);

    a_relook :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk.relook[t] |-> flow_open[t] && !snp.pending[t] && !wr_out[t] && !relook_seen[t]);

    a_close_io_read :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk.close[t] && (flow_op[t] == TOP_IO_READ) |-> taken_seen[t]);

    a_close_io_write :
    assert property (@(posedge clk) disable iff (!rst_n)
      trk.close[t] && (flow_op[t] == TOP_IO_WRITE) |-> wdata_seen[t]);

    // -------------------------------------------------------------------------
    // I/O EVENTS
    // -------------------------------------------------------------------------
    a_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      io.ordered[t] |-> flow_open[t] && (flow_op[t] == TOP_IO_WRITE) && !snp.pending[t]);

    a_wr_resp :
    assert property (@(posedge clk) disable iff (!rst_n)
      io.wr_resp[t] |-> flow_open[t] && (flow_op[t] == TOP_IO_WRITE));

    a_rdata_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
      io.rdata_ready[t] |-> flow_open[t] && (flow_op[t] == TOP_IO_READ) && (rd_seen[t] || snp_data_seen[t]) &&
        !taken_seen[t]);
  end

  // ---------------------------------------------------------------------------
  // POSTS
  // ---------------------------------------------------------------------------
  a_snp_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp.valid |-> snp_post && (snp.targets != '0) && ((snp.targets & ~CLUSTER_MASK) == '0));

  a_snp_open :
  assert property (@(posedge clk) disable iff (!rst_n) snp.valid |-> flow_open[snp.trk]);

  a_dn_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    dn.valid |-> dn_post && (32'(dn.cluster) < NUM_CLUSTERS) && flow_open[dn.msg.trk]);

  a_dn_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
    dn.valid |-> (AGENT_W'(dn.cluster) == trk.entry[dn.msg.trk].agent));

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant_post |-> (grants[dn.msg.trk] == '0));

  a_data_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    dn_post && (dn.msg.kind == DN_COMP_DATA) |-> rd_seen[dn.msg.trk] || snp_data_seen[dn.msg.trk] ||
      ((fwd_beats[dn.msg.trk] | dn.msg.poison_beats) == '1));

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) mem.rd_valid |-> !rd_out[mem.rd_trk]);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem.wr_valid |-> !wr_out[mem.wr_trk] && flow_open[mem.wr_trk]);

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    mem.wr_valid && !mem.wr_ready |=>
      mem.wr_valid && $stable(
      mem.wr_trk
  ) && $stable(
      mem.wr_line
  ) && $stable(
      mem.wr_masked
  ) && $stable(
      mem.wr_poison
  ));

  // ---------------------------------------------------------------------------
  // F2 DECISION
  // ---------------------------------------------------------------------------
  a_cancel_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    f2.valid && trk.waiting[f2.lk.trk] |-> (outcome == F2_CANCEL));

  a_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk.decided_valid |-> proceed && (trk.decided_trk == f2.lk.trk));

  a_park :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk.park_valid |-> f2.valid && (outcome == F2_PARK) && is_read_type(
      f2.lk.req.op
  ));

  a_victim :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk.victim_valid |-> proceed && trk.int_free_valid && is_read_type(
      f2.lk.req.op
  ) && !flow_open[trk.int_free_trk]);

  a_no_allocation :
  assert property (@(posedge clk) disable iff (!rst_n) proceed && !is_read_type(
      f2.lk.req.op
  ) && f2.wr_valid |-> (f2.lk.hit && (f2.wr_way == f2.lk.hit_way)) ||
      (f2.lk.err_ways[f2.wr_way] && (f2.wr_entry.state == FST_I)));

  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    proceed |-> !flow_open[f2.lk.trk] || relook_seen[f2.lk.trk]);

  a_park_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    trk.park_err |-> trk.park_valid && (f2.lk.err_ways != '0) && !f2.lk.free_valid);

  // the last ERR way of a set is never taken
  a_err_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    f2.wr_valid && f2.lk.err_ways[f2.wr_way] |-> !$onehot(f2.lk.err_ways));

  a_timeout_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fence.trk_timeout != '0) |-> $onehot(fence.trk_timeout) && ((fence.trk_timeout & ~CLUSTER_MASK) == '0));


  // ---------------------------------------------------------------------------
  // ERR WAYS AFTER A FENCE
  // ---------------------------------------------------------------------------
  logic any_fenced;
  logic any_fenced_q;
  logic clear_pass_q;
  logic pass_fenced_q;  // a cluster was fenced in the clear pass or in the cycle it started

  assign any_fenced = (fence.fenced & CLUSTER_MASK) != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_fenced_q  <= 1'b0;
      clear_pass_q  <= 1'b0;
      pass_fenced_q <= 1'b0;
    end else begin
      any_fenced_q  <= any_fenced;
      clear_pass_q  <= walk.clear_pass;
      if (walk.clear_pass && !clear_pass_q) begin
        pass_fenced_q <= any_fenced || any_fenced_q;
      end else begin
        pass_fenced_q <= any_fenced || pass_fenced_q;
      end
    end
  end

  a_err_mark_while_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) any_fenced |=> fenced_err);

  a_err_mark_ends_with_clean_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && $past(rst_n, 2) && $fell(fenced_err) |->
      $past(walk.clear_pass, 2) && !$past(walk.clear_pass) && !$past(pass_fenced_q));

  a_filter_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    f2.wr_valid |-> proceed && (f2.wr_entry.tag == tag_of(
      line_of(f2.lk.req.addr)
  )) && ((f2.wr_entry.presence & ~CLUSTER_MASK) == '0));

endmodule

bind eh_protocol_engine eh_protocol_engine_sva #(
    .NUM_CLUSTERS(NUM_CLUSTERS)
) u_protocol_engine_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .alloc     (alloc),
    .f2        (f2),
    .trk       (trk),
    .snp       (snp),
    .up        (up),
    .dn        (dn),
    .mem       (mem),
    .io        (io),
    .fence     (fence),
    .walk      (walk),
    .err       (err),
    .fenced_err(fenced_err_q)
);
