// Request ingress: agent queues, tracker offers, retries and protocol credit grants.
module eh_req_ingress
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                 [NUM_CLUSTERS-1:0] cl_req_valid,
    input  req_flit_t            [NUM_CLUSTERS-1:0] cl_req_flit,
    output logic                 [NUM_CLUSTERS-1:0] cl_req_credit,
           eh_io_if.ingress                         io,
           eh_alloc_if.ingress                      alloc,
           eh_trk_ctl_if.monitor                    trk,
           eh_dnmsg_if.source                       retry,
           eh_fence_if.unit                         fence
);

  localparam int unsigned NUM_AGENT = NUM_CLUSTERS + NUM_IO_PORTS;
  localparam int unsigned IO_QUEUE_DEPTH = 2;
  localparam int unsigned OWED_W = TXN_W + 1;  // one credit per cluster transaction id at most
  localparam int unsigned SLOT_W = TRK_W + 1;
  localparam int unsigned CREDIT_CNT_W = $clog2(REQ_CREDITS + 1);
  localparam int unsigned PORT_CNT_W = $clog2(IO_PORT_TRK + 1);

  // ---------------------------------------------------------------------------
  // AGENT QUEUES
  // ---------------------------------------------------------------------------
  logic     [NUM_AGENT-1:0] push;
  logic     [NUM_AGENT-1:0] pop;
  logic     [NUM_AGENT-1:0] head_valid;
  logic     [NUM_AGENT-1:0] head_new;
  trk_req_t [NUM_AGENT-1:0] push_req;
  trk_req_t [NUM_AGENT-1:0] head;

  function automatic trk_op_e op_of(req_op_e opcode);
    case (opcode)
      REQ_READ_UNIQUE:  return TOP_READ_UNIQUE;
      REQ_CLEAN_UNIQUE: return TOP_CLEAN_UNIQUE;
      REQ_WRITE_BACK:   return TOP_WRITE_BACK;
      REQ_EVICT:        return TOP_EVICT;
      REQ_ATOMIC:       return TOP_ATOMIC;
      default:          return TOP_READ_SHARED;
    endcase
  endfunction

  // FENCED CLUSTERS
  // Flits of a fenced cluster are dropped at the link, and its queue is emptied one entry a cycle.
  logic [NUM_CLUSTERS-1:0] fenced;
  logic [NUM_CLUSTERS-1:0] fence_now;
  logic [NUM_CLUSTERS-1:0] readmit;
  logic [NUM_CLUSTERS-1:0] drop;
  logic [NUM_AGENT-1:0]    fenced_agent;

  assign fenced    = fence.fenced[NUM_CLUSTERS-1:0];
  assign fence_now = fence.fence_now[NUM_CLUSTERS-1:0];
  assign readmit   = fence.readmit[NUM_CLUSTERS-1:0];
  assign fenced_agent = NUM_AGENT'(fenced);

  // A flit is taken only while its cluster holds a link credit, and any other is discarded here. The
  // queue counts its head register, so REQ_CREDITS entries in all never overflow it.
  logic [NUM_CLUSTERS-1:0][CREDIT_CNT_W-1:0] held_q;  // link credits the cluster holds

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster_queue
    logic                    empty;
    logic [CREDIT_CNT_W-1:0] count;

    assign push[c] = cl_req_valid[c] && !fenced[c] && (held_q[c] != '0);

    always_comb begin
      push_req[c]             = '0;
      push_req[c].op          = op_of(cl_req_flit[c].opcode);
      push_req[c].agent       = AGENT_W'(c);
      push_req[c].txn_id      = cl_req_flit[c].txn_id;
      push_req[c].addr        = cl_req_flit[c].addr;
      push_req[c].allow_retry = cl_req_flit[c].allow_retry;
      push_req[c].atomic_op   = cl_req_flit[c].atomic_op;
      push_req[c].atomic_size = cl_req_flit[c].atomic_size;
    end

    eh_fifo #(
        .WIDTH   ($bits(trk_req_t)),
        .DEPTH   (REQ_CREDITS - 1),
        .HEAD_REG(1'b1),
        .COUNT_W (CREDIT_CNT_W)
    ) u_queue (
        .clk  (clk),
        .rst_n(rst_n),
        .push (push[c]),
        .wdata(push_req[c]),
        .pop  (pop[c] || drop[c]),
        .rdata(head[c]),
        .empty(empty),
        /* verilator lint_off PINCONNECTEMPTY */
        .full (),
        /* verilator lint_on PINCONNECTEMPTY */
        .count(count)
    );

    assign head_valid[c] = !empty && !fenced[c];
    assign drop[c]       = !empty && fenced[c];
    assign head_new[c]   = pop[c] ? ((count != '0) || push[c]) : (empty && push[c]);
  end

  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_io_queue
    localparam int unsigned AGENT = NUM_CLUSTERS + p;
    localparam int unsigned COUNT_W = $clog2(IO_QUEUE_DEPTH + 1);

    logic               empty;
    logic               full;
    logic [COUNT_W-1:0] count;

    assign io.req_ready[p] = alloc.init_done && !full;
    assign push[AGENT]     = io.req_valid[p] && io.req_ready[p];

    always_comb begin
      push_req[AGENT]       = io.req[p];
      push_req[AGENT].agent = AGENT_W'(AGENT);
    end

    eh_fifo #(
        .WIDTH   ($bits(trk_req_t)),
        .DEPTH   (IO_QUEUE_DEPTH - 1),
        .HEAD_REG(1'b1),
        .COUNT_W (COUNT_W)
    ) u_queue (
        .clk  (clk),
        .rst_n(rst_n),
        .push (push[AGENT]),
        .wdata(push_req[AGENT]),
        .pop  (pop[AGENT]),
        .rdata(head[AGENT]),
        .empty(empty),
        .full (full),
        .count(count)
    );

    assign head_valid[AGENT] = !empty;
    assign head_new[AGENT]   = pop[AGENT] ? ((count != '0) || push[AGENT]) : (empty && push[AGENT]);
  end

  // ---------------------------------------------------------------------------
  // AGE ORDERS
  // ---------------------------------------------------------------------------
  logic [NUM_AGENT-1:0][NUM_AGENT-1:0] head_older;
  logic [NUM_AGENT-1:0][NUM_AGENT-1:0] owed_older;
  logic [NUM_AGENT-1:0]                owed_enter;

  eh_age_matrix #(
      .NUM(NUM_AGENT)
  ) u_head_age (
      .clk  (clk),
      .rst_n(rst_n),
      .enter(head_new),
      .older(head_older)
  );

  eh_age_matrix #(
      .NUM(NUM_AGENT)
  ) u_owed_age (
      .clk  (clk),
      .rst_n(rst_n),
      .enter(owed_enter),
      .older(owed_older)
  );

  // ---------------------------------------------------------------------------
  // ELIGIBILITY
  // ---------------------------------------------------------------------------
  logic [   NUM_AGENT-1:0][    OWED_W-1:0] owed_q;
  logic [   NUM_AGENT-1:0][    OWED_W-1:0] reserved_q;
  logic [      SLOT_W-1:0]                 reserved_total_q;
  logic [NUM_IO_PORTS-1:0][PORT_CNT_W-1:0] port_held_q;
  logic [NUM_IO_PORTS-1:0]                 head_owed_q;  // the port head is in the owed order

  logic                                    owed_none_q;  // no agent is owed a credit
  logic                                    slots_spare;
  logic                                    unreserved_ok;
  logic [   NUM_AGENT-1:0]                 use_reserved;
  logic [   NUM_AGENT-1:0]                 offer_spare_ok;  // eligible if slots_spare is high
  logic [   NUM_AGENT-1:0]                 offer_held_ok;  // eligible if it is low
  logic [   NUM_AGENT-1:0]                 retry_ok;
  logic [   NUM_AGENT-1:0]                 owe_join;
  logic [   NUM_AGENT-1:0]                 grant_owed_ok;  // eligible for a grant if slots_spare is high

  // a tracker beyond the reservations, and nobody waiting for one
  assign slots_spare   = alloc.agent_slots > reserved_total_q;
  assign unreserved_ok = owed_none_q && slots_spare;

  // A head with allow_retry set never takes a cluster reservation, which belongs to a retried request.
  // The offers are also formed for either value of slots_spare, so the picks below run beside its
  // compare and the compare only selects their results.
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      use_reserved[c] = !head[c].allow_retry && (reserved_q[c] != '0);
      offer_spare_ok[c] = alloc.init_done && head_valid[c] && (use_reserved[c] || owed_none_q);
      offer_held_ok[c] = alloc.init_done && head_valid[c] && use_reserved[c];
      retry_ok[c]     = alloc.init_done && head_valid[c] && head[c].allow_retry && !unreserved_ok &&
                        retry.room[c];
      owe_join[c] = 1'b0;
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      use_reserved[NUM_CLUSTERS+p] = reserved_q[NUM_CLUSTERS+p] != '0;
      offer_spare_ok[NUM_CLUSTERS+p] = alloc.init_done && head_valid[NUM_CLUSTERS+p] &&
                                       (port_held_q[p] < PORT_CNT_W'(IO_PORT_TRK)) &&
                                       (use_reserved[NUM_CLUSTERS+p] || owed_none_q);
      offer_held_ok[NUM_CLUSTERS+p]  = alloc.init_done && head_valid[NUM_CLUSTERS+p] &&
                                       (port_held_q[p] < PORT_CNT_W'(IO_PORT_TRK)) &&
                                       use_reserved[NUM_CLUSTERS+p];
      retry_ok[NUM_CLUSTERS+p] = 1'b0;
      owe_join[NUM_CLUSTERS+p]     = alloc.init_done && head_valid[NUM_CLUSTERS+p] && !head_owed_q[p] &&
                                     (port_held_q[p] < PORT_CNT_W'(IO_PORT_TRK)) &&
                                     !use_reserved[NUM_CLUSTERS+p] && !unreserved_ok;
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_AGENT; a++) begin
      grant_owed_ok[a] = alloc.init_done && (owed_q[a] != '0) &&
                         ((a >= NUM_CLUSTERS) || (retry.room[a] && !fenced_agent[a]));
    end
  end

  // ---------------------------------------------------------------------------
  // ARBITRATION
  // ---------------------------------------------------------------------------
  logic [NUM_AGENT-1:0] offer_sel;
  logic [NUM_AGENT-1:0] offer_spare_sel;
  logic [NUM_AGENT-1:0] offer_held_sel;
  logic [NUM_AGENT-1:0] retry_pick;
  logic [NUM_AGENT-1:0] grant;
  logic [NUM_AGENT-1:0] grant_owed;
  logic [NUM_AGENT-1:0] retry_sel;
  logic [NUM_AGENT-1:0] taken;
  logic                 grant_cluster;

  eh_oldest_pick #(
      .NUM(NUM_AGENT)
  ) u_offer_spare_pick (
      .request(offer_spare_ok),
      .older  (head_older),
      .grant  (offer_spare_sel)
  );

  eh_oldest_pick #(
      .NUM(NUM_AGENT)
  ) u_offer_held_pick (
      .request(offer_held_ok),
      .older  (head_older),
      .grant  (offer_held_sel)
  );

  assign offer_sel = slots_spare ? offer_spare_sel : offer_held_sel;

  eh_oldest_pick #(
      .NUM(NUM_AGENT)
  ) u_retry_pick (
      .request(retry_ok),
      .older  (head_older),
      .grant  (retry_pick)
  );

  eh_oldest_pick #(
      .NUM(NUM_AGENT)
  ) u_grant_pick (
      .request(grant_owed_ok),
      .older  (owed_older),
      .grant  (grant_owed)
  );

  assign grant = slots_spare ? grant_owed : '0;

  // A grant to a cluster takes the retry path before any RetryAck, so owed credits keep moving.
  assign grant_cluster = |grant[NUM_CLUSTERS-1:0];
  assign retry_sel     = grant_cluster ? '0 : retry_pick;
  assign taken         = alloc.fire ? offer_sel : '0;
  assign pop           = taken | retry_sel;

  // OFFER
  // The age order is total, so some head is picked whenever one is eligible. Valid is taken from the
  // eligible heads to keep the pick off the allocation path. Each pick drives a request of its own and
  // slots_spare selects last, so its compare stays off the request muxes.
  trk_req_t spare_req;
  trk_req_t held_req;

  always_comb begin
    alloc.valid = slots_spare ? |offer_spare_ok : |offer_held_ok;
    spare_req   = '0;
    held_req    = '0;
    for (int a = 0; a < NUM_AGENT; a++) begin
      spare_req = spare_req | (offer_spare_sel[a] ? head[a] : '0);
      held_req  = held_req | (offer_held_sel[a] ? head[a] : '0);
    end
    alloc.req = slots_spare ? spare_req : held_req;
  end

  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_io_alloc
    assign io.alloc_valid[p] = taken[NUM_CLUSTERS+p];
    assign io.alloc_trk[p]   = alloc.trk;
  end

  // RETRY PATH
  logic [NUM_AGENT-1:0] message_sel;

  assign message_sel = grant_cluster ? grant : retry_sel;

  always_comb begin
    retry.valid     = |message_sel;
    retry.cluster   = '0;
    retry.msg       = '0;
    retry.msg.kind  = grant_cluster ? DN_PCRD_GRANT : DN_RETRY_ACK;
    retry.msg.state = CST_I;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (message_sel[c]) begin
        retry.cluster = 3'(c);
      end
      if (retry_sel[c]) begin
        retry.msg.txn_id = head[c].txn_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // OWED ORDER AND RESERVATIONS
  // ---------------------------------------------------------------------------
  logic [NUM_AGENT-1:0]             joined;
  logic [NUM_AGENT-1:0]             reserved_used;
  logic [   SLOT_W-1:0]             reserved_granted;
  logic [NUM_AGENT-1:0][OWED_W-1:0] owed_next;
  logic [   SLOT_W-1:0]             released;

  assign joined           = owe_join | retry_sel;
  assign reserved_used    = taken & use_reserved;

  // A fenced cluster's reservations go back at once, so the next grant hands them to the next owed
  // agent. Only the cluster in its fence_now cycle can still hold any.
  always_comb begin
    released = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      released = released | (fence_now[c] ? SLOT_W'(reserved_q[c]) : '0);
    end
  end

  // alloc.fire comes late through F0, so it only picks between two finished counts
  assign reserved_granted = reserved_total_q + SLOT_W'(|grant) - released;

  // an agent still owed after its grant goes to the back, behind the others
  for (genvar a = 0; a < NUM_AGENT; a++) begin : g_owed_enter
    assign owed_enter[a] = (joined[a] && (owed_q[a] == '0)) || (grant[a] && (owed_q[a] > OWED_W'(1)));
  end

  // a fenced cluster leaves the owed order
  logic [NUM_AGENT-1:0][OWED_W-1:0] owed_kept;

  // Reservations after the grant are formed with and without a use, so the late fire only selects.
  logic [NUM_AGENT-1:0][OWED_W-1:0] reserved_kept;
  logic [NUM_AGENT-1:0][OWED_W-1:0] reserved_less;

  always_comb begin
    for (int a = 0; a < NUM_AGENT; a++) begin
      reserved_kept[a] = reserved_q[a] + OWED_W'(grant[a]);
      reserved_less[a] = reserved_kept[a] - 1'b1;
    end
  end

  always_comb begin
    for (int a = 0; a < NUM_AGENT; a++) begin
      owed_next[a] = owed_q[a] + OWED_W'(joined[a]) - OWED_W'(grant[a]);
      owed_kept[a] = fenced_agent[a] ? '0 : owed_next[a];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q           <= '0;
      owed_none_q      <= 1'b1;
      reserved_q       <= '0;
      reserved_total_q <= '0;
      head_owed_q      <= '0;
    end else begin
      owed_q      <= owed_kept;
      owed_none_q <= owed_kept == '0;
      for (int a = 0; a < NUM_AGENT; a++) begin
        if (fenced_agent[a]) begin
          reserved_q[a] <= '0;
        end else begin
          reserved_q[a] <= reserved_used[a] ? reserved_less[a] : reserved_kept[a];
        end
      end
      if (alloc.fire && ((offer_sel & use_reserved) != '0)) begin
        reserved_total_q <= reserved_granted - 1'b1;
      end else begin
        reserved_total_q <= reserved_granted;
      end
      for (int p = 0; p < NUM_IO_PORTS; p++) begin
        head_owed_q[p] <= !pop[NUM_CLUSTERS+p] && (head_owed_q[p] || owe_join[NUM_CLUSTERS+p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LINK CREDITS
  // ---------------------------------------------------------------------------
  // The count starts full, so the link credits go out one a cycle once initialization is done. A
  // fenced cluster gets none, and re-admission fills the count again as after reset.
  logic [NUM_CLUSTERS-1:0][CREDIT_CNT_W-1:0] credit_q;
  logic [NUM_CLUSTERS-1:0][CREDIT_CNT_W-1:0] credit_left;  // after this cycle's credit, before a pop

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cl_req_credit[c] = alloc.init_done && (credit_q[c] != '0) && !fenced[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      credit_left[c] = credit_q[c] - CREDIT_CNT_W'(cl_req_credit[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        credit_q[c] <= CREDIT_CNT_W'(REQ_CREDITS);
      end
      held_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (fenced[c]) begin
          credit_q[c] <= '0;
        end else if (readmit[c]) begin
          credit_q[c] <= CREDIT_CNT_W'(REQ_CREDITS);
        end else begin
          credit_q[c] <= pop[c] ? credit_left[c] + 1'b1 : credit_left[c];
        end
        if (fenced[c]) begin
          held_q[c] <= '0;
        end else begin
          held_q[c] <= held_q[c] + CREDIT_CNT_W'(cl_req_credit[c]) - CREDIT_CNT_W'(push[c]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RESERVATION TIMERS
  // ---------------------------------------------------------------------------
  // An unused reservation, or a grant that cannot leave because the retry path stays full, runs the
  // agent timer of its cluster. Otherwise a cluster that stops after a grant holds a tracker for good.
  logic [NUM_CLUSTERS-1:0] resv_expired;
  logic [NUM_CLUSTERS-1:0] resv_reported_q;
  logic [NUM_CLUSTERS-1:0] resv_report;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_resv_timer
    eh_agent_timer u_timer (
        .clk    (clk),
        .rst_n  (rst_n),
        .run    (!fenced[c] && ((reserved_q[c] != '0) || ((owed_q[c] != '0) && !retry.room[c]))),
        .restart(reserved_used[c]),
        .tick   (fence.tick),
        .expired(resv_expired[c])
    );
  end

  assign resv_report = resv_expired & ~resv_reported_q & ~fenced;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resv_reported_q    <= '0;
      fence.resv_timeout <= '0;
    end else begin
      resv_reported_q    <= (resv_reported_q | resv_report) & ~fenced;
      fence.resv_timeout <= MAX_CLUSTERS'(resv_report);
    end
  end

  // ---------------------------------------------------------------------------
  // I/O PORT TRACKERS
  // ---------------------------------------------------------------------------
  logic [NUM_IO_PORTS-1:0][PORT_CNT_W-1:0] port_closed;
  logic [NUM_IO_PORTS-1:0][PORT_CNT_W-1:0] port_left;  // after the closes, before an allocation

  always_comb begin
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      port_closed[p] = '0;
      for (int i = 0; i < NUM_TRK; i++) begin
        if (trk.close[i] && (trk.entry[i].agent == AGENT_W'(NUM_CLUSTERS + p))) begin
          port_closed[p] = port_closed[p] + PORT_CNT_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      port_left[p] = port_held_q[p] - port_closed[p];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_held_q <= '0;
    end else begin
      for (int p = 0; p < NUM_IO_PORTS; p++) begin
        port_held_q[p] <= taken[NUM_CLUSTERS+p] ? port_left[p] + 1'b1 : port_left[p];
      end
    end
  end

endmodule
