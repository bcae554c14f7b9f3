// Flow state of one tracker: what it still has to post and what it still waits for.
module eh_pe_tracker
  import eh_pkg::*;
  import eh_pe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // START
    input logic       load,
    input pe_launch_t launch,
    input logic       alloc,

    // EVENTS
    input logic                      rsp_valid,
    input rsp_up_op_e                rsp_opcode,
    input logic                      rsp_held,
    input logic                      rsp_dirty,
    input logic                      rsp_fwd,
    input logic                      dat_valid,
    input dat_up_op_e                dat_opcode,
    input logic         [BEAT_W-1:0] dat_beat,
    input cache_state_e              dat_state,
    input logic                      dat_dirty,
    input logic                      dat_still_valid,
    input logic                      rd_done,
    input logic                      wr_done,
    input logic                      wr_done_err,
    input logic                      sent,
    input logic                      wdata_done,
    input logic                      rdata_taken,
    input logic                      snp_pending,
    input logic                      proxy,         // a snoop to a fenced cluster was answered for it
    input logic                      req_fenced,    // the requester is fenced
    input logic                      owner_fenced,  // a snoop target is fenced
    input logic                      tick,          // agent timer prescaler

    // GRANTS
    input logic snp_grant,
    input logic dn_grant,
    input logic dn_grant_main,  // the posted message was the main one, not an InvAck
    input logic rd_grant,
    input logic wr_grant,
    input logic lost_grant,
    input logic timeout_grant,

    // FAR ATOMIC
    input  logic atomic_take,
    input  logic atomic_done,
    output logic atomic_req,

    // POSTS
    output logic                            snp_req,
    output snp_op_e                         snp_op,
    output logic         [MAX_CLUSTERS-1:0] snp_targets,
    output logic                            dn_req,
    output logic                            dn_main,
    output dn_kind_e                        dn_kind,
    output cache_state_e                    dn_state,
    output logic         [   ACK_CNT_W-1:0] dn_ack,
    output logic                            dn_err,
    output logic                            rd_req,
    output logic                            wr_req,
    output logic                            wr_masked,
    output logic                            wr_poison,
    output logic         [       BEATS-1:0] wr_poison_beats,
    output logic         [       BEATS-1:0] dn_poison,
    output logic                            close,

    // RECOVERY
    output logic relook,       // pulse: look the tracker up again
    output logic second,       // the broadcast is answered, the next lookup is the second one
    output logic held,         // a broadcast answer said held
    output logic line_in,      // the broadcast brought the dirty line into the slot
    output logic lost_req,     // the line is to be logged lost
    output logic timeout_req,  // the agent timer of the requester has run out

    // I/O BRIDGE
    output logic rdata_ready,
    output logic ordered,
    output logic wr_resp,
    output logic wr_err
);

  localparam logic [BEATS-1:0] ALL_BEATS = '1;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);
  localparam int unsigned TICK_W = 3;
  localparam logic [TICK_W-1:0] TIMEOUT_TICKS = TICK_W'(5);  // four ticks cover the limit, one more for the phase

  // ---------------------------------------------------------------------------
  // STATE
  // ---------------------------------------------------------------------------
  logic                         active;
  logic                         snp_todo;
  logic                         fwd_resp_wait;  // owner's SnpResp to a forward not yet in
  logic                         fwd_held;  // owner forwarded the line
  logic                         fwd_write_arm;  // owner's dirty line still to be written
  logic         [    BEATS-1:0] fwd_beats;
  logic                         fwd_fence;  // owner of an open forward fenced
  logic                         fwd_fence_q;  // cut or whole decided in this cycle
  logic                         snp_data;  // SnpRespData is in the slot
  logic                         data_write;  // dirty snoop data goes to memory
  logic                         snp_owner;
  logic                         bcast;
  logic                         held_q;
  logic                         second_q;
  logic                         rd_todo;
  logic                         rd_wait;
  logic                         rd_after_wr;  // read once the poisoned write is answered
  logic                         dn_todo;
  dn_kind_e                     dn_kind_q;
  cache_state_e                 dn_state_q;
  logic         [ACK_CNT_W-1:0] dn_ack_q;
  logic                         dn_on_data;
  logic                         dn_wait;
  logic         [          3:0] dn_flight;  // messages posted and not sent yet
  logic                         inv_relay;
  logic         [ACK_CNT_W-1:0] inv_count;
  logic                         wr_todo;
  logic                         wr_wait;
  logic                         lost_todo;
  logic                         wb_lost;
  logic                         ack_wait;
  logic                         wb_wait;
  logic                         op_wait;
  logic                         io_read;
  logic                         io_resolve;  // I/O read of an owned line, source not known yet
  logic                         io_write;
  logic                         io_partial;
  logic                         io_write_arm;
  logic                         ordered_todo;
  logic                         wdata_got;

  // ---------------------------------------------------------------------------
  // EVENT DECODE
  // ---------------------------------------------------------------------------
  logic                         ev_comp_ack;
  logic                         ev_inv_ack;
  logic                         ev_proxy_inv;
  logic                         ev_fwd_resp;
  logic                         ev_fwd_beat;
  logic                         ev_snp_data;
  logic                         ev_wb_data;
  logic                         ev_operand;
  logic                         ev_held;
  logic         [    BEATS-1:0] fwd_beats_next;
  logic                         ev_fwd_line;
  logic                         snoops_done;
  logic                         inv_post;
  logic                         main_post;

  assign ev_comp_ack = rsp_valid && (rsp_opcode == RSPU_COMP_ACK);
  assign ev_inv_ack = rsp_valid && (rsp_opcode == RSPU_INV_ACK) && inv_relay;
  assign ev_proxy_inv = proxy && inv_relay;
  assign ev_fwd_resp = rsp_valid && (rsp_opcode == RSPU_SNP_RESP) && fwd_resp_wait && !fwd_fence && !fwd_fence_q;

  assign ev_fwd_beat = dat_valid && (dat_opcode == DATU_FWD_DATA);
  assign ev_snp_data = dat_valid && (dat_opcode == DATU_SNP_RESP_DATA) && (dat_beat == LAST_BEAT);
  assign ev_wb_data  = dat_valid && (dat_opcode == DATU_WRITE_DATA) && (dat_beat == LAST_BEAT) && wb_wait;
  assign ev_operand = dat_valid && (dat_opcode == DATU_ATOMIC_DATA) && op_wait;

  // Only a whole answer counts as held. Part of a line from a cluster fenced in mid-message does not.
  assign ev_held = (rsp_valid && rsp_held && (rsp_opcode != RSPU_COMP_ACK)) || ev_snp_data;

  assign fwd_beats_next = fwd_beats | (ev_fwd_beat ? BEATS'(1) << dat_beat : '0);
  assign ev_fwd_line = ev_fwd_beat && (fwd_beats_next == ALL_BEATS);

  // outstanding bits are set in the cycle a snoop is taken, so there is no gap after the grant
  assign snoops_done = !snp_todo && !snp_pending;

  // The issue stage decides the kind when it offers, a cycle before the grant, and tells it back.
  assign main_post = dn_grant && dn_grant_main;
  assign inv_post = dn_grant && !dn_grant_main;

  // ---------------------------------------------------------------------------
  // FENCED OWNER AND REQUESTER
  // ---------------------------------------------------------------------------
  // A forward to a fenced owner ends on its behalf unless the whole line is already in the slot. The
  // beats that did not come go out poisoned and memory is written poisoned.
  // The cut is decided a cycle after the fence is seen, from registered beats only, to keep the upstream
  // lane grant out of it. The owner's flits are dropped from the fence on, so by then fwd_beats holds
  // every beat that will come. A SnpResp in either cycle is ignored.
  logic fwd_cut;
  logic fwd_whole;
  logic owner_lost;
  logic wb_cut;
  logic lost_write;

  assign fwd_fence  = active && owner_fenced && !fwd_fence_q &&
                      (fwd_resp_wait || (fwd_held && (fwd_beats != ALL_BEATS)));
  assign fwd_cut    = fwd_fence_q && (fwd_beats != ALL_BEATS);
  assign fwd_whole  = fwd_fence_q && (fwd_beats == ALL_BEATS);
  assign owner_lost = active && proxy && snp_owner;
  assign wb_cut     = active && req_fenced && wb_wait && !ev_wb_data;

  assign lost_write = fwd_cut || (owner_lost && !io_write) || (wb_cut && wb_lost);

  // ---------------------------------------------------------------------------
  // FAR ATOMIC
  // ---------------------------------------------------------------------------
  logic atomic_flow;  // aligned atomic
  logic atomic_rd;  // line from memory after the operand
  logic atomic_resolve;  // owner snooped, memory read if it returned no line
  logic atomic_line;  // line in the slot, operation not posted yet
  logic atomic_todo;
  logic atomic_wait;
  logic atomic_lost;  // line lost: poisoned AtomicData, no operation
  logic atomic_lost_post;
  logic atomic_cut;  // requester fenced before its operand
  logic ev_atomic_operand;
  logic atomic_read_now;

  assign ev_atomic_operand = ev_operand && atomic_flow;
  assign atomic_cut        = active && atomic_flow && op_wait && req_fenced;
  assign atomic_lost_post  = active && atomic_lost && !op_wait && snoops_done && !req_fenced;
  assign atomic_read_now   = (ev_atomic_operand && atomic_rd) ||
                             (atomic_resolve && snoops_done && !snp_data && !atomic_lost && !owner_lost);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      atomic_flow    <= 1'b0;
      atomic_rd      <= 1'b0;
      atomic_resolve <= 1'b0;
      atomic_line    <= 1'b0;
      atomic_todo    <= 1'b0;
      atomic_wait    <= 1'b0;
      atomic_lost    <= 1'b0;
    end else if (load) begin
      atomic_flow    <= launch.atomic;
      atomic_rd      <= launch.atomic_rd;
      atomic_resolve <= 1'b0;
      atomic_line    <= launch.atomic && !launch.lost && second_q && snp_data;
      atomic_todo    <= 1'b0;
      atomic_wait    <= 1'b0;
      atomic_lost    <= launch.atomic && launch.lost;
    end else begin
      if (atomic_cut) begin
        atomic_flow <= 1'b0;
      end
      if (ev_atomic_operand && !atomic_rd && !atomic_lost) begin
        atomic_resolve <= 1'b1;
      end else if (snoops_done) begin
        atomic_resolve <= 1'b0;
      end

      // A fenced owner's line is lost, so memory is stale and is not read.
      if (owner_lost && atomic_flow) begin
        atomic_lost <= 1'b1;
      end else if (atomic_lost_post || req_fenced) begin
        atomic_lost <= 1'b0;
      end

      // every snoop answered before the operation, so no cluster keeps a copy of the old value
      if (atomic_flow && !atomic_lost && ((rd_done && rd_wait) || ev_snp_data)) begin
        atomic_line <= 1'b1;
      end else if (atomic_line && snoops_done) begin
        atomic_line <= 1'b0;
      end
      if (atomic_line && snoops_done) begin
        atomic_todo <= 1'b1;
      end else if (atomic_take) begin
        atomic_todo <= 1'b0;
      end

      if (atomic_take) begin
        atomic_wait <= 1'b1;
      end else if (atomic_done) begin
        atomic_wait <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SNOOP AND FORWARD
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_todo      <= 1'b0;
      snp_op        <= SNP_INV;
      snp_targets   <= '0;
      snp_owner     <= 1'b0;
      fwd_resp_wait <= 1'b0;
      fwd_held      <= 1'b0;
      fwd_beats     <= '0;
      fwd_fence_q   <= 1'b0;
      snp_data      <= 1'b0;
    end else if (load) begin
      snp_todo      <= launch.snp;
      snp_op        <= launch.snp_op;
      snp_targets   <= launch.snp_targets;
      snp_owner     <= launch.snp_owner;
      fwd_resp_wait <= launch.fwd;
      fwd_held      <= 1'b0;
      fwd_beats     <= '0;
      fwd_fence_q   <= 1'b0;
      snp_data      <= second_q && snp_data;
    end else begin
      if (snp_grant) begin
        snp_todo <= 1'b0;
      end
      // The entry was written I at the lookup, so the holders are snooped even when the operand never
      // comes. A dirty line is then written back unchanged.
      if ((ev_operand || atomic_cut) && (snp_targets != '0)) begin
        snp_todo <= 1'b1;
      end
      if (fwd_cut) begin
        fwd_resp_wait <= 1'b0;
        fwd_held      <= 1'b0;
      end else if (fwd_whole) begin
        fwd_resp_wait <= 1'b0;
        fwd_held      <= 1'b1;
      end else if (ev_fwd_resp) begin
        fwd_resp_wait <= 1'b0;
        fwd_held      <= rsp_held && rsp_fwd;
      end
      fwd_beats   <= fwd_beats_next;
      fwd_fence_q <= fwd_fence;
      if (ev_snp_data) begin
        snp_data <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // BROADCAST
  // ---------------------------------------------------------------------------
  // The second lookup waits until every answer is in and dirty data is written, so that it starts
  // with no memory access outstanding.
  logic bcast_done;

  assign bcast_done = active && bcast && snoops_done && !wr_todo && !wr_wait && !op_wait && !dn_todo && !dn_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bcast    <= 1'b0;
      held_q   <= 1'b0;
      second_q <= 1'b0;
      relook   <= 1'b0;
    end else if (load) begin
      bcast    <= launch.bcast;
      held_q   <= second_q && held_q;
      second_q <= 1'b0;
      relook   <= 1'b0;
    end else begin
      if (bcast && ev_held) begin
        held_q <= 1'b1;
      end
      if (bcast_done) begin
        bcast    <= 1'b0;
        second_q <= 1'b1;
      end
      relook <= bcast_done;
    end
  end

  assign second  = second_q;
  assign held    = held_q;
  assign line_in = snp_data;

  // ---------------------------------------------------------------------------
  // DOWNSTREAM MESSAGES
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn_todo    <= 1'b0;
      dn_on_data <= 1'b0;
      dn_wait    <= 1'b0;
      dn_flight  <= '0;
      dn_kind_q  <= DN_COMP;
      dn_state_q <= CST_I;
      dn_ack_q   <= '0;
      dn_poison  <= '0;
      inv_relay  <= 1'b0;
      inv_count  <= '0;
    end else if (load) begin
      dn_todo    <= launch.dn_now;
      dn_on_data <= launch.dn_on_data;
      dn_wait    <= 1'b0;
      dn_flight  <= '0;
      dn_kind_q  <= launch.dn_kind;
      dn_state_q <= launch.dn_state;
      dn_ack_q   <= launch.dn_ack;
      dn_poison  <= launch.lost ? ALL_BEATS : '0;
      inv_relay  <= launch.inv_relay;
      inv_count  <= '0;
    end else begin
      // line in the slot, from memory or from the owner
      if (dn_on_data && (rd_done || ev_fwd_line || fwd_cut)) begin
        dn_todo    <= 1'b1;
        dn_on_data <= 1'b0;
      end
      if (ev_fwd_line) begin
        dn_state_q <= dat_state;
      end
      if (fwd_cut) begin
        dn_poison <= ~fwd_beats;
      end
      if (owner_lost && atomic_flow) begin
        dn_poison <= ALL_BEATS;
      end

      if ((ev_operand && !atomic_flow && !bcast) || atomic_done || atomic_lost_post) begin
        dn_todo    <= 1'b1;
        dn_kind_q  <= DN_ATOMIC_DATA;
        dn_state_q <= CST_I;
      end

      // a sent pulse of an earlier message must not clear a message posted now
      if (main_post) begin
        dn_todo <= 1'b0;
        dn_wait <= 1'b1;
      end else if (sent) begin
        dn_wait <= 1'b0;
      end

      if (dn_grant && !sent) begin
        dn_flight <= dn_flight + 1'b1;
      end else if (!dn_grant && sent && (dn_flight != '0)) begin
        dn_flight <= dn_flight - 1'b1;
      end

      inv_count <= inv_count + ACK_CNT_W'(ev_inv_ack) + ACK_CNT_W'(ev_proxy_inv) - ACK_CNT_W'(inv_post);
    end
  end

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  logic fwd_write_now;
  logic snp_write_now;
  logic wb_write_now;
  logic io_write_now;
  logic io_read_mem;

  assign fwd_write_now = fwd_write_arm && !fwd_resp_wait && (fwd_beats == ALL_BEATS);
  assign snp_write_now = ev_snp_data && data_write && dat_dirty;
  assign wb_write_now  = ev_wb_data && dat_still_valid;
  assign io_write_now  = io_write_arm && wdata_got && (!io_partial || snoops_done);
  assign io_read_mem   = io_resolve && snoops_done && !snp_data && !wr_poison && !owner_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_todo         <= 1'b0;
      rd_wait         <= 1'b0;
      rd_after_wr     <= 1'b0;
      wr_todo         <= 1'b0;
      wr_wait         <= 1'b0;
      wr_masked       <= 1'b0;
      wr_poison       <= 1'b0;
      wr_poison_beats <= '0;
      lost_todo       <= 1'b0;
      wb_lost         <= 1'b0;
      fwd_write_arm   <= 1'b0;
      data_write      <= 1'b0;
      io_write_arm    <= 1'b0;
    end else if (load) begin
      // a lost line is written poisoned at once, and a read it needs waits for that write
      rd_todo         <= 1'b0;
      rd_wait         <= launch.mem_rd && !launch.lost;
      rd_after_wr     <= launch.mem_rd && launch.lost;
      wr_todo         <= launch.lost && !launch.io_write;
      wr_wait         <= 1'b0;
      wr_masked       <= 1'b0;
      wr_poison       <= launch.lost;
      wr_poison_beats <= '0;
      lost_todo       <= launch.lost;
      wb_lost         <= launch.wb_lost;
      fwd_write_arm   <= launch.fwd_write;
      data_write      <= (launch.flow == TOP_VICTIM) || launch.io_read ||
                       (launch.bcast && (launch.flow != TOP_IO_WRITE));
      io_write_arm  <= launch.io_write;
    end else begin
      // owner answered without the line: memory is current
      if ((ev_fwd_resp && !(rsp_held && rsp_fwd) && !fwd_cut) || io_read_mem || (rd_after_wr && wr_done) ||
          atomic_read_now) begin
        rd_todo <= 1'b1;
      end else if (rd_grant) begin
        rd_todo <= 1'b0;
      end
      if (rd_grant) begin
        rd_wait <= 1'b1;
      end else if (rd_done) begin
        rd_wait <= 1'b0;
      end
      if (wr_done) begin
        rd_after_wr <= 1'b0;
      end else if (owner_lost && io_resolve) begin
        rd_after_wr <= 1'b1;
      end

      // a clean or missing line needs no write
      if (ev_fwd_resp && !(rsp_held && rsp_fwd && rsp_dirty) && !fwd_whole) begin
        fwd_write_arm <= 1'b0;
      end else if (fwd_write_now || fwd_cut) begin
        fwd_write_arm <= 1'b0;
      end
      if (io_write_now) begin
        io_write_arm <= 1'b0;
      end
      if (atomic_cut) begin
        data_write <= 1'b1;
      end

      // memory gets the same beats poisoned as the requester of a cut forward
      if ((lost_write && !fwd_cut) || owner_lost) begin
        wr_poison <= 1'b1;
      end
      if (fwd_cut) begin
        wr_poison_beats <= ~fwd_beats;
      end
      if (lost_write || owner_lost) begin
        lost_todo <= 1'b1;
      end else if (lost_grant) begin
        lost_todo <= 1'b0;
      end

      if ((fwd_write_now || snp_write_now || wb_write_now || io_write_now || lost_write ||
           atomic_done) && !wr_todo) begin
        wr_todo   <= 1'b1;
        wr_masked <= io_write_now && io_partial && !snp_data && !wr_poison && !owner_lost;
      end else if (wr_grant) begin
        wr_todo <= 1'b0;
      end
      if (wr_grant) begin
        wr_wait <= 1'b1;
      end else if (wr_done) begin
        wr_wait <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTER AND I/O EVENTS
  // ---------------------------------------------------------------------------
  // A fenced requester's own messages never come, so its waits end at once.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_wait     <= 1'b0;
      wb_wait      <= 1'b0;
      op_wait      <= 1'b0;
      io_read      <= 1'b0;
      io_resolve   <= 1'b0;
      io_write     <= 1'b0;
      io_partial   <= 1'b0;
      ordered_todo <= 1'b0;
      rdata_ready  <= 1'b0;
    end else if (load) begin
      ack_wait     <= launch.comp_ack;
      wb_wait      <= launch.wb_data;
      op_wait      <= launch.operand;
      io_read      <= launch.io_read;
      io_resolve   <= launch.io_read && launch.snp;
      io_write     <= launch.io_write;
      io_partial   <= launch.io_partial;
      ordered_todo <= launch.io_write;
      rdata_ready  <= launch.io_read && second_q && snp_data;
    end else begin
      if (ev_comp_ack || req_fenced) begin
        ack_wait <= 1'b0;
      end
      if (ev_wb_data || req_fenced) begin
        wb_wait <= 1'b0;
      end
      if (ev_operand || req_fenced) begin
        op_wait <= 1'b0;
      end
      if (io_resolve && snoops_done) begin
        io_resolve <= 1'b0;
      end
      if (ordered) begin
        ordered_todo <= 1'b0;
      end
      if (io_read && ((rd_done && rd_wait) || ev_snp_data)) begin
        rdata_ready <= 1'b1;
      end else if (rdata_taken) begin
        rdata_ready <= 1'b0;
      end
    end
  end

  // I/O write data may land before the lookup, so it is kept from the allocation on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdata_got <= 1'b0;
    end else if (alloc) begin
      wdata_got <= 1'b0;
    end else if (wdata_done) begin
      wdata_got <= 1'b1;
    end
  end

  // An I/O write completes only when memory has it and every stale copy is gone, so B never lets the
  // master see the write before a cluster could still read the old line.
  logic resp_todo;
  logic mem_written;
  logic mem_write_err;
  logic resp_fire;

  assign resp_fire = active && resp_todo && mem_written && snoops_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_todo     <= 1'b0;
      mem_written   <= 1'b0;
      mem_write_err <= 1'b0;
    end else if (load) begin
      resp_todo     <= launch.io_write;
      mem_written   <= 1'b0;
      mem_write_err <= 1'b0;
    end else begin
      if (wr_done && io_write && active) begin
        mem_written   <= 1'b1;
        mem_write_err <= wr_done_err;
      end
      if (resp_fire) begin
        resp_todo <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_resp <= 1'b0;
      wr_err  <= 1'b0;
    end else begin
      wr_resp <= resp_fire;
      wr_err  <= resp_fire && mem_write_err;
    end
  end

  // ---------------------------------------------------------------------------
  // AGENT TIMER
  // ---------------------------------------------------------------------------
  // CompAck is timed only once the grant and every relayed InvAck have left, WriteData and the operand
  // from the DBIDResp. A hung sharer or owner therefore runs out on its own snoop timer first.
  logic              timer_run;
  logic [TICK_W-1:0] ticks;
  logic              reported;

  assign timer_run = active && !req_fenced && !dn_todo && !dn_on_data && (dn_flight == '0) &&
                     ((ack_wait && snoops_done && (inv_count == '0)) || wb_wait || op_wait);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ticks    <= '0;
      reported <= 1'b0;
    end else if (!timer_run || load) begin
      ticks    <= '0;
      reported <= 1'b0;
    end else begin
      if (tick && (ticks != TIMEOUT_TICKS)) begin
        ticks <= ticks + 1'b1;
      end
      if (timeout_grant) begin
        reported <= 1'b1;
      end
    end
  end

  assign timeout_req = timer_run && (ticks == TIMEOUT_TICKS) && !reported;

  // ---------------------------------------------------------------------------
  // CLOSE
  // ---------------------------------------------------------------------------
  logic waits_clear;
  logic posts_clear;

  assign posts_clear = !snp_todo && !rd_todo && !dn_todo && (inv_count == '0) && !wr_todo && !ordered_todo &&
                       !resp_todo && !lost_todo && !relook && !atomic_todo && !atomic_lost;
  assign waits_clear = !snp_pending && !fwd_resp_wait && !fwd_write_arm &&
                       !(fwd_held && (fwd_beats != ALL_BEATS)) && !rd_wait && !rd_after_wr && !dn_on_data &&
                       !dn_wait && !wr_wait && !ack_wait && !wb_wait && !op_wait && !io_resolve &&
                       !rdata_ready && !io_write_arm && !bcast && !second_q && !atomic_resolve && !atomic_line &&
                       !atomic_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (load) begin
      active <= 1'b1;
    end else if (close) begin
      active <= 1'b0;
    end
  end

  // A proxy answer comes with the snoop's outstanding bit already clear, and the poisoned write or
  // relayed InvAck it asks for is only set up in the next cycle, so the tracker does not close on it.
  assign close = active && posts_clear && waits_clear && !proxy;
  assign ordered = active && ordered_todo && snoops_done;

  assign snp_req = active && snp_todo;
  assign dn_req = active && (dn_todo || (inv_count != '0));
  assign lost_req = active && lost_todo;

  // the main message goes ahead of relayed InvAcks
  assign dn_main = dn_todo;
  assign dn_kind = dn_todo ? dn_kind_q : DN_INV_ACK;
  assign dn_state = dn_todo ? dn_state_q : CST_I;
  assign dn_ack = dn_todo ? dn_ack_q : '0;
  assign dn_err = !atomic_flow;
  assign atomic_req = active && atomic_todo;
  assign rd_req = active && rd_todo;
  assign wr_req = active && wr_todo;

endmodule
