// One build of the request ingress with cluster, bridge and tracker stand-ins and a reference model.
module tb_req_ingress_env #(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2,
    parameter string       NAME         = "payload"
) (
    input  logic clk,
    output bit   done,
    output int   errors
);
  import eh_pkg::*;

  localparam int unsigned NUM_AGENT = NUM_CLUSTERS + NUM_IO_PORTS;
  localparam int unsigned IO_QUEUE_DEPTH = 2;
  localparam int unsigned NUM_TXN = 1 << TXN_W;
  localparam int unsigned DRAIN_TIMEOUT = 20000;
  localparam int unsigned TICK_PERIOD = 128;  // agent limit 512 cycles
  localparam int unsigned LIMIT = 4 * TICK_PERIOD;

  typedef enum int {
    PH_NORMAL,
    PH_PRESSURE,
    PH_PORT_LIMIT,
    PH_NO_ROOM,
    PH_STRAY,
    PH_DRAIN
  } phase_e;

  logic                         rst_n;
  logic      [NUM_CLUSTERS-1:0] cl_req_valid;
  req_flit_t [NUM_CLUSTERS-1:0] cl_req_flit;
  logic      [NUM_CLUSTERS-1:0] cl_req_credit;

  eh_io_if #(.NUM_IO_PORTS(NUM_IO_PORTS)) io_if ();
  eh_alloc_if alloc_if ();
  eh_trk_ctl_if trk_if ();
  eh_dnmsg_if retry_if ();
  eh_fence_if fence_if ();

  eh_req_ingress #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cl_req_valid (cl_req_valid),
      .cl_req_flit  (cl_req_flit),
      .cl_req_credit(cl_req_credit),
      .io           (io_if.ingress),
      .alloc        (alloc_if.ingress),
      .trk          (trk_if.monitor),
      .retry        (retry_if.source),
      .fence        (fence_if.unit)
  );

  // assertion failures in the bound checkers
  int unsigned cluster_queue_failures[NUM_CLUSTERS];
  int unsigned port_queue_failures[NUM_IO_PORTS];

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster_checker
    assign cluster_queue_failures[c] = u_dut.g_cluster_queue[c].u_queue.u_fifo_sva.failures;
  end

  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_port_checker
    assign port_queue_failures[p] = u_dut.g_io_queue[p].u_queue.u_fifo_sva.failures;
  end

  // requests the device holds for each cluster, head register included
  int unsigned dut_queued[NUM_CLUSTERS];

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_queued
    assign dut_queued[c] = int'(u_dut.g_cluster_queue[c].count) + int'(!u_dut.g_cluster_queue[c].empty);
  end

  function automatic int unsigned checker_failures();
    int unsigned n;
    n = u_dut.u_req_ingress_sva.failures;
    for (int c = 0; c < NUM_CLUSTERS; c++) n += cluster_queue_failures[c];
    for (int p = 0; p < NUM_IO_PORTS; p++) n += port_queue_failures[p];
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // REFERENCE MODEL
  // ---------------------------------------------------------------------------
  // Ages are kept as the cycle the head of an agent reached the front, or the cycle the agent entered
  // the owed order. Agents that tie are ordered by number.
  trk_req_t m_queue     [   NUM_AGENT] [$];
  longint   m_head_since[   NUM_AGENT];
  int       m_owed      [   NUM_AGENT];
  longint   m_owed_since[   NUM_AGENT];
  int       m_reserved  [   NUM_AGENT];
  bit       m_head_owed [   NUM_AGENT];
  int       m_credit    [NUM_CLUSTERS];
  int       m_port_held [NUM_IO_PORTS];

  // fence state, driven as the fence control would
  bit       f_fenced    [NUM_CLUSTERS];
  bit       f_now       [NUM_CLUSTERS];
  bit       f_readmit   [NUM_CLUSTERS];
  bit       f_fence_req [NUM_CLUSTERS];  // fence from the next cycle
  bit       f_readmit_req[NUM_CLUSTERS];

  // reservation waits: first cycle of the current wait and whether it was reported
  longint   w_since     [NUM_CLUSTERS];
  bit       w_told      [NUM_CLUSTERS];

  // expected outputs of this cycle
  int       x_offer;
  int       x_retry;
  int       x_grant;
  bit       x_join      [   NUM_AGENT];
  bit       x_use_res;

  function automatic void m_reset();
    for (int a = 0; a < NUM_AGENT; a++) begin
      m_queue[a].delete();
      m_head_since[a] = 0;
      m_owed[a]       = 0;
      m_owed_since[a] = 0;
      m_reserved[a]   = 0;
      m_head_owed[a]  = 0;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      m_credit[c]      = REQ_CREDITS;
      f_fenced[c]      = 0;
      f_now[c]         = 0;
      f_readmit[c]     = 0;
      f_fence_req[c]   = 0;
      f_readmit_req[c] = 0;
      w_since[c]       = 0;
      w_told[c]        = 0;
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) m_port_held[p] = 0;
  endfunction

  function automatic bit is_io(int a);
    return a >= NUM_CLUSTERS;
  endfunction

  function automatic int reserved_sum();
    int n = 0;
    for (int a = 0; a < NUM_AGENT; a++) n += m_reserved[a];
    return n;
  endfunction

  function automatic bit owed_any();
    for (int a = 0; a < NUM_AGENT; a++) if (m_owed[a] > 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit head_before(int a, int b);
    return (m_head_since[a] < m_head_since[b]) || (m_head_since[a] == m_head_since[b] && a < b);
  endfunction

  function automatic bit owed_before(int a, int b);
    return (m_owed_since[a] < m_owed_since[b]) || (m_owed_since[a] == m_owed_since[b] && a < b);
  endfunction

  // decisions of the cycle from the model state and this cycle's inputs
  function automatic void m_decide(bit init_done, int slots, logic [MAX_CLUSTERS-1:0] room);
    bit free_beyond;
    bit unreserved;
    x_offer   = -1;
    x_retry   = -1;
    x_grant   = -1;
    x_use_res = 0;
    for (int a = 0; a < NUM_AGENT; a++) x_join[a] = 0;
    if (!init_done) return;

    free_beyond = slots > reserved_sum();
    unreserved  = free_beyond && !owed_any();

    for (int a = 0; a < NUM_AGENT; a++) begin
      bit can_offer;
      bit res;
      if (m_queue[a].size() == 0) continue;
      if (!is_io(a) && f_fenced[a]) continue;
      if (!is_io(a)) begin
        res       = !m_queue[a][0].allow_retry && m_reserved[a] > 0;
        can_offer = res || unreserved;
        if (!can_offer && m_queue[a][0].allow_retry && room[a]) begin
          if (x_retry < 0 || head_before(a, x_retry)) x_retry = a;
        end
      end else begin
        if (m_port_held[a-NUM_CLUSTERS] >= IO_PORT_TRK) continue;
        res       = m_reserved[a] > 0;
        can_offer = res || unreserved;
        if (!can_offer && !m_head_owed[a]) x_join[a] = 1;
      end
      if (can_offer && (x_offer < 0 || head_before(a, x_offer))) begin
        x_offer   = a;
        x_use_res = res;
      end
    end

    if (free_beyond) begin
      for (int a = 0; a < NUM_AGENT; a++) begin
        if (m_owed[a] > 0 && (is_io(a) || (room[a] && !f_fenced[a]))) begin
          if (x_grant < 0 || owed_before(a, x_grant)) x_grant = a;
        end
      end
    end
    if (x_grant >= 0 && !is_io(x_grant)) x_retry = -1;
  endfunction

  // ---------------------------------------------------------------------------
  // STAND-INS
  // ---------------------------------------------------------------------------
  phase_e phase;
  longint cycle;
  bit gen_on;
  int p_send;  // percent, a cluster with a credit sends
  int p_close;  // per mille, an open tracker closes
  int p_close_io;  // per mille, an I/O tracker closes
  int p_room;  // percent, a cluster router queue has room
  int p_ready;  // percent, F0 takes the offer
  int p_stray;  // percent, a cluster without a credit sends anyway
  int init_wait;

  // clusters
  int cl_credits[NUM_CLUSTERS];
  int cl_tokens[NUM_CLUSTERS];
  int cl_retries[NUM_CLUSTERS];
  int cl_grants[NUM_CLUSTERS];
  bit cl_busy[NUM_CLUSTERS][NUM_TXN];  // sent, not yet allocated or retried
  bit cl_is_retry[NUM_CLUSTERS][NUM_TXN];  // sent with allow_retry set
  req_flit_t cl_retried[NUM_CLUSTERS][$];
  int cl_sent[NUM_CLUSTERS];
  int cl_done[NUM_CLUSTERS];
  bit cl_hung[NUM_CLUSTERS];  // stops sending, keeps its protocol credits unused

  // bridge
  bit br_valid[NUM_IO_PORTS];
  trk_req_t br_req[NUM_IO_PORTS];
  trk_req_t br_order[NUM_IO_PORTS][$];  // accepted, waiting for a tracker

  // tracker table
  bit t_open[NUM_TRK];
  trk_req_t t_entry[NUM_TRK];
  int t_slots;
  int t_low;

  // scenario counters
  int c_alloc;
  int c_retry;
  int c_grant;
  int c_io_join;
  int c_io_reserved;
  int c_starvation;
  int c_port_limit;
  int c_no_room;
  int c_multi_owed;
  int c_offer_before_init;
  int c_resets;
  int c_resv_timeout;
  int c_healthy_timeout;
  int c_fenced_sent;
  int c_released;
  int c_readmit;
  int c_stray_before_init;
  int c_stray_full;
  int c_stray_pop;
  int c_stray_fence;
  int c_stray_readmit;

  function automatic trk_req_t flit_to_req(req_flit_t f, int c);
    trk_req_t r;
    r             = '0;
    r.op          = trk_op_e'(f.opcode);
    r.agent       = AGENT_W'(c);
    r.txn_id      = f.txn_id;
    r.addr        = f.addr;
    r.allow_retry = f.allow_retry;
    r.atomic_op   = f.atomic_op;
    r.atomic_size = f.atomic_size;
    return r;
  endfunction

  function automatic void t_update_outputs();
    int held = 0;
    t_low = -1;
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (t_open[i]) held++;
      else t_low = i;
    end
    t_slots = AGENT_TRK - held;
    if (t_slots < 0) t_slots = 0;
  endfunction

  function automatic void stand_in_reset();
    for (int i = 0; i < NUM_TRK; i++) begin
      t_open[i]  = 0;
      t_entry[i] = '0;
    end
    t_update_outputs();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cl_credits[c] = 0;
      cl_tokens[c]  = 0;
      cl_retries[c] = 0;
      cl_grants[c]  = 0;
      cl_retried[c].delete();
      cl_hung[c]    = 0;
      for (int t = 0; t < NUM_TXN; t++) begin
        cl_busy[c][t]     = 0;
        cl_is_retry[c][t] = 0;
      end
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      br_valid[p] = 0;
      br_req[p]   = '0;
      br_order[p].delete();
    end
  endfunction

  // a re-admitted cluster comes back as after its own reset
  function automatic void stand_in_readmit(int c);
    cl_credits[c] = 0;
    cl_tokens[c]  = 0;
    cl_retries[c] = 0;
    cl_grants[c]  = 0;
    cl_hung[c]    = 0;
    cl_retried[c].delete();
    for (int t = 0; t < NUM_TXN; t++) begin
      cl_busy[c][t]     = 0;
      cl_is_retry[c][t] = 0;
    end
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("%s cycle %0d: %s", NAME, cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // ONE CYCLE
  // ---------------------------------------------------------------------------
  task automatic step(bit init_done);
    logic      [MAX_CLUSTERS-1:0] room;
    bit                           f0_ready;
    bit                           fire;
    logic      [     NUM_TRK-1:0] close;
    bit                           cl_push  [NUM_CLUSTERS];
    bit                           cl_stray [NUM_CLUSTERS];  // sent without a link credit
    req_flit_t                    cl_flit  [NUM_CLUSTERS];
    bit                           io_push  [NUM_IO_PORTS];

    // INPUTS
    room = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) room[c] = $urandom_range(99) < p_room;
    f0_ready = $urandom_range(99) < p_ready;

    close = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      int pm;
      pm = (t_entry[i].agent >= AGENT_W'(NUM_CLUSTERS)) ? p_close_io : p_close;
      close[i] = t_open[i] && ($urandom_range(999) < pm);
    end

    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cl_push[c]  = 0;
      cl_stray[c] = 0;
      cl_flit[c]  = '0;
      if (p_stray > 0 && cl_credits[c] == 0 &&
          (f_now[c] || f_readmit[c] || $urandom_range(99) < p_stray)) begin
        // no credit held, so the link must discard the flit
        cl_flit[c].opcode      = req_op_e'($urandom_range(5));
        cl_flit[c].txn_id      = TXN_W'($urandom);
        cl_flit[c].addr        = $urandom;
        cl_flit[c].allow_retry = 1'($urandom);
        cl_push[c]             = 1;
        cl_stray[c]            = 1;
        if (!init_done) c_stray_before_init++;
        if (!f_fenced[c] && m_queue[c].size() == REQ_CREDITS) c_stray_full++;
        if (f_now[c]) c_stray_fence++;
        if (f_readmit[c]) c_stray_readmit++;
      end else if (f_fenced[c] && cl_credits[c] > 0 && $urandom_range(99) < 30) begin
        // a fenced cluster's flits are dropped
        cl_flit[c].opcode      = REQ_READ_SHARED;
        cl_flit[c].txn_id      = TXN_W'($urandom);
        cl_flit[c].addr        = $urandom;
        cl_flit[c].allow_retry = 1'($urandom);
        cl_push[c]             = 1;
        c_fenced_sent++;
      end else if (f_fenced[c] || cl_hung[c]) begin
      end else if (cl_credits[c] > 0 && $urandom_range(99) < p_send) begin
        if (cl_tokens[c] > 0 && cl_retried[c].size() > 0) begin
          cl_flit[c]             = cl_retried[c].pop_front();
          cl_flit[c].allow_retry = 0;
          cl_push[c]             = 1;
          cl_tokens[c]--;
        end else if (gen_on) begin
          int txn;
          txn = $urandom_range(NUM_TXN - 1);
          if (!cl_busy[c][txn] && !txn_retried(c, txn)) begin
            cl_flit[c].opcode      = req_op_e'($urandom_range(5));
            cl_flit[c].txn_id      = TXN_W'(txn);
            cl_flit[c].addr        = $urandom;
            cl_flit[c].allow_retry = 1;
            cl_flit[c].atomic_op   = atomic_op_e'($urandom_range(6));
            cl_flit[c].atomic_size = 1'($urandom);
            cl_push[c]             = 1;
          end
        end
      end
      if (cl_stray[c]) begin
      end else if (cl_push[c] && f_fenced[c]) begin
        cl_credits[c]--;
      end else if (cl_push[c]) begin
        cl_credits[c]--;
        cl_busy[c][cl_flit[c].txn_id]     = 1;
        cl_is_retry[c][cl_flit[c].txn_id] = cl_flit[c].allow_retry;
        cl_sent[c]++;
      end
    end

    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      if (!br_valid[p] && gen_on && $urandom_range(99) < 60) begin
        br_valid[p]       = 1;
        br_req[p]         = '0;
        br_req[p].op      = ($urandom_range(1) == 1) ? TOP_IO_WRITE : TOP_IO_READ;
        br_req[p].agent   = AGENT_W'(NUM_CLUSTERS + p);
        br_req[p].txn_id  = TXN_W'($urandom_range(15));
        br_req[p].addr    = {26'($urandom), 6'b0};
        br_req[p].io_full = 1'($urandom);
      end
    end

    // DRIVE
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cl_req_valid[c] = cl_push[c];
      cl_req_flit[c]  = cl_flit[c];
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      io_if.req_valid[p] = br_valid[p];
      io_if.req[p]       = br_req[p];
    end
    alloc_if.f0_ready    = f0_ready;
    alloc_if.init_done   = init_done;
    alloc_if.agent_slots = (TRK_W + 1)'(t_slots);
    alloc_if.trk         = TRK_W'(t_low < 0 ? 0 : t_low);
    retry_if.room        = room;
    trk_if.close         = close;
    for (int c = 0; c < MAX_CLUSTERS; c++) begin
      fence_if.fenced[c]    = (c < NUM_CLUSTERS) ? f_fenced[c] : 1'b0;
      fence_if.fence_now[c] = (c < NUM_CLUSTERS) ? f_now[c] : 1'b0;
      fence_if.readmit[c]   = (c < NUM_CLUSTERS) ? f_readmit[c] : 1'b0;
    end
    fence_if.tick = (cycle % TICK_PERIOD) == 0;
    for (int i = 0; i < NUM_TRK; i++) trk_if.entry[i] = t_entry[i];
    #1;

    // EXPECTED OUTPUTS
    m_decide(init_done, t_slots, room);
    fire = (x_offer >= 0) && f0_ready;

    if (!init_done && (alloc_if.valid || retry_if.valid || |cl_req_credit || |io_if.req_ready)) begin
      c_offer_before_init++;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!f_fenced[c] && dut_queued[c] != m_queue[c].size())
        fail($sformatf("cluster %0d queue holds %0d requests, model %0d", c, dut_queued[c],
                       m_queue[c].size()));
      if (cl_stray[c] && ((x_offer == c && fire) || x_retry == c) &&
          !(x_grant >= 0 && !is_io(x_grant)))
        c_stray_pop++;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      bit exp_credit;
      exp_credit = init_done && m_credit[c] > 0 && !f_fenced[c];
      if (cl_req_credit[c] !== exp_credit)
        fail($sformatf("credit[%0d] %b, model %b", c, cl_req_credit[c], exp_credit));
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      bit exp_ready;
      exp_ready = init_done && m_queue[NUM_CLUSTERS+p].size() < IO_QUEUE_DEPTH;
      if (io_if.req_ready[p] !== exp_ready)
        fail($sformatf("req_ready[%0d] %b, model %b", p, io_if.req_ready[p], exp_ready));
      if (io_if.alloc_valid[p] !== (fire && x_offer == NUM_CLUSTERS + p)) begin
        fail($sformatf("alloc_valid[%0d] %b", p, io_if.alloc_valid[p]));
      end
      if (io_if.alloc_valid[p] && io_if.alloc_trk[p] !== TRK_W'(t_low))
        fail($sformatf("alloc_trk[%0d] wrong", p));
    end
    if (alloc_if.valid !== (x_offer >= 0))
      fail($sformatf("offer valid %b, model agent %0d", alloc_if.valid, x_offer));
    if (x_offer >= 0 && alloc_if.req !== m_queue[x_offer][0]) begin
      fail($sformatf("offered request of agent %0d differs from the model", x_offer));
    end
    begin
      int msg_agent;
      msg_agent = (x_grant >= 0 && !is_io(x_grant)) ? x_grant : x_retry;
      if (retry_if.valid !== (msg_agent >= 0))
        fail($sformatf("retry valid %b, model agent %0d", retry_if.valid, msg_agent));
      if (msg_agent >= 0) begin
        dn_kind_e exp_kind;
        exp_kind = (msg_agent == x_grant) ? DN_PCRD_GRANT : DN_RETRY_ACK;
        if (retry_if.cluster !== 3'(msg_agent))
          fail($sformatf("retry cluster %0d, model %0d", retry_if.cluster, msg_agent));
        if (retry_if.msg.kind !== exp_kind)
          fail($sformatf("retry kind %s, model %s", retry_if.msg.kind.name(), exp_kind.name()));
        if (exp_kind == DN_RETRY_ACK && retry_if.msg.txn_id !== m_queue[msg_agent][0].txn_id) begin
          fail("RetryAck carries the wrong transaction id");
        end
      end
    end

    // CLUSTERS SEE THE RETRY PATH
    if (retry_if.valid && room[retry_if.cluster]) begin
      int c;
      c = int'(retry_if.cluster);
      if (retry_if.msg.kind == DN_RETRY_ACK) begin
        int t;
        t = int'(retry_if.msg.txn_id);
        if (!cl_busy[c][t] || !cl_is_retry[c][t])
          fail($sformatf("RetryAck to cluster %0d for txn %0d not sent retryable", c, t));
        cl_busy[c][t] = 0;
        cl_retried[c].push_back(req_to_flit(m_queue[c][0]));
        cl_retries[c]++;
      end else begin
        cl_grants[c]++;
        if (cl_grants[c] > cl_retries[c])
          fail($sformatf("PCrdGrant to cluster %0d ahead of its RetryAck", c));
        cl_tokens[c]++;
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) if (cl_req_credit[c]) cl_credits[c]++;

    // SCENARIO COUNTS
    if (x_retry >= 0 && !(x_grant >= 0 && !is_io(x_grant))) begin
      c_retry++;
      if (m_reserved[x_retry] > 0) c_starvation++;
    end
    if (x_grant >= 0) c_grant++;
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      int a = NUM_CLUSTERS + p;
      if (x_join[a]) c_io_join++;
      if (init_done && m_queue[a].size() > 0 && m_port_held[p] >= IO_PORT_TRK) c_port_limit++;
    end
    if (fire && x_use_res && is_io(x_offer)) c_io_reserved++;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (init_done && m_queue[c].size() > 0 && m_queue[c][0].allow_retry && !room[c] && x_offer != c)
        c_no_room++;
    end
    for (int a = 0; a < NUM_AGENT; a++) if (m_owed[a] > 1) c_multi_owed++;

    // RESERVATION TIMEOUTS
    // A report needs a wait of at least the limit, and a wait of 1.25 times the limit and a few cycles
    // must have been reported. The stand-in fence control then fences the cluster.
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (fence_if.resv_timeout[c]) begin
        if (f_fenced[c] || w_told[c]) fail($sformatf("second or fenced reservation timeout of %0d", c));
        else if (cycle - w_since[c] < LIMIT)
          fail($sformatf("cluster %0d reservation timeout after %0d cycles", c, cycle - w_since[c]));
        w_told[c] = 1;
        if (cl_hung[c]) c_resv_timeout++;
        else c_healthy_timeout++;
        f_fence_req[c] = 1;
      end else if (!f_fenced[c] && !w_told[c] && (m_reserved[c] > 0 || (m_owed[c] > 0 && !room[c])) &&
                   cycle - w_since[c] > LIMIT + LIMIT / 4 + 4) begin
        fail($sformatf("cluster %0d waited %0d cycles without a timeout", c, cycle - w_since[c]));
        w_told[c] = 1;
      end
    end
    for (int a = NUM_CLUSTERS; a < MAX_CLUSTERS; a++) begin
      if (fence_if.resv_timeout[a]) fail("reservation timeout of a cluster that does not exist");
    end

    // MODEL UPDATE
    begin
      bit popped [NUM_AGENT];
      bit entered[NUM_AGENT];
      for (int a = 0; a < NUM_AGENT; a++) begin
        popped[a]  = 0;
        entered[a] = 0;
      end

      if (fire) begin
        int a = x_offer;
        trk_req_t r;
        r = m_queue[a][0];
        popped[a] = 1;
        c_alloc++;
        if (x_use_res) m_reserved[a]--;
        if (is_io(a)) begin
          m_port_held[a-NUM_CLUSTERS]++;
          m_head_owed[a] = 0;
          if (br_order[a-NUM_CLUSTERS].size() == 0 || br_order[a-NUM_CLUSTERS][0] !== r) begin
            fail($sformatf("port %0d allocated out of request order", a - NUM_CLUSTERS));
          end
          if (br_order[a-NUM_CLUSTERS].size() > 0) void'(br_order[a-NUM_CLUSTERS].pop_front());
        end else begin
          if (!cl_busy[a][r.txn_id])
            fail($sformatf("cluster %0d txn %0d allocated twice", a, r.txn_id));
          cl_busy[a][r.txn_id] = 0;
          cl_done[a]++;
        end
        t_open[t_low]  = 1;
        t_entry[t_low] = r;
      end

      if (x_grant >= 0) begin
        if (m_owed[x_grant] > 1) entered[x_grant] = 1;
        m_owed[x_grant]--;
        m_reserved[x_grant]++;
      end
      if (x_retry >= 0) begin
        if (m_owed[x_retry] == 0) entered[x_retry] = 1;
        m_owed[x_retry]++;
        popped[x_retry] = 1;
      end
      for (int a = NUM_CLUSTERS; a < NUM_AGENT; a++) begin
        if (x_join[a]) begin
          if (m_owed[a] == 0) entered[a] = 1;
          m_owed[a]++;
          m_head_owed[a] = 1;
        end
      end
      for (int a = 0; a < NUM_AGENT; a++) if (entered[a]) m_owed_since[a] = cycle;

      // tracker closes
      for (int i = 0; i < NUM_TRK; i++) begin
        if (close[i]) begin
          if (t_entry[i].agent >= AGENT_W'(NUM_CLUSTERS))
            m_port_held[int'(t_entry[i].agent)-NUM_CLUSTERS]--;
          t_open[i] = 0;
        end
      end
      t_update_outputs();

      // queues
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (popped[c]) begin
          void'(m_queue[c].pop_front());
          m_credit[c]++;
          if (m_queue[c].size() > 0) m_head_since[c] = cycle + 1;
        end
        if (cl_req_credit[c]) m_credit[c]--;
        if (cl_push[c] && !cl_stray[c] && !f_fenced[c]) begin
          if (m_queue[c].size() == 0) m_head_since[c] = cycle + 1;
          m_queue[c].push_back(flit_to_req(cl_flit[c], c));
          if (m_queue[c].size() > REQ_CREDITS) fail($sformatf("cluster %0d queue overflow", c));
        end
      end
      // reservation waits, then the fence events of the next cycle
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        bit waits;
        bit used;
        used  = fire && x_use_res && x_offer == c;
        waits = !f_fenced[c] && (m_reserved[c] > 0 || (m_owed[c] > 0 && !room[c]));
        if (!waits || used) w_since[c] = cycle + 1;
        if (f_fenced[c]) w_told[c] = 0;
        if (f_fenced[c]) begin
          if (f_now[c] && m_reserved[c] > 0) c_released++;
          m_queue[c].delete();
          m_credit[c]   = 0;
          m_owed[c]     = 0;
          m_reserved[c] = 0;
        end
        if (f_readmit[c]) m_credit[c] = REQ_CREDITS;
        f_now[c]     = 0;
        f_readmit[c] = 0;
        if (f_fence_req[c] && !f_fenced[c]) begin
          f_fenced[c] = 1;
          f_now[c]    = 1;
        end
        f_fence_req[c] = 0;
        if (f_readmit_req[c] && f_fenced[c]) begin
          f_fenced[c]  = 0;
          f_readmit[c] = 1;
          c_readmit++;
          stand_in_readmit(c);
        end
        f_readmit_req[c] = 0;
      end

      for (int p = 0; p < NUM_IO_PORTS; p++) begin
        int a = NUM_CLUSTERS + p;
        io_push[p] = br_valid[p] && io_if.req_ready[p];
        if (popped[a]) begin
          void'(m_queue[a].pop_front());
          if (m_queue[a].size() > 0) m_head_since[a] = cycle + 1;
        end
        if (io_push[p]) begin
          trk_req_t r;
          r       = br_req[p];
          r.agent = AGENT_W'(a);
          if (m_queue[a].size() == 0) m_head_since[a] = cycle + 1;
          m_queue[a].push_back(r);
          br_order[p].push_back(r);
          br_valid[p] = 0;
        end
      end
    end
  endtask

  function automatic bit txn_retried(int c, int txn);
    for (int k = 0; k < cl_retried[c].size(); k++)
    if (cl_retried[c][k].txn_id == TXN_W'(txn)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic req_flit_t req_to_flit(trk_req_t r);
    req_flit_t f;
    f.opcode      = req_op_e'(r.op[2:0]);
    f.txn_id      = r.txn_id;
    f.addr        = r.addr;
    f.allow_retry = r.allow_retry;
    f.atomic_op   = r.atomic_op;
    f.atomic_size = r.atomic_size;
    return f;
  endfunction

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic run_cycles(int n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      rst_n = 1;
      step(init_wait == 0);
      if (init_wait > 0) init_wait--;
    end
  endtask

  task automatic apply_reset(int n);
    repeat (n) begin
      @(negedge clk);
      cycle++;
      rst_n              = 0;
      cl_req_valid       = '0;
      io_if.req_valid    = '0;
      alloc_if.init_done = 0;
      trk_if.close       = '0;
    end
    m_reset();
    stand_in_reset();
    init_wait = $urandom_range(40, 5);

    // every bridge port has a request up from the first cycle out of reset
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      br_valid[p]      = 1;
      br_req[p]        = '0;
      br_req[p].op     = TOP_IO_READ;
      br_req[p].agent  = AGENT_W'(NUM_CLUSTERS + p);
      br_req[p].txn_id = TXN_W'(p);
      br_req[p].addr   = {26'($urandom), 6'b0};
    end
  endtask

  task automatic set_phase(phase_e p);
    phase      = p;
    gen_on     = (p != PH_DRAIN);
    p_send     = 70;
    p_close    = 60;
    p_close_io = 60;
    p_room     = 90;
    p_ready    = 85;
    p_stray    = 0;
    case (p)
      PH_PRESSURE: begin
        p_close    = 8;
        p_close_io = 8;
      end
      PH_PORT_LIMIT: begin
        p_close    = 80;
        p_close_io = 2;
      end
      PH_NO_ROOM: begin
        p_close = 10;
        p_room  = 30;
      end
      PH_STRAY: begin
        p_close = 20;
        p_stray = 40;
      end
      PH_DRAIN: begin
        p_close    = 80;
        p_close_io = 80;
      end
      default: ;
    endcase
  endtask

  function automatic bit all_done();
    for (int a = 0; a < NUM_AGENT; a++) begin
      if (m_queue[a].size() > 0 || m_owed[a] > 0 || m_reserved[a] > 0) return 1'b0;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (cl_retried[c].size() > 0 || cl_credits[c] != REQ_CREDITS) return 1'b0;
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) if (br_valid[p]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic drain();
    int n = 0;
    set_phase(PH_DRAIN);
    while (!all_done() && n < DRAIN_TIMEOUT) begin
      run_cycles(1);
      n++;
    end
    if (!all_done()) fail("requests, owed credits or link credits left after the drain");
  endtask

  task automatic fence_scenario();
    int hung = 1;
    int other = NUM_CLUSTERS - 1;
    int n = 0;
    set_phase(PH_PRESSURE);
    run_cycles(300);
    cl_hung[hung] = 1;
    while (!f_fenced[hung] && n < 20 * LIMIT) begin
      run_cycles(1);
      n++;
    end
    if (!f_fenced[hung]) fail("the hung cluster was never fenced");
    n = 0;
    while (m_queue[other].size() < 2 && n < 2000) begin
      run_cycles(1);
      n++;
    end
    f_fence_req[other] = 1;
    run_cycles(400);
    set_phase(PH_NORMAL);
    f_readmit_req[hung] = 1;
    run_cycles(3);
    f_readmit_req[other] = 1;
    run_cycles(1500);
  endtask

  // Cluster 0 is fenced with four requests queued and no credit left, while F0 takes nothing, and it
  // sends a flit in the cycle of its fence and again in the cycle of its re-admission.
  task automatic stray_fence_scenario();
    int n = 0;
    set_phase(PH_NORMAL);
    run_cycles(300);
    p_stray = 20;
    p_ready = 0;
    while (!(m_queue[0].size() == REQ_CREDITS && cl_credits[0] == 0) && n < 200) begin
      run_cycles(1);
      n++;
    end
    f_fence_req[0] = 1;
    run_cycles(1);
    p_ready = 85;
    run_cycles(100);
    f_readmit_req[0] = 1;
    run_cycles(300);
  endtask

  task automatic require(int count, string what);
    if (count == 0) fail($sformatf("scenario never reached: %s", what));
  endtask

  initial begin
    done                 = 0;
    errors               = 0;
    cycle                = 0;
    rst_n                = 0;
    cl_req_valid         = '0;
    cl_req_flit          = '0;
    io_if.req_valid      = '0;
    io_if.req            = '0;
    alloc_if.f0_ready    = 0;
    alloc_if.init_done   = 0;
    alloc_if.trk         = '0;
    alloc_if.agent_slots = '0;
    retry_if.room        = '0;
    trk_if.close         = '0;
    trk_if.entry         = '0;
    fence_if.fenced      = '0;
    fence_if.fence_now   = '0;
    fence_if.readmit     = '0;
    fence_if.tick        = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cl_sent[c] = 0;
      cl_done[c] = 0;
    end
    set_phase(PH_NORMAL);
    apply_reset(3);

    run_cycles(2000);
    set_phase(PH_PRESSURE);
    run_cycles(3000);
    set_phase(PH_PORT_LIMIT);
    run_cycles(2000);
    set_phase(PH_NO_ROOM);
    run_cycles(2000);
    set_phase(PH_STRAY);
    run_cycles(3000);
    stray_fence_scenario();

    // FENCING
    // Cluster 1 stops after its retries and is fenced by its reservation timer. The last cluster is
    // fenced by hand while its requests queue, and both are re-admitted into running traffic.
    fence_scenario();

    // reset in mid-traffic, with requests waiting at once
    set_phase(PH_PRESSURE);
    run_cycles(500);
    apply_reset(2);
    c_resets++;
    p_stray = 30;
    run_cycles(1500);
    set_phase(PH_NORMAL);
    run_cycles(1500);
    drain();

    require(c_alloc, "allocation");
    require(c_retry, "RetryAck");
    require(c_grant, "PCrdGrant");
    require(c_io_join, "I/O head joins the owed order");
    require(c_io_reserved, "I/O head uses its reservation");
    require(c_starvation, "new request retried while its cluster holds a reservation");
    require(c_port_limit, "I/O port at its tracker limit");
    require(c_no_room, "retry held for router room");
    require(c_multi_owed, "agent owed several credits");
    require(c_resets, "reset in mid-traffic");
    require(c_resv_timeout, "hung cluster fenced by its reservation timer");
    require(c_released, "reservation released by a fence");
    require(c_fenced_sent, "flits of a fenced cluster dropped");
    require(c_readmit, "re-admission");
    require(c_stray_before_init, "flit without a credit before initialization");
    require(c_stray_full, "fifth flit with four requests outstanding");
    require(c_stray_pop, "flit without a credit in the cycle an entry frees");
    require(c_stray_fence, "flit without a credit in the cycle of a fence");
    require(c_stray_readmit, "flit without a credit in the cycle of a re-admission");
    if (c_healthy_timeout > 0) fail($sformatf("%0d healthy clusters timed out", c_healthy_timeout));
    if (c_offer_before_init > 0) fail("offer, retry, credit or ready before initialization");
    if (checker_failures() != 0)
      fail($sformatf("%0d assertion failures in the bound checkers", checker_failures()));

    $display(
        "tb_req_ingress %s: %0d cycles, %0d allocations, %0d retries, %0d grants, %0d I/O reservations",
        NAME, cycle, c_alloc, c_retry, c_grant, c_io_reserved);
    // the other build may still run, so this one waits in reset with its inputs idle
    apply_reset(1);
    done = 1;
  end

endmodule
