// Testbench of the protocol engine and snoop unit with behavioral clusters, memory, router and bridge.
module tb_pe_flow;
  import eh_pkg::*;
  import eh_pe_pkg::*;

  localparam int unsigned NUM_CLUSTERS = 8;
  localparam int unsigned NUM_IO_PORTS = 2;
  localparam int unsigned MEM_LATENCY = 12;
  localparam int unsigned SENT_DELAY = 3;
  localparam int unsigned SNP_CREDITS = 6;
  localparam int unsigned VICTIM_TRK = 31;
  localparam int unsigned TIMEOUT = 3000;
  localparam int unsigned LOAD_READS = 24;
  localparam int unsigned RACE_ROUNDS = 8;
  localparam int unsigned RACE_FIRST_TRK = 21;
  localparam int unsigned RACE_LAST_TRK = 30;
  localparam int unsigned LATE_DATA = 30;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------
  // UNITS
  // ---------------------------------------------------------------------------
  eh_alloc_if alloc_if ();
  eh_f2_if f2_if ();
  eh_trk_ctl_if trk_if ();
  eh_snp_if snp_if ();
  eh_snp_if snp_unit_if ();
  eh_upev_if up_snp_if ();
  eh_upev_if up_if ();
  eh_dnmsg_if dn_if ();
  eh_memreq_if mem_if ();
  eh_io_if #(.NUM_IO_PORTS(NUM_IO_PORTS)) io_if ();
  eh_fence_if fence_if ();
  eh_walk_if walk_if ();
  eh_err_if err_if ();

  // the snoop unit here sees no fenced cluster, the testbench answers for fenced ones
  eh_fence_if snp_fence_if ();

  assign snp_fence_if.limit     = TIMEOUT_W'(1024);
  assign snp_fence_if.tick      = 1'b0;
  assign snp_fence_if.fenced    = '0;
  assign snp_fence_if.fence_now = '0;
  assign snp_fence_if.readmit   = '0;
  eh_atomic_if atomic_if ();

  logic [NUM_CLUSTERS-1:0] cl_snp_valid;
  snp_flit_t [NUM_CLUSTERS-1:0] cl_snp_flit;
  logic [NUM_CLUSTERS-1:0] cl_snp_credit;

  eh_protocol_engine #(
      .NUM_CLUSTERS(NUM_CLUSTERS),
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) u_protocol_engine (
      .clk  (clk),
      .rst_n(rst_n),
      .alloc(alloc_if.monitor),
      .f2   (f2_if.engine),
      .trk  (trk_if.engine),
      .snp  (snp_if.engine),
      .up   (up_if.sink),
      .dn   (dn_if.source),
      .mem  (mem_if.engine),
      .io   (io_if.engine),
      .fence (fence_if.engine),
      .walk  (walk_if.monitor),
      .err   (err_if.engine),
      .atomic(atomic_if.engine)
  );

  eh_snoop_unit #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_snoop_unit (
      .clk          (clk),
      .rst_n        (rst_n),
      .snp          (snp_unit_if.snoop),
      .up           (up_snp_if.sink),
      .fence        (snp_fence_if.snoop),
      .cl_snp_valid (cl_snp_valid),
      .cl_snp_flit  (cl_snp_flit),
      .cl_snp_credit(cl_snp_credit)
  );

  logic [NUM_CLUSTERS-1:0] fenced_tb;

  // The snoop unit sees the answers given for a fenced cluster, as the fenced snoop unit collects them,
  // while the engine only sees the proxy pulse.
  logic [NUM_TRK-1:0] snp_proxy;
  logic [NUM_TRK-1:0] proxy_next;  // the proxy pulse follows the answer by a cycle, as the pending bit falls

  assign snp_unit_if.valid     = snp_if.valid;
  assign snp_unit_if.trk       = snp_if.trk;
  assign snp_unit_if.opcode    = snp_if.opcode;
  assign snp_unit_if.targets   = snp_if.targets;
  assign snp_unit_if.line      = snp_if.line;
  assign snp_unit_if.req_agent = snp_if.req_agent;
  assign snp_unit_if.req_txn   = snp_if.req_txn;
  assign snp_if.room           = snp_unit_if.room;
  assign snp_if.pending        = snp_unit_if.pending;
  assign snp_if.proxy          = snp_proxy;

  int unsigned passed;
  int unsigned failed;
  string       test;

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", test, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // CLUSTER CACHES
  // ---------------------------------------------------------------------------
  cache_state_e cache[int unsigned];  // key: line * 8 + cluster

  function automatic int unsigned key(input logic [LINE_ADDR_W-1:0] line, input int unsigned c);
    return int'(line) * 8 + c;
  endfunction

  function automatic cache_state_e state_of(input logic [LINE_ADDR_W-1:0] line,
                                            input int unsigned c);
    return cache.exists(key(line, c)) ? cache[key(line, c)] : CST_I;
  endfunction

  // ---------------------------------------------------------------------------
  // UPSTREAM CHANNELS, DRIVEN AS THE ROUTER WOULD
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [2:0]   cluster;
    rsp_up_flit_t flit;
  } rsp_item_t;

  typedef struct packed {
    logic [2:0]  cluster;
    dat_up_hdr_t hdr;
  } dat_item_t;

  rsp_item_t rsp_queue[$];
  rsp_item_t proxy_queue[$];
  dat_item_t dat_queue[2] [$];

  task automatic send_rsp(input int unsigned c, input rsp_up_op_e op, input int unsigned htid,
                          input logic held, input logic dirty = 1'b0, input logic fwd = 1'b0,
                          input logic shared = 1'b0);
    rsp_item_t item;
    item.cluster     = 3'(c);
    item.flit.opcode = op;
    item.flit.htid   = TRK_W'(htid);
    item.flit.held   = held;
    item.flit.dirty  = dirty;
    item.flit.fwd    = fwd;
    item.flit.shared = shared;
    rsp_queue.push_back(item);
  endtask

  // one message is queued whole, its beats stay in order 0..3
  task automatic send_dat(input int unsigned c, input dat_up_op_e op, input int unsigned htid,
                          input int unsigned beats, input cache_state_e state = CST_I,
                          input logic dirty = 1'b0, input logic shared = 1'b0,
                          input logic still_valid = 1'b0);
    dat_item_t item;
    for (int b = 0; b < beats; b++) begin
      item.cluster         = 3'(c);
      item.hdr.opcode      = op;
      item.hdr.htid        = TRK_W'(htid);
      item.hdr.beat        = BEAT_W'(b);
      item.hdr.state       = state;
      item.hdr.dirty       = dirty;
      item.hdr.shared      = shared;
      item.hdr.still_valid = still_valid;
      item.hdr.poison      = 1'b0;
      dat_queue[htid%2].push_back(item);
    end
  endtask

  always @(negedge clk) begin
    rsp_item_t r;
    dat_item_t d;
    up_if.rsp_valid   = 1'b0;
    up_if.rsp         = '0;
    up_if.rsp_cluster = '0;
    snp_proxy         = proxy_next;
    proxy_next        = '0;
    if (rst_n && (proxy_queue.size() != 0)) begin
      r                 = proxy_queue.pop_front();
      proxy_next[r.flit.htid] = 1'b1;
      up_snp_if.rsp_valid   = 1'b1;
      up_snp_if.rsp         = r.flit;
      up_snp_if.rsp_cluster = r.cluster;
    end else begin
      if (rst_n && (rsp_queue.size() != 0) && ($urandom_range(3) != 0)) begin
        r                 = rsp_queue.pop_front();
        up_if.rsp_valid   = 1'b1;
        up_if.rsp         = r.flit;
        up_if.rsp_cluster = r.cluster;
      end
      up_snp_if.rsp_valid   = up_if.rsp_valid;
      up_snp_if.rsp         = up_if.rsp;
      up_snp_if.rsp_cluster = up_if.rsp_cluster;
    end
    for (int l = 0; l < 2; l++) begin
      up_if.dat_valid[l]   = 1'b0;
      up_if.dat_hdr[l]     = '0;
      up_if.dat_cluster[l] = '0;
      if (rst_n && (dat_queue[l].size() != 0) && ($urandom_range(3) != 0)) begin
        d                    = dat_queue[l].pop_front();
        up_if.dat_valid[l]   = 1'b1;
        up_if.dat_hdr[l]     = d.hdr;
        up_if.dat_cluster[l] = d.cluster;
        if (d.hdr.opcode == DATU_ATOMIC_DATA) begin
          trk_log[d.hdr.htid].operand_cycle = cycle;
        end
      end
      up_snp_if.dat_valid[l]   = up_if.dat_valid[l];
      up_snp_if.dat_hdr[l]     = up_if.dat_hdr[l];
      up_snp_if.dat_cluster[l] = up_if.dat_cluster[l];
    end
  end

  // ---------------------------------------------------------------------------
  // SNOOP ANSWERS
  // ---------------------------------------------------------------------------
  int unsigned credit_owed[NUM_CLUSTERS];
  int unsigned forwards;
  int unsigned snoops_seen[     NUM_TRK] [NUM_CLUSTERS];
  snp_op_e     snoop_op   [     NUM_TRK] [NUM_CLUSTERS];

  // the fenced snoop unit answers held 0 without data, as InvAck for SnpInv
  task automatic proxy_answer(input int unsigned c, input snp_flit_t s);
    rsp_item_t item;
    item.cluster     = 3'(c);
    item.flit        = '0;
    item.flit.opcode = (s.opcode == SNP_INV) ? RSPU_INV_ACK : RSPU_SNP_RESP;
    item.flit.htid   = s.htid;
    proxy_queue.push_back(item);
  endtask

  // HANG POINTS
  logic        [NUM_CLUSTERS-1:0] hang_snoop;  // snoops are never answered
  logic        [NUM_CLUSTERS-1:0] hang_ack;  // CompAck is withheld
  logic        [NUM_CLUSTERS-1:0] hang_data;  // WriteData and the atomic operand are withheld
  int unsigned                    fwd_beats_sent[NUM_CLUSTERS];  // FwdData beats sent before a hang
  snp_flit_t                      hung[$];
  int unsigned                    hung_cluster[$];

  task automatic answer_snoop(input int unsigned c, input snp_flit_t s);
    cache_state_e st;
    logic         held;
    logic         dirty;
    logic         resp_first;
    repeat ($urandom_range(1, 8)) @(posedge clk);
    st    = state_of(s.line, c);
    held  = st != CST_I;
    dirty = st == CST_UD;
    if (fenced_tb[c]) begin
      proxy_answer(c, s);
      return;
    end
    if (hang_snoop[c]) begin
      if ((s.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE}) && held) begin
        send_dat(c, DATU_FWD_DATA, int'(s.htid), fwd_beats_sent[c], CST_UC);
      end
      hung.push_back(s);
      hung_cluster.push_back(c);
      return;
    end
    case (s.opcode)
      SNP_INV: begin
        send_rsp(c, RSPU_INV_ACK, int'(s.htid), held);
        cache[key(s.line, c)] = CST_I;
      end
      SNP_UNIQUE: begin
        if (dirty) begin
          send_dat(c, DATU_SNP_RESP_DATA, int'(s.htid), BEATS, CST_I, 1'b1);
        end else begin
          send_rsp(c, RSPU_SNP_RESP, int'(s.htid), held);
        end
        cache[key(s.line, c)] = CST_I;
      end
      SNP_SHARED: begin
        if (dirty) begin
          send_dat(c, DATU_SNP_RESP_DATA, int'(s.htid), BEATS, CST_I, 1'b1, 1'b1);
        end else begin
          send_rsp(c, RSPU_SNP_RESP, int'(s.htid), held, 1'b0, 1'b0, held);
        end
        if (held) begin
          cache[key(s.line, c)] = CST_SC;
        end
      end
      SNP_FWD_SHARED, SNP_FWD_UNIQUE: begin
        if (held) begin
          // alternate the order so that both the line and the SnpResp are seen arriving last
          forwards++;
          resp_first = forwards[0];
          if (resp_first) begin
            send_rsp(c, RSPU_SNP_RESP, int'(s.htid), 1'b1, dirty, 1'b1, s.opcode == SNP_FWD_SHARED);
          end
          send_dat(c, DATU_FWD_DATA, int'(s.htid), BEATS,
                   (s.opcode == SNP_FWD_SHARED) ? CST_SC : (dirty ? CST_UD : CST_UC));
          if (!resp_first) begin
            repeat (12) @(posedge clk);
            send_rsp(c, RSPU_SNP_RESP, int'(s.htid), 1'b1, dirty, 1'b1, s.opcode == SNP_FWD_SHARED);
          end
          cache[key(s.line, c)] = (s.opcode == SNP_FWD_SHARED) ? CST_SC : CST_I;
        end else begin
          send_rsp(c, RSPU_SNP_RESP, int'(s.htid), 1'b0);
        end
      end
      default: begin
        check("known snoop", 1'b0);
      end
    endcase
    credit_owed[c]++;
  endtask

  always @(posedge clk) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (rst_n && cl_snp_valid[c]) begin
        snoops_seen[cl_snp_flit[c].htid][c]++;
        if (trk_log[cl_snp_flit[c].htid].first_snoop_cycle == 0) begin
          trk_log[cl_snp_flit[c].htid].first_snoop_cycle = cycle;
        end
        snoop_op[cl_snp_flit[c].htid][c] = cl_snp_flit[c].opcode;
        fork
          automatic int unsigned cc = c;
          automatic snp_flit_t   ss = cl_snp_flit[c];
          answer_snoop(cc, ss);
        join_none
      end
    end
  end

  // credits go back one a cycle
  always @(negedge clk) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cl_snp_credit[c] = 1'b0;
      if (rst_n && (credit_owed[c] != 0)) begin
        cl_snp_credit[c] = 1'b1;
        credit_owed[c]--;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REQUESTERS AND ROUTER
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned  grants;
    dn_kind_e     grant_kind;
    cache_state_e grant_state;
    int unsigned  grant_ack;
    int unsigned  invs;
    int unsigned  dbids;
    int unsigned  atomics;
    logic         atomic_err;
    logic [63:0]  atomic_value;
    logic         atomic_poison;
    int unsigned  atomic_ops;
    int unsigned  operand_cycle;
    int unsigned  first_snoop_cycle;
    logic         ack_sent;
    int unsigned  reads;
    int unsigned  writes;
    logic         masked;
    int unsigned  ordered;
    int unsigned  wr_resps;
    logic         rdata_seen;
    logic         closed;
    logic         still_valid;
    logic         wdata_in;
    logic [3:0]   grant_poison;
    int unsigned  poisoned_writes;
    logic [3:0]   write_poison_beats;  // beats poisoned by the last write
    int unsigned  relooks;
    int unsigned  discarded;
    int unsigned  first_write_cycle;
    int unsigned  first_read_cycle;
  } trk_log_t;

  trk_log_t    trk_log[NUM_TRK];
  logic [NUM_TRK-1:0] sent_pending;
  int unsigned sent_cycle[NUM_TRK];
  int unsigned cycle;
  logic [NUM_CLUSTERS-1:0] hold_sent;  // sent pulses wait for sent_release
  event        sent_release;
  int unsigned posted[NUM_TRK];
  int unsigned sent_pulses[NUM_TRK];

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic deliver(input int unsigned c, input dn_msg_t m);
    int unsigned t;
    t = int'(m.trk);
    repeat (SENT_DELAY) @(posedge clk);
    if (hold_sent[c]) @(sent_release);
    sent_pending[t] = 1'b1;
    sent_cycle[t]   = cycle;
    if (fenced_tb[c]) begin
      trk_log[t].discarded++;
      return;
    end
    case (m.kind)
      DN_COMP, DN_COMP_DATA: begin
        trk_log[t].grants++;
        trk_log[t].grant_kind = m.kind;
        trk_log[t].grant_state = m.state;
        trk_log[t].grant_ack = int'(m.ack_count);
        trk_log[t].grant_poison = m.poison_beats;
        cache[key(line_of(trk_if.entry[t].addr), c)] = m.state;
      end
      DN_INV_ACK: begin
        trk_log[t].invs++;
      end
      DN_DBID_RESP: begin
        trk_log[t].dbids++;
        if (hang_data[c]) begin
        end else if (trk_if.entry[t].op == TOP_WRITE_BACK) begin
          send_dat(c, DATU_WRITE_DATA, t, BEATS, CST_I, 1'b0, 1'b0, trk_log[t].still_valid);
          cache[key(line_of(trk_if.entry[t].addr), c)] = CST_I;
        end else begin
          send_dat(c, DATU_ATOMIC_DATA, t, 1);
        end
      end
      DN_ATOMIC_DATA: begin
        trk_log[t].atomics++;
        trk_log[t].atomic_err = m.err;
        trk_log[t].atomic_value = m.value;
        trk_log[t].atomic_poison = m.poison;
      end
      default: begin
        check("known downstream message", 1'b0);
      end
    endcase
    if ((trk_log[t].grants != 0) && (trk_log[t].invs == trk_log[t].grant_ack) && !trk_log[t].ack_sent &&
        !hang_ack[c] &&
        (trk_if.entry[t].op inside {TOP_READ_SHARED, TOP_READ_UNIQUE, TOP_CLEAN_UNIQUE})) begin
      trk_log[t].ack_sent = 1'b1;
      send_rsp(c, RSPU_COMP_ACK, t, 1'b0);
    end
  endtask

  always @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (rst_n && dn_if.sent[t]) sent_pulses[t]++;
    end
  end

  always @(negedge clk) begin
    dn_if.room   = ($urandom_range(4) != 0) ? '1 : 8'($urandom_range(255));
    dn_if.sent   = sent_pending;
    sent_pending = '0;
  end

  always @(posedge clk) begin
    if (rst_n && dn_if.valid && dn_if.room[dn_if.cluster]) begin
      check("message to the requester",
            AGENT_W'(dn_if.cluster) == trk_if.entry[dn_if.msg.trk].agent);
      posted[dn_if.msg.trk]++;
      fork
        automatic int unsigned cc = int'(dn_if.cluster);
        automatic dn_msg_t     mm = dn_if.msg;
        deliver(cc, mm);
      join_none
    end
  end

  // ---------------------------------------------------------------------------
  // FAR-ATOMICS UNIT, one operation taken a cycle, done a few cycles later
  // ---------------------------------------------------------------------------
  int unsigned atomic_left[NUM_TRK];

  always @(posedge clk) begin
    automatic bit taken = 1'b0;
    atomic_if.take <= '0;
    atomic_if.done <= '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      if (!rst_n) begin
        atomic_left[t] = 0;
      end else if (atomic_left[t] != 0) begin
        atomic_left[t]--;
        if (atomic_left[t] == 0) begin
          atomic_if.done[t]       <= 1'b1;
          atomic_if.old_value[t]  <= {32'h0A70_0000, 32'(t)};
          atomic_if.old_poison[t] <= 1'b0;
        end
      end else if (atomic_if.req[t] && !taken) begin
        taken = 1'b1;
        atomic_left[t] = 3 + $urandom_range(4);
        atomic_if.take[t] <= 1'b1;
        trk_log[t].atomic_ops++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MEMORY
  // ---------------------------------------------------------------------------
  logic [TRK_W-1:0] rd_done_queue[$];
  logic [TRK_W-1:0] wr_done_queue[$];

  task automatic complete_read(input int unsigned t);
    repeat (MEM_LATENCY + $urandom_range(6)) @(posedge clk);
    rd_done_queue.push_back(TRK_W'(t));
  endtask

  task automatic complete_write(input int unsigned t);
    repeat (8 + $urandom_range(6)) @(posedge clk);
    wr_done_queue.push_back(TRK_W'(t));
  endtask

  always @(posedge clk) begin
    if (rst_n && mem_if.rd_valid) begin
      trk_log[mem_if.rd_trk].reads++;
      if (trk_log[mem_if.rd_trk].first_read_cycle == 0) begin
        trk_log[mem_if.rd_trk].first_read_cycle = cycle;
      end
      check("read line", mem_if.rd_line == line_of(trk_if.entry[mem_if.rd_trk].addr));
      fork
        automatic int unsigned tt = int'(mem_if.rd_trk);
        complete_read(tt);
      join_none
    end
    if (rst_n && mem_if.wr_valid && mem_if.wr_ready) begin
      trk_log[mem_if.wr_trk].writes++;
      if (mem_if.wr_poison) begin
        trk_log[mem_if.wr_trk].poisoned_writes++;
      end
      trk_log[mem_if.wr_trk].write_poison_beats = mem_if.wr_poison ? 4'hf : mem_if.wr_poison_beats;
      if (trk_log[mem_if.wr_trk].first_write_cycle == 0) begin
        trk_log[mem_if.wr_trk].first_write_cycle = cycle;
      end
      trk_log[mem_if.wr_trk].masked = mem_if.wr_masked;
      check("write line", mem_if.wr_line == line_of(trk_if.entry[mem_if.wr_trk].addr));
      if (trk_if.entry[mem_if.wr_trk].op == TOP_IO_WRITE) begin
        check("I/O write data in before the memory write", trk_log[mem_if.wr_trk].wdata_in);
      end
      fork
        automatic int unsigned tt = int'(mem_if.wr_trk);
        complete_write(tt);
      join_none
    end
  end

  always @(negedge clk) begin
    mem_if.wr_ready       = ($urandom_range(3) != 0);
    mem_if.rd_done        = 1'b0;
    mem_if.rd_done_trk    = '0;
    mem_if.rd_done_poison = 1'b0;
    mem_if.wr_done        = 1'b0;
    mem_if.wr_done_trk    = '0;
    mem_if.wr_done_err    = 1'b0;
    if (rd_done_queue.size() != 0) begin
      mem_if.rd_done     = 1'b1;
      mem_if.rd_done_trk = rd_done_queue.pop_front();
    end
    if (wr_done_queue.size() != 0) begin
      mem_if.wr_done     = 1'b1;
      mem_if.wr_done_trk = wr_done_queue.pop_front();
    end
  end

  // ---------------------------------------------------------------------------
  // TRACKER TABLE AND I/O BRIDGE
  // ---------------------------------------------------------------------------
  logic        [NUM_TRK-1:0] wdata_pending;
  logic        [NUM_TRK-1:0] taken_pending;
  int unsigned               ready_cycles  [NUM_TRK];

  always @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (rst_n && io_if.wdata_done[t]) begin
        trk_log[t].wdata_in = 1'b1;
      end
      if (rst_n && trk_if.close[t]) begin
        check("close of an open tracker", trk_if.open[t]);
        if (trk_if.entry[t].op == TOP_IO_WRITE) begin
          check("I/O write closes after its data", trk_log[t].wdata_in);
        end
        trk_log[t].closed = 1'b1;
        trk_if.open[t] <= 1'b0;
      end
      if (rst_n && io_if.ordered[t]) begin
        trk_log[t].ordered++;
      end
      if (rst_n && io_if.wr_resp[t]) begin
        trk_log[t].wr_resps++;
      end
      ready_cycles[t] = io_if.rdata_ready[t] ? ready_cycles[t] + 1 : 0;
      if (ready_cycles[t] == 3) begin
        trk_log[t].rdata_seen = 1'b1;
        taken_pending[t]      = 1'b1;
      end
    end
    if (rst_n && trk_if.victim_valid) begin
      trk_if.entry[trk_if.int_free_trk].op <= TOP_VICTIM;
      trk_if.entry[trk_if.int_free_trk].addr <= {trk_if.victim_line, 6'd0};
      trk_if.open[trk_if.int_free_trk] <= 1'b1;
      trk_log[trk_if.int_free_trk] <= '{default: '0, grant_kind: DN_COMP, grant_state: CST_I};
    end
  end

  always @(negedge clk) begin
    trk_if.int_free_valid = !trk_if.open[VICTIM_TRK];
    io_if.wdata_done      = wdata_pending;
    io_if.rdata_taken     = taken_pending;
    wdata_pending         = '0;
    taken_pending         = '0;
  end

  // ---------------------------------------------------------------------------
  // REQUESTS
  // ---------------------------------------------------------------------------
  semaphore pipe;

  logic          last_wr_valid;
  int unsigned   last_wr_way;
  filter_entry_t last_wr_entry;
  logic          last_decided;
  logic          last_read_at_f2;

  // One lookup at F2, taken from the pipe so that lookups of different trackers never collide.
  task automatic present(input int unsigned t, input f2_lookup_t lk, output f2_outcome_e outcome);
    pipe.get(1);
    @(negedge clk);
    f2_if.valid  = 1'b1;
    f2_if.lk     = lk;
    f2_if.lk.trk = TRK_W'(t);
    f2_if.lk.req = trk_if.entry[t];
    @(posedge clk);
    outcome         = f2_if.outcome;
    last_wr_valid   = f2_if.wr_valid;
    last_wr_way     = int'(f2_if.wr_way);
    last_wr_entry   = f2_if.wr_entry;
    last_decided    = trk_if.decided_valid;
    last_read_at_f2 = mem_if.rd_valid && (mem_if.rd_trk == TRK_W'(t));
    @(negedge clk);
    f2_if.valid = 1'b0;
    pipe.put(1);
  endtask

  // A relook is answered with the second lookup after a few cycles, as the table's re-issue would.
  f2_lookup_t  second_lk[NUM_TRK];
  logic        [NUM_TRK-1:0] relook_seen;

  always @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (rst_n && trk_if.relook[t]) begin
        trk_log[t].relooks++;
        relook_seen[t] = 1'b1;
      end
    end
  end

  task automatic request(input int unsigned t, input trk_op_e op, input int unsigned agent,
                         input logic [LINE_ADDR_W-1:0] line, input f2_lookup_t lk,
                         input logic io_full = 1'b1, input logic still_valid = 1'b1,
                         input logic [OFFSET_W-1:0] offset = '0, input logic atomic_size = 1'b0,
                         input int unsigned limit = TIMEOUT);
    int unsigned waited;
    f2_outcome_e outcome;
    trk_log[t]             = '{default: '0, grant_kind: DN_COMP, grant_state: CST_I};
    trk_log[t].still_valid = still_valid;
    relook_seen[t]         = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      snoops_seen[t][c] = 0;
    end

    pipe.get(1);
    @(negedge clk);
    trk_if.entry[t]         = '0;
    trk_if.entry[t].op      = op;
    trk_if.entry[t].agent   = AGENT_W'(agent);
    trk_if.entry[t].txn_id  = TXN_W'(t);
    trk_if.entry[t].addr    = {line, offset};
    trk_if.entry[t].atomic_size = atomic_size;
    trk_if.entry[t].io_full = io_full;
    trk_if.open[t]          = 1'b1;
    alloc_if.valid          = 1'b1;
    alloc_if.f0_ready       = 1'b1;
    alloc_if.trk            = TRK_W'(t);
    alloc_if.req            = trk_if.entry[t];
    @(negedge clk);
    alloc_if.valid = 1'b0;
    if (op == TOP_IO_WRITE) begin
      wdata_pending[t] = 1'b1;
    end
    pipe.put(1);
    present(t, lk, outcome);
    check("proceeds", outcome == F2_PROCEED);

    waited = 0;
    while (!trk_log[t].closed && (waited < limit)) begin
      @(posedge clk);
      waited++;
      if (relook_seen[t]) begin
        relook_seen[t] = 1'b0;
        repeat (3) @(posedge clk);
        present(t, second_lk[t], outcome);
        check("second lookup proceeds", outcome == F2_PROCEED);
      end
    end
    if (limit == TIMEOUT) begin
      check($sformatf("tracker %0d closes", t), trk_log[t].closed);
      repeat (2) @(posedge clk);
    end
  endtask

  // LOST LINES, BROADCASTS AND TIMEOUTS
  logic [LINE_ADDR_W-1:0] lost_lines[$];
  int unsigned            broadcasts;
  int unsigned            timeout_cycle [NUM_CLUSTERS];
  int unsigned            timeouts      [NUM_CLUSTERS];

  always @(posedge clk) begin
    if (rst_n && err_if.lost) begin
      lost_lines.push_back(err_if.lost_line);
    end
    if (rst_n && err_if.broadcast) begin
      broadcasts++;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (rst_n && fence_if.trk_timeout[c]) begin
        timeouts[c]++;
        if (timeout_cycle[c] == 0) begin
          timeout_cycle[c] = cycle;
        end
      end
    end
  end

  function automatic int unsigned lost_count(input logic [LINE_ADDR_W-1:0] line);
    int unsigned n;
    n = 0;
    foreach (lost_lines[i]) begin
      n += (lost_lines[i] == line);
    end
    return n;
  endfunction

  // Fence control raises fenced and the snoop unit answers every snoop still owed by the cluster.
  task automatic fence(input int unsigned c);
    @(negedge clk);
    fenced_tb[c]         = 1'b1;
    fence_if.fenced[c]    = 1'b1;
    fence_if.fence_now[c] = 1'b1;
    for (int i = hung.size() - 1; i >= 0; i--) begin
      if (hung_cluster[i] == c) begin
        proxy_answer(c, hung[i]);
        hung.delete(i);
        hung_cluster.delete(i);
      end
    end
    @(negedge clk);
    fence_if.fence_now = '0;
  endtask

  task automatic readmit_all();
    @(negedge clk);
    fenced_tb          = '0;
    fence_if.fenced    = '0;
    hang_snoop         = '0;
    hang_ack           = '0;
    hang_data          = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      fwd_beats_sent[c] = 0;
    end
  endtask

  function automatic f2_lookup_t hit_lookup(input filter_state_e state, input logic [7:0] presence);
    f2_lookup_t lk;
    lk                    = '0;
    lk.hit                = 1'b1;
    lk.hit_way            = 3'd2;
    lk.hit_entry.state    = state;
    lk.hit_entry.presence = presence;
    return lk;
  endfunction

  function automatic f2_lookup_t miss_lookup();
    f2_lookup_t lk;
    lk            = '0;
    lk.free_valid = 1'b1;
    lk.free_way   = 3'd4;
    return lk;
  endfunction

  function automatic int unsigned total_snoops(input int unsigned t);
    int unsigned n;
    n = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      n += snoops_seen[t][c];
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // FLOWS
  // ---------------------------------------------------------------------------
  task automatic directed();
    f2_lookup_t lk;

    test = "ReadShared miss";
    request(1, TOP_READ_SHARED, 2, 26'h100, miss_lookup());
    check("one read", trk_log[1].reads == 1);
    check("CompData SC",
          trk_log[1].grants == 1 && trk_log[1].grant_kind == DN_COMP_DATA &&
          trk_log[1].grant_state == CST_SC && trk_log[1].grant_ack == 0);
    check("no snoop, no write", total_snoops(1) == 0 && trk_log[1].writes == 0);

    test = "ReadShared forwarded by a dirty owner";
    cache[key(26'h101, 3)] = CST_UD;
    request(2, TOP_READ_SHARED, 1, 26'h101, hit_lookup(FST_U, 8'h08));
    check("SnpFwdShared to the owner",
          snoops_seen[2][3] == 1 && snoop_op[2][3] == SNP_FWD_SHARED && total_snoops(2) == 1);
    check("CompData SC",
          trk_log[2].grants == 1 && trk_log[2].grant_kind == DN_COMP_DATA &&
          trk_log[2].grant_state == CST_SC);
    check("dirty line written, no read",
          trk_log[2].writes == 1 && !trk_log[2].masked && trk_log[2].reads == 0);
    check("owner keeps SC", state_of(26'h101, 3) == CST_SC);

    test = "ReadShared forwarded by a clean owner";
    cache[key(26'h102, 3)] = CST_UC;
    request(3, TOP_READ_SHARED, 1, 26'h102, hit_lookup(FST_U, 8'h08));
    check("no write", trk_log[3].writes == 0 && trk_log[3].reads == 0 && trk_log[3].grants == 1);

    test = "ReadShared, owner no longer holds the line";
    request(4, TOP_READ_SHARED, 1, 26'h103, hit_lookup(FST_U, 8'h08));
    check("memory read after the answer",
          trk_log[4].reads == 1 && trk_log[4].grants == 1 &&
          trk_log[4].grant_state == CST_SC && trk_log[4].writes == 0);

    test = "ReadUnique of a shared line";
    cache[key(26'h104, 0)] = CST_SC;
    cache[key(26'h104, 4)] = CST_SC;
    request(5, TOP_READ_UNIQUE, 1, 26'h104, hit_lookup(FST_S, 8'h13));
    check("SnpInv to the others", snoops_seen[5][0] == 1 && snoops_seen[5][4] == 1 && total_snoops(5
          ) == 2 && snoop_op[5][0] == SNP_INV);
    check("CompData UC with two acks",
          trk_log[5].grants == 1 && trk_log[5].grant_state == CST_UC &&
          trk_log[5].grant_ack == 2 && trk_log[5].grant_kind == DN_COMP_DATA);
    check("two InvAcks relayed", trk_log[5].invs == 2 && trk_log[5].reads == 1);
    check("sharers invalidated", state_of(26'h104, 0) == CST_I && state_of(26'h104, 4) == CST_I);

    test = "ReadUnique forwarded by a dirty owner";
    cache[key(26'h105, 6)] = CST_UD;
    request(6, TOP_READ_UNIQUE, 0, 26'h105, hit_lookup(FST_U, 8'h40));
    check("SnpFwdUnique", snoops_seen[6][6] == 1 && snoop_op[6][6] == SNP_FWD_UNIQUE);
    check("CompData UD, no memory",
          trk_log[6].grant_state == CST_UD && trk_log[6].reads == 0 &&
          trk_log[6].writes == 0 && trk_log[6].grants == 1);

    test = "ReadShared forwarded by a dirty owner, line ahead of the answer";
    cache[key(26'h112, 5)] = CST_UD;
    request(19, TOP_READ_SHARED, 0, 26'h112, hit_lookup(FST_U, 8'h20));
    check("CompData SC and one write",
          trk_log[19].grants == 1 && trk_log[19].grant_state == CST_SC &&
          trk_log[19].writes == 1 && trk_log[19].reads == 0);

    test = "CleanUnique from a cluster that lost the line";
    cache[key(26'h113, 6)] = CST_SC;
    request(20, TOP_CLEAN_UNIQUE, 1, 26'h113, hit_lookup(FST_S, 8'h40));
    check("CompData UC with one ack",
          trk_log[20].grants == 1 && trk_log[20].grant_kind == DN_COMP_DATA &&
          trk_log[20].grant_ack == 1 && trk_log[20].invs == 1 && trk_log[20].reads == 1);

    test = "CleanUnique from a sharer";
    cache[key(26'h106, 1)] = CST_SC;
    cache[key(26'h106, 5)] = CST_SC;
    request(7, TOP_CLEAN_UNIQUE, 1, 26'h106, hit_lookup(FST_S, 8'h22));
    check("Comp UC with one ack",
          trk_log[7].grants == 1 && trk_log[7].grant_kind == DN_COMP &&
          trk_log[7].grant_state == CST_UC && trk_log[7].grant_ack == 1);
    check("InvAck relayed, no memory",
          trk_log[7].invs == 1 && trk_log[7].reads == 0 && snoops_seen[7][5] == 1);

    test = "WriteBack with valid data";
    cache[key(26'h107, 2)] = CST_UD;
    request(8, TOP_WRITE_BACK, 2, 26'h107, hit_lookup(FST_U, 8'h04), 1'b1, 1'b1);
    check("DBIDResp and write",
          trk_log[8].dbids == 1 && trk_log[8].writes == 1 && trk_log[8].grants == 0);

    test = "WriteBack with stale data";
    request(9, TOP_WRITE_BACK, 2, 26'h108, hit_lookup(FST_U, 8'h08), 1'b1, 1'b0);
    check("DBIDResp, no write", trk_log[9].dbids == 1 && trk_log[9].writes == 0);

    test = "Evict";
    request(10, TOP_EVICT, 2, 26'h109, hit_lookup(FST_S, 8'h04));
    check("Comp I",
          trk_log[10].grants == 1 && trk_log[10].grant_kind == DN_COMP &&
          trk_log[10].grant_state == CST_I && trk_log[10].writes == 0 && trk_log[10].reads == 0);

    test = "atomic miss";
    request(11, TOP_ATOMIC, 3, 26'h10a, miss_lookup(), 1'b1, 1'b1, 6'h28, 1'b1);
    check("DBIDResp, read, operation, AtomicData with the old value, write",
          trk_log[11].dbids == 1 && trk_log[11].reads == 1 && trk_log[11].atomic_ops == 1 &&
          trk_log[11].atomics == 1 && !trk_log[11].atomic_err &&
          trk_log[11].atomic_value == 64'h0A70_0000_0000_000b && trk_log[11].writes == 1);

    test = "atomic on a line dirty in 5";
    cache[key(26'h10c, 5)] = CST_UD;
    request(13, TOP_ATOMIC, 3, 26'h10c, hit_lookup(FST_U, 8'h20), 1'b1, 1'b1, 6'h04);
    check("SnpUnique to the owner, no read, one operation and write",
          snoops_seen[13][5] == 1 && snoop_op[13][5] == SNP_UNIQUE && trk_log[13].reads == 0 &&
          trk_log[13].atomic_ops == 1 && trk_log[13].atomics == 1 && !trk_log[13].atomic_err &&
          trk_log[13].writes == 1 && state_of(26'h10c, 5) == CST_I);

    test = "atomic on a line shared by the requester and 1";
    cache[key(26'h10d, 1)] = CST_SC;
    cache[key(26'h10d, 3)] = CST_SC;
    request(14, TOP_ATOMIC, 3, 26'h10d, hit_lookup(FST_S, 8'h0a), 1'b1, 1'b1, 6'h10);
    check("SnpInv to both, read, one operation and write",
          snoops_seen[14][1] == 1 && snoops_seen[14][3] == 1 && snoop_op[14][3] == SNP_INV &&
          trk_log[14].reads == 1 && trk_log[14].atomic_ops == 1 && trk_log[14].writes == 1 &&
          !trk_log[14].atomic_err);

    test = "misaligned atomic";
    request(15, TOP_ATOMIC, 3, 26'h10e, hit_lookup(FST_S, 8'h02), 1'b1, 1'b1, 6'h04, 1'b1);
    check("DBIDResp then AtomicData with error, nothing else",
          trk_log[15].dbids == 1 && trk_log[15].atomics == 1 && trk_log[15].atomic_err &&
          trk_log[15].writes == 0 && trk_log[15].reads == 0 && trk_log[15].atomic_ops == 0 &&
          total_snoops(15) == 0 && trk_log[15].atomic_value == '0);

    test                              = "read miss evicting a dirty line";
    cache[key(26'h7_7000|26'h10b, 4)] = CST_UD;
    lk                                = '0;
    lk.victim_valid                   = 1'b1;
    lk.victim_way                     = 3'd6;
    lk.victim_entry.tag               = 14'h77;
    lk.victim_entry.state             = FST_U;
    lk.victim_entry.presence          = 8'h10;
    request(12, TOP_READ_SHARED, 1, 26'h10b, lk);
    repeat (200) @(posedge clk);
    check("victim snooped the owner",
          snoops_seen[VICTIM_TRK][4] == 1 && snoop_op[VICTIM_TRK][4] == SNP_UNIQUE);
    check("victim wrote the dirty line and closed",
          trk_log[VICTIM_TRK].writes == 1 && trk_log[VICTIM_TRK].closed);
    check("request served from memory", trk_log[12].reads == 1 && trk_log[12].grants == 1);
    check("owner invalidated", state_of(26'h7_7000 | 26'h10b, 4) == CST_I);

    test = "I/O read of a dirty line";
    cache[key(26'h10c, 7)] = CST_UD;
    request(13, TOP_IO_READ, NUM_CLUSTERS, 26'h10c, hit_lookup(FST_U, 8'h80));
    check("SnpShared, data written, no read",
          snoop_op[13][7] == SNP_SHARED && trk_log[13].writes == 1 &&
          trk_log[13].reads == 0 && trk_log[13].rdata_seen);

    test = "I/O read of a clean owned line";
    cache[key(26'h10d, 7)] = CST_UC;
    request(14, TOP_IO_READ, NUM_CLUSTERS, 26'h10d, hit_lookup(FST_U, 8'h80));
    check("memory read after the snoop",
          trk_log[14].reads == 1 && trk_log[14].writes == 0 && trk_log[14].rdata_seen);

    test = "I/O read miss";
    request(15, TOP_IO_READ, NUM_CLUSTERS + 1, 26'h10e, miss_lookup());
    check("memory read", trk_log[15].reads == 1 && trk_log[15].rdata_seen && total_snoops(15) == 0);

    test = "I/O full write of a shared line";
    cache[key(26'h10f, 0)] = CST_SC;
    cache[key(26'h10f, 2)] = CST_SC;
    request(16, TOP_IO_WRITE, NUM_CLUSTERS, 26'h10f, hit_lookup(FST_S, 8'h05));
    check("SnpInv to both", snoops_seen[16][0] == 1 && snoops_seen[16][2] == 1 && total_snoops(16
          ) == 2);
    check("full write, ordered, answered",
          trk_log[16].writes == 1 && !trk_log[16].masked &&
          trk_log[16].ordered == 1 && trk_log[16].wr_resps == 1);

    test = "I/O partial write of a clean owned line";
    cache[key(26'h110, 3)] = CST_UC;
    request(17, TOP_IO_WRITE, NUM_CLUSTERS, 26'h110, hit_lookup(FST_U, 8'h08), 1'b0);
    check("SnpUnique, masked write",
          snoop_op[17][3] == SNP_UNIQUE && trk_log[17].writes == 1 &&
          trk_log[17].masked && trk_log[17].wr_resps == 1);

    test = "I/O partial write of a dirty owned line";
    cache[key(26'h111, 3)] = CST_UD;
    request(18, TOP_IO_WRITE, NUM_CLUSTERS, 26'h111, hit_lookup(FST_U, 8'h08), 1'b0);
    check("merged full write",
          trk_log[18].writes == 1 && !trk_log[18].masked && trk_log[18].ordered == 1);
  endtask

  // many reads in flight, each from its own tracker
  task automatic load();
    test = "concurrent reads";
    for (int n = 0; n < LOAD_READS; n++) begin
      fork
        automatic int unsigned t = n;
        request(t, (t % 3 == 0) ? TOP_READ_UNIQUE : TOP_READ_SHARED, t % NUM_CLUSTERS,
                26'h2000 + 26'(t), miss_lookup());
      join_none
    end
    wait fork;
    for (int t = 0; t < LOAD_READS; t++) begin
      check("one read and one grant",
            trk_log[t].reads == 1 && trk_log[t].grants == 1 && trk_log[t].closed);
    end
  endtask

  // ---------------------------------------------------------------------------
  // INTERLEAVED ALLOCATIONS
  // ---------------------------------------------------------------------------
  typedef enum int unsigned {
    JOB_READ,
    JOB_WRITE_MISS,
    JOB_WRITE_SHARED,
    JOB_WRITE_PARTIAL
  } job_kind_e;

  // cycles count from the first clock edge of a batch
  typedef struct {
    job_kind_e              kind;
    int unsigned            trk;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            alloc_at;
    int unsigned            decide_at;
    int unsigned            data_at;
  } job_t;

  function automatic logic is_write(input job_kind_e kind);
    return kind != JOB_READ;
  endfunction

  function automatic f2_lookup_t job_lookup(input job_kind_e kind);
    case (kind)
      JOB_WRITE_SHARED: return hit_lookup(FST_S, 8'h05);
      JOB_WRITE_PARTIAL: return hit_lookup(FST_U, 8'h08);
      default: return miss_lookup();
    endcase
  endfunction

  function automatic job_t make_job(input job_kind_e kind, input int unsigned trk,
                                    input logic [LINE_ADDR_W-1:0] line, input int unsigned alloc_at,
                                    input int unsigned decide_at, input int unsigned data_at = 0);
    job_t job;
    job.kind      = kind;
    job.trk       = trk;
    job.line      = line;
    job.alloc_at  = alloc_at;
    job.decide_at = decide_at;
    job.data_at   = data_at;
    return job;
  endfunction

  function automatic trk_req_t job_entry(input job_t job);
    trk_req_t req;
    req = '0;
    req.op = is_write(job.kind) ? TOP_IO_WRITE : TOP_READ_SHARED;
    req.agent = is_write(job.kind) ? AGENT_W'(NUM_CLUSTERS + job.trk % NUM_IO_PORTS) :
        AGENT_W'(job.trk % NUM_CLUSTERS);
    req.txn_id = TXN_W'(job.trk);
    req.addr = {job.line, 6'd0};
    req.io_full = job.kind != JOB_WRITE_PARTIAL;
    return req;
  endfunction

  function automatic int unsigned max_of(input int unsigned a, input int unsigned b);
    return (a > b) ? a : b;
  endfunction

  task automatic check_job(input job_t job);
    int unsigned t;
    t = job.trk;
    check($sformatf("tracker %0d closes", t), trk_log[t].closed);
    case (job.kind)
      JOB_READ: begin
        check("CompData SC from memory",
              trk_log[t].reads == 1 && trk_log[t].grants == 1 && trk_log[t].grant_kind == DN_COMP_DATA &&
              trk_log[t].grant_state == CST_SC && trk_log[t].writes == 0);
      end
      JOB_WRITE_MISS: begin
        check("no snoop", total_snoops(t) == 0);
      end
      JOB_WRITE_SHARED: begin
        check("one snoop to each sharer",
              snoops_seen[t][0] == 1 && snoops_seen[t][2] == 1 && total_snoops(t) == 2);
        check("SnpInv", snoop_op[t][0] == SNP_INV && snoop_op[t][2] == SNP_INV);
        check("sharer 0 invalidated", state_of(job.line, 0) == CST_I);
        check("sharer 2 invalidated", state_of(job.line, 2) == CST_I);
      end
      JOB_WRITE_PARTIAL: begin
        check("SnpUnique to the owner",
              snoops_seen[t][3] == 1 && snoop_op[t][3] == SNP_UNIQUE && total_snoops(t) == 1);
      end
      default: begin
      end
    endcase
    if (is_write(job.kind)) begin
      check("data, one write, ordered, answered",
            trk_log[t].wdata_in && trk_log[t].writes == 1 && trk_log[t].reads == 0 &&
            trk_log[t].ordered == 1 && trk_log[t].wr_resps == 1);
      check("masked only for a partial write of a clean line",
            trk_log[t].masked == (job.kind == JOB_WRITE_PARTIAL));
    end
  endtask

  // Allocations, lookups and I/O write data land on the cycles each job names, so a tracker can see
  // other allocations between its own allocation and its lookup, and its data on either side of the lookup.
  task automatic run_jobs(input job_t jobs[$]);
    int unsigned last;
    int unsigned waited;
    logic        all_closed;

    // PREPARE
    last = 0;
    foreach (jobs[j]) begin
      trk_log[jobs[j].trk] = '{default: '0, grant_kind: DN_COMP, grant_state: CST_I};
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        snoops_seen[jobs[j].trk][c] = 0;
      end
      if (jobs[j].kind == JOB_WRITE_SHARED) begin
        cache[key(jobs[j].line, 0)] = CST_SC;
        cache[key(jobs[j].line, 2)] = CST_SC;
      end
      if (jobs[j].kind == JOB_WRITE_PARTIAL) begin
        cache[key(jobs[j].line, 3)] = CST_UC;
      end
      last = max_of(last, max_of(jobs[j].decide_at, is_write(jobs[j].kind) ? jobs[j].data_at : 0));
    end

    // SCHEDULE
    pipe.get(1);
    @(posedge clk);
    for (int unsigned cycle = 0; cycle <= last; cycle++) begin
      // wdata_pending set now is driven from the next falling edge, so it is seen at this cycle's edge
      foreach (jobs[j]) begin
        if (is_write(jobs[j].kind) && (jobs[j].data_at == cycle)) begin
          wdata_pending[jobs[j].trk] = 1'b1;
        end
      end

      @(negedge clk);
      alloc_if.valid = 1'b0;
      f2_if.valid    = 1'b0;
      foreach (jobs[j]) begin
        if (is_write(jobs[j].kind) && (jobs[j].data_at == cycle)) begin
          check("nothing written or answered before the data",
                trk_log[jobs[j].trk].writes == 0 && trk_log[jobs[j].trk].wr_resps == 0 &&
                !trk_log[jobs[j].trk].closed);
        end
        if (jobs[j].alloc_at == cycle) begin
          trk_if.entry[jobs[j].trk] = job_entry(jobs[j]);
          trk_if.open[jobs[j].trk]  = 1'b1;
          alloc_if.valid            = 1'b1;
          alloc_if.f0_ready         = 1'b1;
          alloc_if.trk              = TRK_W'(jobs[j].trk);
          alloc_if.req              = trk_if.entry[jobs[j].trk];
        end
        if (jobs[j].decide_at == cycle) begin
          f2_if.valid  = 1'b1;
          f2_if.lk     = job_lookup(jobs[j].kind);
          f2_if.lk.trk = TRK_W'(jobs[j].trk);
          f2_if.lk.req = trk_if.entry[jobs[j].trk];
        end
      end

      @(posedge clk);
      foreach (jobs[j]) begin
        if (jobs[j].decide_at == cycle) begin
          check("proceeds", f2_if.outcome == F2_PROCEED);
        end
      end
    end
    @(negedge clk);
    alloc_if.valid = 1'b0;
    f2_if.valid    = 1'b0;
    pipe.put(1);

    // COMPLETION
    waited = 0;
    do begin
      all_closed = 1'b1;
      foreach (jobs[j]) begin
        all_closed &= trk_log[jobs[j].trk].closed;
      end
      if (!all_closed) begin
        @(posedge clk);
        waited++;
      end
    end while (!all_closed && (waited < TIMEOUT));
    foreach (jobs[j]) begin
      check_job(jobs[j]);
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic races();
    job_t        jobs  [$];
    job_t        job;
    int unsigned pool  [$];
    int unsigned count;

    // An allocation of another tracker must not drop write data that came in before the lookup.
    test = "I/O write data before the lookup, another allocation between";
    jobs.delete();
    jobs.push_back(make_job(JOB_WRITE_MISS, 25, 26'h3000, 0, 3, 1));
    jobs.push_back(make_job(JOB_READ, 26, 26'h3001, 2, 4));
    run_jobs(jobs);

    // The second write must wait for its own data, not take the first one's.
    test = "two I/O writes on one tracker, the second one's data late";
    jobs.delete();
    jobs.push_back(make_job(JOB_WRITE_MISS, 27, 26'h3002, 0, 2, 1));
    run_jobs(jobs);
    jobs.delete();
    jobs.push_back(make_job(JOB_WRITE_SHARED, 27, 26'h3003, 0, 2, 2 + LATE_DATA));
    run_jobs(jobs);

    // RANDOM ROUNDS
    for (int round = 0; round < RACE_ROUNDS; round++) begin
      test = $sformatf("interleaved allocations, round %0d", round);
      pool.delete();
      for (int unsigned t = RACE_FIRST_TRK; t <= RACE_LAST_TRK; t++) begin
        pool.push_back(t);
      end
      pool.shuffle();
      jobs.delete();
      count = $urandom_range(2, 4);
      for (int j = 0; j < count; j++) begin
        job.kind      = ($urandom_range(3) == 0) ? JOB_READ : job_kind_e'($urandom_range(3, 1));
        job.trk       = pool[j];
        job.line      = 26'h3100 + LINE_ADDR_W'(round * 8 + j);
        job.alloc_at  = (j == 0) ? 0 : jobs[j-1].alloc_at + $urandom_range(3, 1);
        job.decide_at = job.alloc_at + 2 + $urandom_range(4);
        if (j != 0) begin
          job.decide_at = max_of(job.decide_at, jobs[j-1].decide_at + 1);
        end
        if ($urandom_range(1) == 0) begin
          job.data_at = $urandom_range(job.decide_at, job.alloc_at + 1);
        end else begin
          job.data_at = job.decide_at + $urandom_range(LATE_DATA, 1);
        end
        jobs.push_back(job);
      end
      run_jobs(jobs);
    end
  endtask


  // ---------------------------------------------------------------------------
  // ERR RECOVERY AND FENCING
  // ---------------------------------------------------------------------------
  function automatic f2_lookup_t err_lookup(input logic [NUM_WAYS-1:0] err_ways, input logic free_valid = 1'b0,
                                            input int unsigned free_way = 4);
    f2_lookup_t lk;
    lk            = '0;
    lk.err_ways   = err_ways;
    lk.free_valid = free_valid;
    lk.free_way   = WAY_W'(free_way);
    return lk;
  endfunction

  function automatic logic [NUM_CLUSTERS-1:0] snooped(input int unsigned t, input snp_op_e op);
    logic [NUM_CLUSTERS-1:0] seen;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      seen[c] = (snoops_seen[t][c] == 1) && (snoop_op[t][c] == op);
    end
    return seen;
  endfunction

  // the wait starts when the engine sees the sent pulse, a cycle after it is recorded
  function automatic logic in_timer_window(input int unsigned started, input int unsigned expired,
                                           input int unsigned limit);
    return (expired > started + limit) && (expired <= started + 1 + limit + limit / 4 + 6);
  endfunction

  task automatic recovery();
    int unsigned broadcasts_before;
    int unsigned timeouts_before;

    test = "broadcast finds a dirty holder";
    cache[key(26'h400, 3)] = CST_UD;
    broadcasts_before = broadcasts;
    second_lk[1] = err_lookup(8'h06, 1'b1);
    request(1, TOP_READ_SHARED, 1, 26'h400, err_lookup(8'h06, 1'b1));
    check("SnpUnique to every cluster but the requester", snooped(1, SNP_UNIQUE) == 8'hfd);
    check("one broadcast, one relook", broadcasts == broadcasts_before + 1 && trk_log[1].relooks == 1);
    check("ERR way 1 becomes the entry",
          last_wr_valid && last_wr_way == 1 && last_wr_entry.state == FST_S && last_wr_entry.presence == 8'h02);
    check("dirty line written and served from the slot",
          trk_log[1].writes == 1 && trk_log[1].poisoned_writes == 0 && trk_log[1].reads == 0 &&
          trk_log[1].grants == 1 && trk_log[1].grant_state == CST_SC && trk_log[1].grant_poison == '0);

    test = "broadcast finds no holder";
    second_lk[2] = err_lookup(8'h80, 1'b1, 4);
    request(2, TOP_READ_UNIQUE, 2, 26'h401, err_lookup(8'h80, 1'b1, 4));
    check("normal miss on the free way, ERR way kept",
          last_wr_valid && last_wr_way == 4 && last_wr_entry.state == FST_U && last_decided);
    check("memory read, no write", trk_log[2].reads == 1 && trk_log[2].writes == 0 && trk_log[2].grants == 1);

    test = "CleanUnique in an ERR set";
    cache[key(26'h402, 5)] = CST_SC;
    second_lk[3] = err_lookup(8'h03, 1'b1, 6);
    request(3, TOP_CLEAN_UNIQUE, 5, 26'h402, err_lookup(8'h03, 1'b1, 6));
    check("requester snooped too", snooped(3, SNP_UNIQUE) == 8'hff);
    check("held releases ERR way 0 as U of the requester",
          last_wr_valid && last_wr_way == 0 && last_wr_entry.state == FST_U && last_wr_entry.presence == 8'h20);
    check("CompData UC as a ReadUnique",
          trk_log[3].grant_kind == DN_COMP_DATA && trk_log[3].grant_state == CST_UC &&
          trk_log[3].grant_ack == 0 && trk_log[3].reads == 1);

    test = "WriteBack that misses in an ERR set";
    broadcasts_before = broadcasts;
    cache[key(26'h403, 2)] = CST_UD;
    request(4, TOP_WRITE_BACK, 2, 26'h403, err_lookup(8'h01), 1'b1, 1'b1);
    check("data written, nothing released",
          trk_log[4].writes == 1 && trk_log[4].poisoned_writes == 0 && !last_wr_valid && total_snoops(4) == 0 &&
          trk_log[4].relooks == 0 && broadcasts == broadcasts_before);

    test = "I/O read broadcast with a dirty holder";
    cache[key(26'h40e, 2)] = CST_UD;
    second_lk[5] = err_lookup(8'h0c);
    request(5, TOP_IO_READ, NUM_CLUSTERS, 26'h40e, err_lookup(8'h0c));
    check("every cluster snooped", snooped(5, SNP_UNIQUE) == 8'hff);
    check("ERR way 2 back to I", last_wr_valid && last_wr_way == 2 && last_wr_entry.state == FST_I);
    check("line written once and returned from the slot",
          trk_log[5].writes == 1 && trk_log[5].reads == 0 && trk_log[5].rdata_seen);

    test = "line of a fenced owner is lost";
    fence(3);
    request(6, TOP_READ_SHARED, 1, 26'h404, hit_lookup(FST_U, 8'h08));
    check("no snoop, no read", total_snoops(6) == 0 && trk_log[6].reads == 0 && !last_read_at_f2);
    check("poisoned CompData and write, logged",
          trk_log[6].grant_poison == 4'hf && trk_log[6].poisoned_writes == 1 && lost_count(26'h404) == 1);
    check("entry S of the requester", last_wr_entry.state == FST_S && last_wr_entry.presence == 8'h02);
    readmit_all();

    test = "fenced presence ignored";
    fence(6);
    cache[key(26'h406, 0)] = CST_SC;
    cache[key(26'h406, 4)] = CST_SC;
    request(7, TOP_READ_UNIQUE, 1, 26'h406, hit_lookup(FST_S, 8'h51));
    check("SnpInv to the live sharers only", snooped(7, SNP_INV) == 8'h11 && total_snoops(7) == 2);
    check("two acks", trk_log[7].grant_ack == 2 && trk_log[7].invs == 2);

    test = "ERR miss after a fence";
    second_lk[8] = err_lookup(8'h30, 1'b1, 2);
    request(8, TOP_READ_SHARED, 0, 26'h405, err_lookup(8'h30, 1'b1, 2));
    check("broadcast leaves out the fenced cluster and the requester", snooped(8, SNP_UNIQUE) == 8'hbe);
    check("poisoned CompData and write, logged, no read",
          trk_log[8].grant_poison == 4'hf && trk_log[8].poisoned_writes == 1 && trk_log[8].reads == 0 &&
          lost_count(26'h405) == 1);
    check("entry on the free way", last_wr_way == 2 && last_wr_entry.presence == 8'h01);
    readmit_all();

    test = "ERR miss after re-admission, before the clear";
    second_lk[9] = err_lookup(8'h30, 1'b1, 2);
    request(9, TOP_READ_SHARED, 0, 26'h40f, err_lookup(8'h30, 1'b1, 2));
    check("still poisoned", trk_log[9].grant_poison == 4'hf && lost_count(26'h40f) == 1);

    test = "ERR miss after the clear";
    clear_err_ways();
    second_lk[9] = err_lookup(8'h30, 1'b1, 2);
    request(9, TOP_READ_SHARED, 0, 26'h410, err_lookup(8'h30, 1'b1, 2));
    check("read from memory, not poisoned",
          trk_log[9].grant_poison == '0 && trk_log[9].reads == 1 && lost_count(26'h410) == 0);

    test = "proxy InvAck relayed, CompAck timer waits for it";
    fence_if.limit = TIMEOUT_W'(64);
    cache[key(26'h407, 0)] = CST_SC;
    cache[key(26'h407, 4)] = CST_SC;
    hang_snoop[4] = 1'b1;
    timeouts_before = timeouts[1];
    fork
      request(10, TOP_READ_UNIQUE, 1, 26'h407, hit_lookup(FST_S, 8'h11));
    join_none
    repeat (400) @(posedge clk);
    check("not closed while the sharer hangs", !trk_log[10].closed && trk_log[10].grants == 1);
    check("requester not timed out", timeouts[1] == timeouts_before);
    fence(4);
    wait fork;
    check("both InvAcks relayed", trk_log[10].invs == 2 && trk_log[10].grant_ack == 2);
    check("requester never timed out", timeouts[1] == timeouts_before);
    readmit_all();

    test = "forward to an owner fenced in mid-line";
    cache[key(26'h408, 3)] = CST_UD;
    hang_snoop[3] = 1'b1;
    fwd_beats_sent[3] = 2;
    fork
      request(11, TOP_READ_SHARED, 1, 26'h408, hit_lookup(FST_U, 8'h08));
    join_none
    repeat (100) @(posedge clk);
    check("waits for the owner", !trk_log[11].closed && trk_log[11].grants == 0);
    fence(3);
    wait fork;
    check("missing beats poisoned", trk_log[11].grant_poison == 4'b1100 && trk_log[11].grant_state == CST_SC);
    check("write poisoned as the requester's beats, logged, no read",
          trk_log[11].write_poison_beats == 4'b1100 && trk_log[11].writes == 1 && trk_log[11].reads == 0 &&
          lost_count(26'h408) == 1);
    readmit_all();

    test = "forward whose whole line is in when the owner is fenced";
    cache[key(26'h412, 3)] = CST_UD;
    hang_snoop[3] = 1'b1;
    fwd_beats_sent[3] = BEATS;
    fork
      request(11, TOP_READ_SHARED, 1, 26'h412, hit_lookup(FST_U, 8'h08));
    join_none
    repeat (100) @(posedge clk);
    check("line sent before the owner's answer", !trk_log[11].closed && trk_log[11].grants == 1);
    fence(3);
    wait fork;
    check("line sent as received", trk_log[11].grants == 1 && trk_log[11].grant_poison == '0);
    check("line written unpoisoned, not logged, no read",
          trk_log[11].writes == 1 && trk_log[11].poisoned_writes == 0 && trk_log[11].write_poison_beats == '0 &&
          trk_log[11].reads == 0 && lost_count(26'h412) == 0);
    readmit_all();

    test = "requester withholds CompAck";
    hang_ack[5] = 1'b1;
    timeout_cycle[5] = 0;
    timeouts_before = timeouts[5];
    fork
      request(12, TOP_READ_SHARED, 5, 26'h409, miss_lookup());
    join_none
    @(posedge clk);
    wait (timeouts[5] != timeouts_before || cycle > sent_cycle[12] + 400 && trk_log[12].grants != 0);
    check("one timeout of the requester", timeouts[5] == timeouts_before + 1);
    check("timed from the CompData", in_timer_window(sent_cycle[12], timeout_cycle[5], 64));
    fence(5);
    wait fork;
    check("closed without CompAck", trk_log[12].closed && !trk_log[12].ack_sent);
    check("no second timeout", timeouts[5] == timeouts_before + 1);
    readmit_all();

    test = "WriteBack of the owner whose data never comes";
    hang_data[2] = 1'b1;
    timeout_cycle[2] = 0;
    timeouts_before = timeouts[2];
    fork
      request(13, TOP_WRITE_BACK, 2, 26'h40a, hit_lookup(FST_U, 8'h04));
    join_none
    @(posedge clk);
    wait (timeouts[2] != timeouts_before || cycle > sent_cycle[13] + 400 && trk_log[13].dbids != 0);
    check("timed from the DBIDResp", timeouts[2] == timeouts_before + 1 &&
          in_timer_window(sent_cycle[13], timeout_cycle[2], 64));
    fence(2);
    wait fork;
    check("poison written and logged", trk_log[13].poisoned_writes == 1 && lost_count(26'h40a) == 1);
    readmit_all();

    test = "WriteBack of a sharer whose data never comes";
    hang_data[2] = 1'b1;
    fork
      request(14, TOP_WRITE_BACK, 2, 26'h40b, hit_lookup(FST_S, 8'h24));
    join_none
    @(posedge clk);
    wait (trk_log[14].dbids != 0);
    repeat (20) @(posedge clk);
    fence(2);
    wait fork;
    check("nothing written", trk_log[14].writes == 0 && lost_count(26'h40b) == 0);
    readmit_all();

    test = "atomic operand withheld";
    hang_data[3] = 1'b1;
    timeout_cycle[3] = 0;
    timeouts_before = timeouts[3];
    fork
      request(15, TOP_ATOMIC, 3, 26'h411, miss_lookup());
    join_none
    @(posedge clk);
    wait (timeouts[3] != timeouts_before || cycle > sent_cycle[15] + 400 && trk_log[15].dbids != 0);
    check("timed from the DBIDResp", timeouts[3] == timeouts_before + 1 &&
          in_timer_window(sent_cycle[15], timeout_cycle[3], 64));
    fence(3);
    wait fork;
    check("closed, nothing written", trk_log[15].writes == 0 && trk_log[15].atomics == 0);
    readmit_all();
    fence_if.limit = TIMEOUT_W'(1024);

    test = "I/O read of a lost line";
    fence(3);
    request(16, TOP_IO_READ, NUM_CLUSTERS + 1, 26'h40d, hit_lookup(FST_U, 8'h08));
    check("poisoned write before the read",
          trk_log[16].poisoned_writes == 1 && trk_log[16].reads == 1 &&
          trk_log[16].first_read_cycle > trk_log[16].first_write_cycle && trk_log[16].rdata_seen);
    check("logged, entry I", lost_count(26'h40d) == 1 && last_wr_valid && last_wr_entry.state == FST_I);
    readmit_all();

    test = "reclaim";
    trk_log[29] = '{default: '0, grant_kind: DN_COMP, grant_state: CST_I};
    @(negedge clk);
    trk_if.entry[29]      = '0;
    trk_if.entry[29].op   = TOP_RECLAIM;
    trk_if.entry[29].addr = {26'h40c, 6'd0};
    trk_if.open[29]       = 1'b1;
    trk_if.reclaim_valid  = 1'b1;
    trk_if.reclaim_trk    = TRK_W'(29);
    trk_if.reclaim_line   = 26'h40c;
    @(negedge clk);
    trk_if.reclaim_valid = 1'b0;
    wait (trk_log[29].closed || cycle > TIMEOUT * 100);
    check("poisoned write, logged, closed",
          trk_log[29].closed && trk_log[29].writes == 1 && trk_log[29].poisoned_writes == 1 &&
          lost_count(26'h40c) == 1 && total_snoops(29) == 0 && trk_log[29].grants == 0);
  endtask

  // ---------------------------------------------------------------------------
  // MERGED SENT PULSES
  // ---------------------------------------------------------------------------
  // Messages queued for a cluster that is then fenced are discarded together, and two of one tracker can
  // be reported by one sent pulse. The tracker must close all the same, and its next request must be
  // timed as usual.
  task automatic merged_sent();
    int unsigned start;
    int unsigned posted_before;
    int unsigned pulses_before;
    int unsigned timeouts_before;

    test = "sent pulses of a fenced requester merged";
    cache[key(26'h420, 1)] = CST_SC;
    cache[key(26'h420, 2)] = CST_SC;
    hold_sent[5]  = 1'b1;
    hang_ack[5]   = 1'b1;
    posted_before = posted[12];
    pulses_before = sent_pulses[12];
    start         = cycle;
    fork
      request(12, TOP_READ_UNIQUE, 5, 26'h420, hit_lookup(FST_S, 8'h06));
    join_none
    @(posedge clk);
    wait (posted[12] >= posted_before + 3 || cycle > start + 400);
    check("CompData and two InvAcks posted", posted[12] == posted_before + 3);
    fence(5);
    repeat (4) @(posedge clk);
    hold_sent = '0;
    ->sent_release;
    wait fork;
    check("closed, every message discarded", trk_log[12].closed && trk_log[12].discarded == 3);
    check("one pulse for the three messages", sent_pulses[12] == pulses_before + 1);
    readmit_all();

    test = "next request of a tracker after merged pulses";
    fence_if.limit = TIMEOUT_W'(64);
    hang_ack[6] = 1'b1;
    timeout_cycle[6] = 0;
    timeouts_before = timeouts[6];
    fork
      request(12, TOP_READ_SHARED, 6, 26'h421, miss_lookup());
    join_none
    @(posedge clk);
    wait (timeouts[6] != timeouts_before || cycle > sent_cycle[12] + 400 && trk_log[12].grants != 0);
    check("one timeout of the requester", timeouts[6] == timeouts_before + 1);
    check("timed from the CompData", in_timer_window(sent_cycle[12], timeout_cycle[6], 64));
    fence(6);
    wait fork;
    check("closed without CompAck", trk_log[12].closed && !trk_log[12].ack_sent);
    readmit_all();
    fence_if.limit = TIMEOUT_W'(1024);
  endtask

  // ---------------------------------------------------------------------------
  // ATOMICS AND PARTIAL WRITES IN RECOVERY AND FENCING
  // ---------------------------------------------------------------------------
  // start pulse, then the pass as the walker shows it
  task automatic clear_err_ways();
    logic suspect;
    @(negedge clk);
    suspect = u_protocol_engine.fenced_err_q;
    walk_if.clear_start = 1'b1;
    @(negedge clk);
    walk_if.clear_start = 1'b0;
    walk_if.clear_busy  = 1'b1;
    @(negedge clk);
    walk_if.clear_pass = 1'b1;
    repeat (4) @(negedge clk);
    if (suspect) check("ERR ways still suspect during the clear pass", u_protocol_engine.fenced_err_q);
    walk_if.clear_busy = 1'b0;
    walk_if.clear_pass = 1'b0;
    @(negedge clk);
  endtask

  // A START written during a pass queues a second pass, so BUSY stays 1 from the first pass to the end
  // of the second, and clear_pass drops for a cycle between them.
  task automatic start_clear();
    @(negedge clk);
    walk_if.clear_start = 1'b1;
    @(negedge clk);
    walk_if.clear_start = 1'b0;
    walk_if.clear_busy  = 1'b1;
  endtask

  task automatic run_clear_pass(input int unsigned cycles, input logic last);
    walk_if.clear_pass = 1'b1;
    repeat (cycles) @(negedge clk);
    walk_if.clear_pass = 1'b0;
    if (last) walk_if.clear_busy = 1'b0;
    @(negedge clk);
  endtask

  // an ERR miss whose broadcast finds no holder, served from memory unless the fence rule holds
  task automatic err_miss(input logic [LINE_ADDR_W-1:0] line, input logic poisoned);
    second_lk[9] = err_lookup(8'h30, 1'b1, 2);
    request(9, TOP_READ_SHARED, 0, line, err_lookup(8'h30, 1'b1, 2));
    if (poisoned) begin
      check("poisoned CompData and write, logged, no read",
            trk_log[9].grant_poison == 4'hf && trk_log[9].poisoned_writes == 1 && trk_log[9].reads == 0 &&
            lost_count(line) == 1);
    end else begin
      check("read from memory, not poisoned, not logged",
            trk_log[9].grant_poison == '0 && trk_log[9].poisoned_writes == 0 && trk_log[9].reads == 1 &&
            lost_count(line) == 0);
    end
  endtask

  task automatic clear_passes();
    test = "second of two clear passes starts with no cluster fenced";
    fence(2);
    start_clear();
    repeat (3) @(negedge clk);
    readmit_all();
    start_clear();
    run_clear_pass(6, 1'b0);
    run_clear_pass(6, 1'b1);
    err_miss(26'h430, 1'b0);

    test = "clear pass shared with the sweep of a fenced cluster";
    fence(5);
    err_miss(26'h431, 1'b1);
    start_clear();
    run_clear_pass(6, 1'b1);
    readmit_all();
    err_miss(26'h432, 1'b1);

    test = "clear pass with a fence on the way";
    start_clear();
    repeat (3) @(negedge clk);
    fence(6);
    readmit_all();
    run_clear_pass(3, 1'b1);
    err_miss(26'h433, 1'b1);

    test = "second of two queued passes starts with a cluster fenced";
    start_clear();
    walk_if.clear_pass = 1'b1;
    repeat (3) @(negedge clk);
    start_clear();
    run_clear_pass(3, 1'b0);
    fence(1);
    walk_if.clear_pass = 1'b1;
    repeat (3) @(negedge clk);
    readmit_all();
    run_clear_pass(3, 1'b1);
    err_miss(26'h434, 1'b1);

    test = "clean pass after it";
    start_clear();
    run_clear_pass(6, 1'b1);
    err_miss(26'h435, 1'b0);
  endtask

  task automatic atomic_recovery();
    int unsigned broadcasts_before;
    int unsigned timeouts_before;
    f2_lookup_t  lk;

    clear_err_ways();

    test = "atomic broadcast finds a dirty holder";
    cache[key(26'h420, 5)] = CST_UD;
    broadcasts_before = broadcasts;
    second_lk[17] = err_lookup(8'h06);
    request(17, TOP_ATOMIC, 3, 26'h420, err_lookup(8'h06), 1'b1, 1'b1, 6'h08, 1'b1);
    check("SnpUnique to every cluster, the requester included, after the operand",
          snooped(17, SNP_UNIQUE) == 8'hff && total_snoops(17) == 8 &&
          trk_log[17].first_snoop_cycle > trk_log[17].operand_cycle && trk_log[17].operand_cycle != 0);
    check("one DBIDResp, one broadcast, one relook",
          trk_log[17].dbids == 1 && broadcasts == broadcasts_before + 1 && trk_log[17].relooks == 1);
    check("ERR way 1 back to I", last_wr_valid && last_wr_way == 1 && last_wr_entry.state == FST_I);
    check("dirty line written, operation on the slot line, no read",
          trk_log[17].reads == 0 && trk_log[17].atomic_ops == 1 && trk_log[17].writes == 2 &&
          trk_log[17].poisoned_writes == 0);
    check("AtomicData with the old value",
          trk_log[17].atomics == 1 && !trk_log[17].atomic_err && !trk_log[17].atomic_poison &&
          trk_log[17].atomic_value == 64'h0A70_0000_0000_0011);

    test = "atomic broadcast finds no holder";
    second_lk[18] = err_lookup(8'h04);
    request(18, TOP_ATOMIC, 3, 26'h421, err_lookup(8'h04), 1'b1, 1'b1, 6'h10);
    check("broadcast, then a memory read and one write",
          snooped(18, SNP_UNIQUE) == 8'hff && trk_log[18].relooks == 1 && trk_log[18].reads == 1 &&
          trk_log[18].writes == 1 && trk_log[18].atomic_ops == 1 && trk_log[18].dbids == 1);
    check("ERR way kept", !last_wr_valid);
    check("AtomicData not poisoned", trk_log[18].atomics == 1 && !trk_log[18].atomic_poison &&
          !trk_log[18].atomic_err && lost_count(26'h421) == 0);

    test = "misaligned atomic in an ERR set";
    broadcasts_before = broadcasts;
    request(19, TOP_ATOMIC, 3, 26'h422, err_lookup(8'h04), 1'b1, 1'b1, 6'h04, 1'b1);
    check("error only", trk_log[19].atomics == 1 && trk_log[19].atomic_err && total_snoops(19) == 0 &&
          trk_log[19].reads == 0 && trk_log[19].writes == 0 && broadcasts == broadcasts_before);

    test = "atomic broadcast after a fence, no holder";
    fence(6);
    second_lk[20] = err_lookup(8'h04);
    request(20, TOP_ATOMIC, 3, 26'h423, err_lookup(8'h04), 1'b1, 1'b1, 6'h00);
    check("broadcast leaves out the fenced cluster only", snooped(20, SNP_UNIQUE) == 8'hbf);
    check("poisoned AtomicData, no operation, no read",
          trk_log[20].atomics == 1 && trk_log[20].atomic_poison && !trk_log[20].atomic_err &&
          trk_log[20].atomic_value == '0 && trk_log[20].atomic_ops == 0 && trk_log[20].reads == 0);
    check("poisoned write, logged",
          trk_log[20].writes == 1 && trk_log[20].poisoned_writes == 1 && lost_count(26'h423) == 1);
    readmit_all();
    clear_err_ways();

    test = "atomic on a lost line";
    fence(4);
    request(21, TOP_ATOMIC, 3, 26'h424, hit_lookup(FST_U, 8'h10), 1'b1, 1'b1, 6'h20, 1'b1);
    check("no snoop, no read, no operation",
          total_snoops(21) == 0 && trk_log[21].reads == 0 && !last_read_at_f2 && trk_log[21].atomic_ops == 0);
    check("poisoned AtomicData after the operand",
          trk_log[21].dbids == 1 && trk_log[21].atomics == 1 && trk_log[21].atomic_poison &&
          trk_log[21].atomic_value == '0 && !trk_log[21].atomic_err);
    check("poisoned write, logged, entry I",
          trk_log[21].writes == 1 && trk_log[21].poisoned_writes == 1 && lost_count(26'h424) == 1 &&
          last_wr_valid && last_wr_entry.state == FST_I);
    readmit_all();
    clear_err_ways();

    test = "atomic owner fenced while snooped";
    cache[key(26'h425, 4)] = CST_UD;
    hang_snoop[4] = 1'b1;
    fork
      request(22, TOP_ATOMIC, 3, 26'h425, hit_lookup(FST_U, 8'h10), 1'b1, 1'b1, 6'h18, 1'b1);
    join_none
    wait (snoops_seen[22][4] != 0);
    repeat (30) @(posedge clk);
    check("waits for the owner", !trk_log[22].closed && trk_log[22].atomics == 0);
    fence(4);
    wait fork;
    check("poisoned AtomicData, no read, no operation",
          trk_log[22].atomics == 1 && trk_log[22].atomic_poison && trk_log[22].atomic_value == '0 &&
          trk_log[22].reads == 0 && trk_log[22].atomic_ops == 0);
    check("one poisoned write, logged",
          trk_log[22].writes == 1 && trk_log[22].poisoned_writes == 1 && lost_count(26'h425) == 1);
    readmit_all();
    clear_err_ways();

    test = "atomic broadcast operand withheld";
    fence_if.limit = TIMEOUT_W'(64);
    hang_data[3] = 1'b1;
    timeout_cycle[3] = 0;
    timeouts_before = timeouts[3];
    second_lk[23] = err_lookup(8'h04);
    fork
      request(23, TOP_ATOMIC, 3, 26'h426, err_lookup(8'h04));
    join_none
    @(posedge clk);
    wait (timeouts[3] != timeouts_before || cycle > sent_cycle[23] + 400 && trk_log[23].dbids != 0);
    check("timed from the DBIDResp, nothing snooped", timeouts[3] == timeouts_before + 1 &&
          in_timer_window(sent_cycle[23], timeout_cycle[3], 64) && total_snoops(23) == 0);
    fence(3);
    wait fork;
    check("closed, nothing written", trk_log[23].writes == 0 && trk_log[23].atomics == 0 &&
          total_snoops(23) == 0);
    readmit_all();
    fence_if.limit = TIMEOUT_W'(1024);
    clear_err_ways();

    test = "atomic requester fenced before its operand, line dirty at the owner";
    cache[key(26'h42b, 5)] = CST_UD;
    hang_data[3] = 1'b1;
    fork
      request(28, TOP_ATOMIC, 3, 26'h42b, hit_lookup(FST_U, 8'h20), 1'b1, 1'b1, 6'h08);
    join_none
    wait (trk_log[28].dbids != 0);
    repeat (20) @(posedge clk);
    check("nothing snooped before the operand", total_snoops(28) == 0);
    fence(3);
    wait fork;
    check("owner snooped, dirty line written back as it was",
          snooped(28, SNP_UNIQUE) == 8'h20 && trk_log[28].writes == 1 && trk_log[28].poisoned_writes == 0 &&
          state_of(26'h42b, 5) == CST_I);
    check("no read, no operation, no AtomicData",
          trk_log[28].reads == 0 && trk_log[28].atomic_ops == 0 && trk_log[28].atomics == 0 &&
          trk_log[28].discarded == 0);
    readmit_all();

    test = "atomic requester fenced before its operand, line shared";
    cache[key(26'h42c, 1)] = CST_SC;
    cache[key(26'h42c, 2)] = CST_SC;
    hang_data[3] = 1'b1;
    fork
      request(30, TOP_ATOMIC, 3, 26'h42c, hit_lookup(FST_S, 8'h06), 1'b1, 1'b1, 6'h08);
    join_none
    wait (trk_log[30].dbids != 0);
    repeat (20) @(posedge clk);
    fence(3);
    wait fork;
    check("sharers invalidated, nothing written",
          snooped(30, SNP_INV) == 8'h06 && trk_log[30].writes == 0 && trk_log[30].reads == 0 &&
          state_of(26'h42c, 1) == CST_I && state_of(26'h42c, 2) == CST_I && trk_log[30].atomic_ops == 0);
    readmit_all();

    test = "partial I/O write of a lost line";
    fence(3);
    request(24, TOP_IO_WRITE, NUM_CLUSTERS, 26'h427, hit_lookup(FST_U, 8'h08), 1'b0);
    check("whole line written poisoned, logged",
          trk_log[24].writes == 1 && trk_log[24].poisoned_writes == 1 && !trk_log[24].masked &&
          lost_count(26'h427) == 1 && trk_log[24].wr_resps == 1);
    readmit_all();
    clear_err_ways();

    test = "partial I/O write, owner fenced while snooped";
    cache[key(26'h428, 2)] = CST_UD;
    hang_snoop[2] = 1'b1;
    fork
      request(25, TOP_IO_WRITE, NUM_CLUSTERS + 1, 26'h428, hit_lookup(FST_U, 8'h04), 1'b0);
    join_none
    wait (snoops_seen[25][2] != 0);
    repeat (30) @(posedge clk);
    fence(2);
    wait fork;
    check("whole line written poisoned once, logged",
          trk_log[25].writes == 1 && trk_log[25].poisoned_writes == 1 && !trk_log[25].masked &&
          lost_count(26'h428) == 1 && trk_log[25].reads == 0);
    readmit_all();
    clear_err_ways();

    test = "partial I/O write in an ERR set after a fence, no holder";
    fence(5);
    second_lk[26] = err_lookup(8'h04);
    request(26, TOP_IO_WRITE, NUM_CLUSTERS, 26'h429, err_lookup(8'h04), 1'b0);
    check("whole line written poisoned, logged",
          trk_log[26].writes == 1 && trk_log[26].poisoned_writes == 1 && !trk_log[26].masked &&
          lost_count(26'h429) == 1);
    readmit_all();
    clear_err_ways();

    test = "partial I/O write in an ERR set, no fence";
    second_lk[27] = err_lookup(8'h04);
    request(27, TOP_IO_WRITE, NUM_CLUSTERS, 26'h42a, err_lookup(8'h04), 1'b0);
    check("masked write, not poisoned",
          trk_log[27].writes == 1 && trk_log[27].poisoned_writes == 0 && trk_log[27].masked &&
          lost_count(26'h42a) == 0);

    test                     = "victim whose owner is fenced while snooped";
    cache[key(26'h7_8000 | 26'h42d, 4)] = CST_UD;
    hang_snoop[4]            = 1'b1;
    lk                       = '0;
    lk.victim_valid          = 1'b1;
    lk.victim_way            = 3'd5;
    lk.victim_entry.tag      = 14'h78;
    lk.victim_entry.state    = FST_U;
    lk.victim_entry.presence = 8'h10;
    request(29, TOP_READ_SHARED, 1, 26'h42d, lk);
    wait (snoops_seen[VICTIM_TRK][4] != 0);
    repeat (30) @(posedge clk);
    check("victim waits for the owner", !trk_log[VICTIM_TRK].closed);
    fence(4);
    repeat (100) @(posedge clk);
    check("victim wrote the line poisoned, logged, closed",
          trk_log[VICTIM_TRK].writes == 1 && trk_log[VICTIM_TRK].poisoned_writes == 1 &&
          lost_count(26'h7_8000 | 26'h42d) == 1 && trk_log[VICTIM_TRK].closed);
    readmit_all();
  endtask

  initial begin
    passed              = 0;
    failed              = 0;
    pipe                = new(1);
    forwards            = 0;
    rst_n               = 1'b0;
    alloc_if.valid      = 1'b0;
    alloc_if.f0_ready   = 1'b0;
    alloc_if.trk        = '0;
    alloc_if.req        = '0;
    f2_if.valid         = 1'b0;
    f2_if.lk            = '0;
    trk_if.waiting      = '0;
    trk_if.open         = '0;
    trk_if.entry        = '0;
    trk_if.int_free_trk = TRK_W'(VICTIM_TRK);
    trk_if.reclaim_valid = 1'b0;
    trk_if.reclaim_trk   = '0;
    trk_if.reclaim_line  = '0;
    fence_if.limit       = TIMEOUT_W'(1024);
    fence_if.fenced      = '0;
    fence_if.fence_now   = '0;
    walk_if.clear_start  = 1'b0;
    walk_if.clear_busy   = 1'b0;
    walk_if.clear_pass   = 1'b0;
    hang_snoop           = '0;
    hang_ack             = '0;
    hang_data            = '0;
    fenced_tb            = '0;
    proxy_next           = '0;
    cycle                = 0;
    broadcasts           = 0;
    relook_seen          = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      fwd_beats_sent[c] = 0;
      timeouts[c]       = 0;
      timeout_cycle[c]  = 0;
    end
    sent_pending        = '0;
    hold_sent           = '0;
    wdata_pending       = '0;
    taken_pending       = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      credit_owed[c] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      credit_owed[c] = SNP_CREDITS;
    end
    directed();
    recovery();
    clear_passes();
    merged_sent();
    atomic_recovery();
    races();
    load();
    repeat (20) @(posedge clk);
    check("no snoop left", snp_if.pending == '0);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
