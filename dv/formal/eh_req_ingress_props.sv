// Formal harness of the request ingress with two clusters, one I/O port and a model of the trackers.
module eh_req_ingress_props
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 2,
    parameter int unsigned NUM_IO_PORTS = 1,
    parameter bit          INVARIANTS   = 1'b1  // invariants that make the induction close
) (
    input logic                         clk,
    input logic                         init_rise,
    input logic      [NUM_CLUSTERS-1:0] send,
    input logic      [NUM_CLUSTERS-1:0] stray,  // a flit sent without a link credit
    input req_flit_t [NUM_CLUSTERS-1:0] flit,
    input logic      [NUM_IO_PORTS-1:0] io_send,
    input trk_req_t  [NUM_IO_PORTS-1:0] io_flit,
    input logic                         f0_free,
    input logic      [       TRK_W-1:0] trk_pick,
    input logic                         cluster_close,
    input logic                         io_close,
    input logic      [MAX_CLUSTERS-1:0] room
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned OWED_W = TXN_W + 1;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // ---------------------------------------------------------------------------
  // DEVICE
  // ---------------------------------------------------------------------------
  logic      [NUM_CLUSTERS-1:0] cl_req_valid;
  req_flit_t [NUM_CLUSTERS-1:0] cl_req_flit;
  logic      [NUM_CLUSTERS-1:0] cl_req_credit;

  eh_io_if #(.NUM_IO_PORTS(NUM_IO_PORTS)) io ();
  eh_alloc_if alloc ();
  eh_trk_ctl_if trk ();
  eh_dnmsg_if retry ();
  eh_fence_if fence ();

  // no cluster is fenced in these proofs, and no reservation runs out
  assign fence.tick      = 1'b0;
  assign fence.fenced    = '0;
  assign fence.fence_now = '0;
  assign fence.readmit   = '0;

  eh_req_ingress #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cl_req_valid (cl_req_valid),
      .cl_req_flit  (cl_req_flit),
      .cl_req_credit(cl_req_credit),
      .io           (io.ingress),
      .alloc        (alloc.ingress),
      .trk          (trk.monitor),
      .retry        (retry.source),
      .fence        (fence.unit)
  );

  // ---------------------------------------------------------------------------
  // TRACKERS AND FILTER
  // ---------------------------------------------------------------------------
  // Agent slots fall on each allocation and rise on closes. Port trackers close through entry 0. The
  // slots start at a free value up to AGENT_TRK, as if cluster trackers were still held, so that
  // retries and grants are reached within a few cycles of reset.
  logic               init_done_q;
  logic [    TRK_W:0] slots_start;
  logic [    TRK_W:0] slots_q;
  logic [COUNT_W-1:0] io_held_q;
  logic               io_closing;
  logic               cluster_closing;

  assign io_closing = io_close && io_held_q != '0;
  assign cluster_closing = cluster_close && !io_closing &&
                           int'(slots_q) + int'(io_held_q) < AGENT_TRK;

  always_comb begin
    alloc.init_done    = init_done_q;
    alloc.f0_ready     = f0_free;
    alloc.agent_slots  = slots_q;
    alloc.trk          = trk_pick;
    trk.close          = '0;
    trk.close[0]       = io_closing;
    trk.entry          = '0;
    trk.entry[0].agent = AGENT_W'(NUM_CLUSTERS);
    retry.room         = room;
    retry.sent         = '0;
    io.req_valid       = io_send;
    io.req             = io_flit;
  end

  always_ff @(posedge clk) begin
    slots_start <= slots_start;
    if (!rst_n) begin
      init_done_q <= 1'b0;
      slots_q <= (slots_start > (TRK_W + 1)'(AGENT_TRK)) ? (TRK_W + 1)'(AGENT_TRK) : slots_start;
      io_held_q <= '0;
    end else begin
      init_done_q <= init_done_q || init_rise;
      slots_q <= slots_q - (TRK_W + 1)'(alloc.fire) + (TRK_W + 1)'(io_closing || cluster_closing);
      io_held_q <= io_held_q + COUNT_W'(io.alloc_valid[0]) - COUNT_W'(io_closing);
    end
  end

  // ---------------------------------------------------------------------------
  // CLUSTERS
  // ---------------------------------------------------------------------------
  // A cluster sends with a link credit, never reuses a transaction id still queued, and sends
  // allow_retry = 0 only with a protocol credit. A stray flit sent without a link credit must be
  // discarded, so it changes none of the cluster's counts.
  logic [NUM_CLUSTERS-1:0][COUNT_W-1:0] held_q;  // link credits held by the cluster
  logic [NUM_CLUSTERS-1:0][OWED_W-1:0] pcrd_q;  // protocol credits held by the cluster
  logic [NUM_CLUSTERS-1:0][OWED_W-1:0] unanswered_q;  // RetryAcks not yet granted
  logic [NUM_CLUSTERS-1:0][OWED_W-1:0] reserved_q;  // grants not yet used by a re-send
  logic [NUM_CLUSTERS-1:0][REQ_CREDITS-1:0][TXN_W:0] queue_q;  // allow_retry and txn_id in order
  logic [NUM_CLUSTERS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_CLUSTERS-1:0] txn_clash;
  logic [NUM_CLUSTERS-1:0] credited;
  logic [NUM_CLUSTERS-1:0] discarded;
  logic [NUM_CLUSTERS-1:0] allocated;
  logic [NUM_CLUSTERS-1:0] retried;
  logic [NUM_CLUSTERS-1:0] granted;
  logic [NUM_CLUSTERS-1:0] answered;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      txn_clash[c] = 1'b0;
      for (int k = 0; k < REQ_CREDITS; k++) begin
        if (COUNT_W'(k) < count_q[c] && queue_q[c][k][TXN_W-1:0] == flit[c].txn_id) begin
          txn_clash[c] = 1'b1;
        end
      end
      credited[c] = send[c] && held_q[c] != '0 && !txn_clash[c] &&
                    (flit[c].allow_retry || pcrd_q[c] != '0);
      discarded[c] = stray[c] && held_q[c] == '0;
      cl_req_valid[c] = credited[c] || discarded[c];
      cl_req_flit[c] = flit[c];
      allocated[c] = alloc.fire && alloc.req.agent == AGENT_W'(c);
      retried[c] = retry.valid && retry.cluster == 3'(c) && retry.msg.kind == DN_RETRY_ACK;
      granted[c] = retry.valid && retry.cluster == 3'(c) && retry.msg.kind == DN_PCRD_GRANT;
      answered[c] = allocated[c] || retried[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q       <= '0;
      pcrd_q       <= '0;
      unanswered_q <= '0;
      reserved_q   <= '0;
      count_q      <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        held_q[c] <= held_q[c] + COUNT_W'(cl_req_credit[c]) - COUNT_W'(credited[c]);
        pcrd_q[c]       <= pcrd_q[c] + OWED_W'(granted[c]) -
                           OWED_W'(credited[c] && !cl_req_flit[c].allow_retry);
        unanswered_q[c] <= unanswered_q[c] + OWED_W'(retried[c]) - OWED_W'(granted[c]);
        reserved_q[c]   <= reserved_q[c] + OWED_W'(granted[c]) -
                           OWED_W'(allocated[c] && !alloc.req.allow_retry);
        count_q[c] <= count_q[c] + COUNT_W'(credited[c]) - COUNT_W'(answered[c]);
        if (answered[c]) begin
          for (int k = 0; k < REQ_CREDITS - 1; k++) begin
            queue_q[c][k] <= queue_q[c][k+1];
          end
        end
        if (credited[c]) begin
          queue_q[c][count_q[c]-COUNT_W'(answered[c])] <= {
            cl_req_flit[c].allow_retry, cl_req_flit[c].txn_id
          };
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INDUCTION INVARIANTS
  // ---------------------------------------------------------------------------
  // both age orders stay transitive, so a pick always exists
  localparam int unsigned NUM_AGENT = NUM_CLUSTERS + NUM_IO_PORTS;

  function automatic logic transitive(input logic [NUM_AGENT-1:0][NUM_AGENT-1:0] older);
    for (int i = 0; i < NUM_AGENT; i++) begin
      for (int j = 0; j < NUM_AGENT; j++) begin
        for (int k = 0; k < NUM_AGENT; k++) begin
          if (older[i][j] && older[j][k] && !older[i][k]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  int unsigned reserved_sum;

  always_comb begin
    reserved_sum = 0;
    for (int a = 0; a < NUM_AGENT; a++) begin
      reserved_sum += int'(u_dut.reserved_q[a]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && INVARIANTS) begin
      slots_model : assert (int'(slots_q) + int'(io_held_q) <= AGENT_TRK);
      port_model : assert (u_dut.port_held_q[0] == io_held_q && io_held_q <= COUNT_W'(IO_PORT_TRK));
      reserved_total : assert (int'(u_dut.reserved_total_q) == reserved_sum);
      reservations_covered : assert (u_dut.reserved_total_q <= alloc.agent_slots);
      owed_none : assert (u_dut.owed_none_q == (u_dut.owed_q == '0));
      head_order : assert (transitive(u_dut.head_older));
      owed_order : assert (transitive(u_dut.owed_older));
    end
  end

  // queued port requests carry their own agent number
  logic port_queue_match;

  always_comb begin
    trk_req_t head;
    trk_req_t stored;
    head   = u_dut.g_io_queue[0].u_queue.rdata;
    stored = u_dut.g_io_queue[0].u_queue.mem[0];
    port_queue_match = u_dut.g_io_queue[0].u_queue.count <= 2'd1 &&
        !(u_dut.g_io_queue[0].u_queue.empty && u_dut.g_io_queue[0].u_queue.count != '0) &&
        u_dut.g_io_queue[0].u_queue.wr_ptr == '0 && u_dut.g_io_queue[0].u_queue.rd_ptr == '0;
    if (!u_dut.g_io_queue[0].u_queue.empty && head.agent != AGENT_W'(NUM_CLUSTERS)) begin
      port_queue_match = 1'b0;
    end
    if (u_dut.g_io_queue[0].u_queue.count != '0 && stored.agent != AGENT_W'(NUM_CLUSTERS)) begin
      port_queue_match = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && INVARIANTS) begin
      port_queue_model : assert (port_queue_match);
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    // queue contents and counters of the device against the cluster's view, for the induction
    localparam int unsigned STORE = REQ_CREDITS - 1;  // storage behind the head register

    logic queue_match;
    logic [OWED_W-1:0] resends;  // queued requests with allow_retry = 0
    logic [COUNT_W-1:0] queued;  // head register and storage

    function automatic logic [1:0] slot(input logic [1:0] base, input int k);
      return 2'((int'(base) + k) % STORE);
    endfunction

    assign queued = COUNT_W'(u_dut.g_cluster_queue[c].u_queue.count) +
                    COUNT_W'(!u_dut.g_cluster_queue[c].u_queue.empty);

    always_comb begin
      trk_req_t entry;
      resends = '0;
      for (int k = 0; k < REQ_CREDITS; k++) begin
        if (COUNT_W'(k) < count_q[c] && !queue_q[c][k][TXN_W]) begin
          resends = resends + 1'b1;
        end
      end
      queue_match = count_q[c] <= COUNT_W'(REQ_CREDITS) && queued == count_q[c] &&
          !(u_dut.g_cluster_queue[c].u_queue.empty && u_dut.g_cluster_queue[c].u_queue.count != '0) &&
          u_dut.g_cluster_queue[c].u_queue.rd_ptr < 2'(STORE) &&
          u_dut.g_cluster_queue[c].u_queue.wr_ptr ==
          slot(u_dut.g_cluster_queue[c].u_queue.rd_ptr, int'(u_dut.g_cluster_queue[c].u_queue.count));
      for (int k = 0; k < REQ_CREDITS; k++) begin
        entry = (k == 0) ? u_dut.g_cluster_queue[c].u_queue.rdata :
            u_dut.g_cluster_queue[c].u_queue.mem[slot(u_dut.g_cluster_queue[c].u_queue.rd_ptr, k - 1)];
        if (COUNT_W'(k) < count_q[c] &&
            ({entry.allow_retry, entry.txn_id} != queue_q[c][k] || entry.agent != AGENT_W'(c))) begin
          queue_match = 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (rst_n && INVARIANTS) begin
        queue_model : assert (queue_match);
        credit_model :
        assert (int'(u_dut.credit_q[c]) + int'(held_q[c]) + int'(count_q[c]) == REQ_CREDITS);
        held_model : assert (int'(u_dut.held_q[c]) == int'(held_q[c]));
        owed_model : assert (u_dut.owed_q[c] == unanswered_q[c]);
        resend_model : assert (int'(reserved_q[c]) == int'(pcrd_q[c]) + int'(resends));
      end
    end

    // PROPERTIES
    always_ff @(posedge clk) begin
      if (rst_n) begin
        // link credits, so the cluster never holds more than REQ_CREDITS
        credit_for_freed :
        assert (!cl_req_credit[c] || held_q[c] + count_q[c] < COUNT_W'(REQ_CREDITS));

        // a flit without a link credit is discarded at the link
        discard_without_credit : assert (!discarded[c] || !u_dut.push[c]);

        // every popped head answered exactly once, in queue order
        one_answer : assert (!(allocated[c] && retried[c]));
        alloc_is_head :
        assert (!allocated[c] || (count_q[c] != '0 &&
                                queue_q[c][0] == {alloc.req.allow_retry, alloc.req.txn_id}));
        retry_is_head :
        assert (!retried[c] || (count_q[c] != '0 && queue_q[c][0][TXN_W] &&
                                queue_q[c][0][TXN_W-1:0] == retry.msg.txn_id));

        // grant after its RetryAck
        grant_after_retry : assert (!granted[c] || unanswered_q[c] != '0);

        // reservations taken by re-sends only
        reservation_count : assert (u_dut.reserved_q[c] == reserved_q[c]);
        reservation_user : assert (!(u_dut.reserved_used[c] && alloc.req.allow_retry));
      end
    end
  end

endmodule
