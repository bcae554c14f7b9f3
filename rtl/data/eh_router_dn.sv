// Downstream queues and senders of one cluster link: RSP down and DAT down.
module eh_router_dn
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fenced,  // queues drained without sending, sent pulses kept, credits zero
    input logic tick,

    // DESCRIPTORS
    input  logic    eng_push,    // engine message for this cluster, room was high
    input  dn_msg_t eng_msg,
    output logic    eng_room,
    input  logic    retry_push,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dn_msg_t retry_msg,   // RetryAck and PCrdGrant use the RSP fields only
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    retry_room,

    // LINE BUFFER READS
    output logic         rd_req,
    output dat_dn_flit_t rd_flit,    // header of the beat to read, data not used
    input  logic         rd_grant,
    input  logic         ret_valid,  // a beat read for this cluster is back
    input  dat_dn_flit_t ret_flit,

    // LINK
    output logic         rspd_valid,
    output rsp_dn_flit_t rspd_flit,
    input  logic         rspd_credit,
    output logic         datd_valid,
    output dat_dn_flit_t datd_flit,
    input  logic         datd_credit,

    // LAST FLIT OF AN ENGINE MESSAGE ON THE LINK
    output logic             rsp_sent,
    output logic [TRK_W-1:0] rsp_sent_trk,
    output logic             dat_sent,
    output logic [TRK_W-1:0] dat_sent_trk,

    // A MESSAGE WAITED TOO LONG FOR A CREDIT
    output logic             wait_expired,
    output logic [TRK_W-1:0] wait_trk
);

  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned DAT_DEPTH = 4;
  localparam int unsigned RSP_W = $bits(rsp_dn_flit_t);
  localparam int unsigned INFLIGHT_W = $clog2(LB_RD_LAT + 1);

  function automatic rsp_dn_flit_t rsp_flit_of(
      input dn_kind_e kind, input logic [TXN_W-1:0] txn_id, input logic [TRK_W-1:0] trk,
      input logic [ACK_CNT_W-1:0] ack_count, input cache_state_e state);
    rsp_dn_flit_t flit;
    case (kind)
      DN_COMP:      flit.opcode = RSPD_COMP;
      DN_DBID_RESP: flit.opcode = RSPD_DBID_RESP;
      DN_INV_ACK:   flit.opcode = RSPD_INV_ACK;
      DN_RETRY_ACK: flit.opcode = RSPD_RETRY_ACK;
      default:      flit.opcode = RSPD_PCRD_GRANT;
    endcase
    flit.txn_id    = txn_id;
    flit.htid      = trk;
    flit.ack_count = ack_count;
    flit.state     = state;
    return flit;
  endfunction

  function automatic logic is_dat_kind(input dn_kind_e kind);
    return (kind == DN_COMP_DATA) || (kind == DN_ATOMIC_DATA);
  endfunction

  // ---------------------------------------------------------------------------
  // QUEUES
  // ---------------------------------------------------------------------------
  logic         eng_rsp_empty;
  logic         eng_rsp_full;
  logic         eng_rsp_pop;
  rsp_dn_flit_t eng_rsp_head;
  logic         retry_empty;
  logic         retry_full;
  logic         retry_pop;
  rsp_dn_flit_t retry_head;
  logic         dat_empty;
  logic         dat_full;
  logic         dat_pop;
  dn_msg_t      dat_head;

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_eng_rsp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(eng_push && !is_dat_kind(eng_msg.kind)),
      .wdata(rsp_flit_of(
          eng_msg.kind, eng_msg.txn_id, eng_msg.trk, eng_msg.ack_count, eng_msg.state
      )),
      .pop(eng_rsp_pop),
      .rdata(eng_rsp_head),
      .empty(eng_rsp_empty),
      .full(eng_rsp_full),
      .count()
  );

  eh_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_DEPTH)
  ) u_retry_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(retry_push),
      .wdata(rsp_flit_of(
          retry_msg.kind, retry_msg.txn_id, retry_msg.trk, retry_msg.ack_count, retry_msg.state
      )),
      .pop(retry_pop),
      .rdata(retry_head),
      .empty(retry_empty),
      .full(retry_full),
      .count()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // DAT HEAD REGISTER
  // The DAT queue keeps its head in a register in front of the FIFO, because the read request
  // behind the FIFO's read mux, the shared read arbitration and the pop of another cluster did not
  // fit in one cycle. A push into an empty queue still reaches the head in the next cycle.
  // DAT_DEPTH messages wait behind the head, so the queue holds DAT_DEPTH + 1.
  // Every push writes a FIFO slot, also one that goes straight to the head, which is safe only
  // because the engine pushes while the FIFO has room.
  // Only the fields of the read request pass through the head register. The rest of the message waits
  // in DAT_DEPTH + 1 bodies beside it, pushed and popped with it, because the pop comes through the line
  // buffer's grant and its enable on the whole message did not fit behind it.
  typedef struct packed {
    dn_kind_e         kind;
    logic [TRK_W-1:0] trk;
    logic             poison;
    logic [BEATS-1:0] poison_beats;
  } dat_key_t;

  dat_key_t dat_key;
  dn_msg_t  dat_body;
  logic     dat_push;

  assign dat_push = eng_push && is_dat_kind(eng_msg.kind);

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH   ($bits(dat_key_t)),
      .DEPTH   (DAT_DEPTH),
      .HEAD_REG(1'b1)
  ) u_dat_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (dat_push),
      .wdata({eng_msg.kind, eng_msg.trk, eng_msg.poison, eng_msg.poison_beats}),
      .pop  (dat_pop),
      .rdata(dat_key),
      .empty(dat_empty),
      .full (dat_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DAT BODIES, one-hot pointers over DAT_DEPTH + 1 entries
  localparam int unsigned BODIES = DAT_DEPTH + 1;

  dn_msg_t             body_q[BODIES];
  logic   [BODIES-1:0] body_put_q;
  logic   [BODIES-1:0] body_take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      body_put_q  <= BODIES'(1);
      body_take_q <= BODIES'(1);
    end else begin
      if (dat_push) begin
        body_put_q <= {body_put_q[BODIES-2:0], body_put_q[BODIES-1]};
      end
      if (dat_pop) begin
        body_take_q <= {body_take_q[BODIES-2:0], body_take_q[BODIES-1]};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < BODIES; e++) begin
      if (dat_push && body_put_q[e]) begin
        body_q[e] <= eng_msg;
      end
    end
  end

  always_comb begin
    dat_body = '0;
    for (int e = 0; e < BODIES; e++) begin
      dat_body = dat_body | (body_take_q[e] ? body_q[e] : '0);
    end
  end

  always_comb begin
    dat_head              = dat_body;
    dat_head.kind         = dat_key.kind;
    dat_head.trk          = dat_key.trk;
    dat_head.poison       = dat_key.poison;
    dat_head.poison_beats = dat_key.poison_beats;
  end

  // the engine sees one room bit a cluster, whichever channel its message takes
  assign eng_room   = !eng_rsp_full && !dat_full;
  assign retry_room = !retry_full;

  // ---------------------------------------------------------------------------
  // DAT DOWN ISSUE
  // ---------------------------------------------------------------------------
  // A credit is taken when a beat's read is granted, so the beat goes straight onto the link when it
  // returns. An atomic beat waits until no read of this cluster is in flight, to keep message order.
  logic [  CREDIT_W-1:0] dat_credit_q;
  logic [    BEAT_W-1:0] issue_beat_q;
  logic [INFLIGHT_W-1:0] inflight_q;
  logic                  head_comp;
  logic                  head_atomic;
  logic                  atomic_load;
  logic                  dat_take;
  logic                  dat_drop;
  logic                  read_done_q;  // last beat granted, the head leaves now

  // A fenced cluster's message is dropped without slot reads once its reads in flight are back, so
  // a message cut between beats still gives exactly one sent pulse.
  // A CompData descriptor leaves the queue in the cycle after its last beat's grant, and asks nothing
  // in that cycle. The grant comes through the shared read arbitration and was too late to move the
  // queue in its own cycle.
  assign head_comp   = !dat_empty && (dat_head.kind == DN_COMP_DATA) && !read_done_q;
  assign head_atomic = !dat_empty && (dat_head.kind == DN_ATOMIC_DATA);
  assign rd_req      = head_comp && (dat_credit_q != '0) && !fenced;
  assign atomic_load = head_atomic && (dat_credit_q != '0) && (inflight_q == '0) && !fenced;
  assign dat_drop    = !dat_empty && fenced && (inflight_q == '0) && !read_done_q;
  assign dat_take    = rd_grant || atomic_load;
  assign dat_pop     = atomic_load || dat_drop || read_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= rd_grant && (issue_beat_q == BEAT_W'(BEATS - 1));
    end
  end

  always_comb begin
    rd_flit           = '0;
    rd_flit.opcode    = DATD_COMP_DATA;
    rd_flit.txn_id    = dat_head.txn_id;
    rd_flit.htid      = dat_head.trk;
    rd_flit.beat      = issue_beat_q;
    rd_flit.state     = dat_head.state;
    rd_flit.ack_count = dat_head.ack_count;
    rd_flit.err       = dat_head.err;
    rd_flit.poison    = dat_head.poison || dat_head.poison_beats[issue_beat_q];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_credit_q <= '0;
      issue_beat_q <= '0;
      inflight_q   <= '0;
    end else begin
      if (fenced) begin
        dat_credit_q <= '0;
      end else begin
        dat_credit_q <= dat_credit_q + CREDIT_W'(datd_credit) - CREDIT_W'(dat_take);
      end
      inflight_q <= inflight_q + INFLIGHT_W'(rd_grant) - INFLIGHT_W'(ret_valid);
      if (dat_drop) begin
        issue_beat_q <= '0;
      end else if (rd_grant) begin
        issue_beat_q <= issue_beat_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DAT DOWN LINK
  // ---------------------------------------------------------------------------
  dat_dn_flit_t             atomic_flit;
  logic                     dat_last;
  logic         [TRK_W-1:0] dat_last_trk;

  always_comb begin
    atomic_flit           = '0;
    atomic_flit.opcode    = DATD_ATOMIC_DATA;
    atomic_flit.txn_id    = dat_head.txn_id;
    atomic_flit.htid      = dat_head.trk;
    atomic_flit.state     = dat_head.state;
    atomic_flit.ack_count = dat_head.ack_count;
    atomic_flit.err       = dat_head.err;
    atomic_flit.poison    = dat_head.poison;
    atomic_flit.data      = DATA_W'(dat_head.value);
  end

  assign dat_last     = atomic_load || dat_drop || (ret_valid && (ret_flit.beat == BEAT_W'(BEATS - 1)));
  assign dat_last_trk = ret_valid ? ret_flit.htid : dat_head.trk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      datd_valid <= 1'b0;
      dat_sent   <= 1'b0;
    end else begin
      datd_valid <= (ret_valid || atomic_load) && !fenced;
      dat_sent   <= dat_last;
    end
  end

  // the link fields are reset too, so that no output is unknown after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      datd_flit    <= '0;
      dat_sent_trk <= '0;
    end else if (ret_valid) begin
      datd_flit    <= ret_flit;
      dat_sent_trk <= ret_flit.htid;
    end else if (atomic_load) begin
      datd_flit    <= atomic_flit;
      dat_sent_trk <= atomic_flit.htid;
    end else if (dat_drop) begin
      dat_sent_trk <= dat_head.trk;
    end
  end

  // ---------------------------------------------------------------------------
  // RSP DOWN LINK
  // ---------------------------------------------------------------------------
  // An engine message waits one cycle when the last DAT beat of the same tracker goes out, so that
  // every message of a tracker gives its own sent pulse.
  logic [CREDIT_W-1:0] rsp_credit_q;
  logic                retry_first_q;
  logic                eng_ok;
  logic                pick_retry;
  logic                rsp_load;
  logic                dat_last_same;

  assign dat_last_same = dat_last && (dat_last_trk == eng_rsp_head.htid);
  assign eng_ok        = !eng_rsp_empty && !dat_last_same;
  assign pick_retry    = !retry_empty && (retry_first_q || !eng_ok);
  assign rsp_load      = ((rsp_credit_q != '0) || fenced) && (eng_ok || !retry_empty);
  assign retry_pop     = rsp_load && pick_retry;
  assign eng_rsp_pop   = rsp_load && !pick_retry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_credit_q  <= '0;
      retry_first_q <= 1'b0;
      rspd_valid    <= 1'b0;
      rsp_sent      <= 1'b0;
    end else begin
      if (fenced) begin
        rsp_credit_q <= '0;
      end else begin
        rsp_credit_q <= rsp_credit_q + CREDIT_W'(rspd_credit) - CREDIT_W'(rsp_load);
      end
      if (rsp_load) begin
        retry_first_q <= !pick_retry;
      end
      rspd_valid <= rsp_load && !fenced;
      rsp_sent   <= eng_rsp_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rspd_flit    <= '0;
      rsp_sent_trk <= '0;
    end else if (rsp_load) begin
      rspd_flit    <= pick_retry ? retry_head : eng_rsp_head;
      rsp_sent_trk <= eng_rsp_head.htid;
    end
  end

  // ---------------------------------------------------------------------------
  // CREDIT WAIT TIMERS
  // ---------------------------------------------------------------------------
  // RetryAck and PCrdGrant carry no tracker and are timed by the ingress through the reservation.
  logic rsp_expired;
  logic dat_expired;

  eh_agent_timer u_rsp_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .run    (!eng_rsp_empty && !fenced),
      .restart(eng_rsp_pop),
      .tick   (tick),
      .expired(rsp_expired)
  );

  eh_agent_timer u_dat_timer (
      .clk    (clk),
      .rst_n  (rst_n),
      .run    (!dat_empty && !fenced),
      .restart(dat_take),
      .tick   (tick),
      .expired(dat_expired)
  );

  assign wait_expired = rsp_expired || dat_expired;
  assign wait_trk     = rsp_expired ? eng_rsp_head.htid : dat_head.trk;

endmodule
