// I/O bridge against AXI masters, a behavioral home with its line buffer, and a golden memory.
module tb_io_bridge #(
    parameter int unsigned NUM_IO_PORTS = 2
);
  import eh_pkg::*;

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned LINE_BYTES = 1 << OFFSET_W;
  localparam int unsigned PAGE_LINES = 64;  // a 4 KiB page, which no burst crosses
  localparam int unsigned LINES = 8 * PAGE_LINES;
  localparam int unsigned FIRST_AGENT = NUM_AGENTS - NUM_IO_PORTS;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] BURST_FIXED = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [1:0] BURST_WRAP = 2'b10;

  // CLOCK, RESET AND PORTS
  logic                                  clk;
  logic                                  rst_n;
  logic                                  init_done;

  logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] awid;
  logic [NUM_IO_PORTS-1:0][  ADDR_W-1:0] awaddr;
  logic [NUM_IO_PORTS-1:0][         7:0] awlen;
  logic [NUM_IO_PORTS-1:0][         2:0] awsize;
  logic [NUM_IO_PORTS-1:0][         1:0] awburst;
  logic [NUM_IO_PORTS-1:0]               awlock;
  logic [NUM_IO_PORTS-1:0][         3:0] awcache;
  logic [NUM_IO_PORTS-1:0][         2:0] awprot;
  logic [NUM_IO_PORTS-1:0]               awvalid;
  logic [NUM_IO_PORTS-1:0]               awready;
  logic [NUM_IO_PORTS-1:0][  DATA_W-1:0] wdata;
  logic [NUM_IO_PORTS-1:0][  STRB_W-1:0] wstrb;
  logic [NUM_IO_PORTS-1:0]               wlast;
  logic [NUM_IO_PORTS-1:0]               wvalid;
  logic [NUM_IO_PORTS-1:0]               wready;
  logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] bid;
  logic [NUM_IO_PORTS-1:0][         1:0] bresp;
  logic [NUM_IO_PORTS-1:0]               bvalid;
  logic [NUM_IO_PORTS-1:0]               bready;
  logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] arid;
  logic [NUM_IO_PORTS-1:0][  ADDR_W-1:0] araddr;
  logic [NUM_IO_PORTS-1:0][         7:0] arlen;
  logic [NUM_IO_PORTS-1:0][         2:0] arsize;
  logic [NUM_IO_PORTS-1:0][         1:0] arburst;
  logic [NUM_IO_PORTS-1:0]               arlock;
  logic [NUM_IO_PORTS-1:0][         3:0] arcache;
  logic [NUM_IO_PORTS-1:0][         2:0] arprot;
  logic [NUM_IO_PORTS-1:0]               arvalid;
  logic [NUM_IO_PORTS-1:0]               arready;
  logic [NUM_IO_PORTS-1:0][AXI_ID_W-1:0] rid;
  logic [NUM_IO_PORTS-1:0][  DATA_W-1:0] rdata;
  logic [NUM_IO_PORTS-1:0][         1:0] rresp;
  logic [NUM_IO_PORTS-1:0]               rlast;
  logic [NUM_IO_PORTS-1:0]               rvalid;
  logic [NUM_IO_PORTS-1:0]               rready;

  eh_io_if #(.NUM_IO_PORTS(NUM_IO_PORTS)) io_if ();
  eh_lb_wr_if lbw_if ();
  eh_lb_rd_if lbr_if ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  eh_io_bridge #(
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .io        (io_if.bridge),
      .lbw       (lbw_if.writer),
      .lbr       (lbr_if.reader),
      .io_awid   (awid),
      .io_awaddr (awaddr),
      .io_awlen  (awlen),
      .io_awsize (awsize),
      .io_awburst(awburst),
      .io_awlock (awlock),
      .io_awcache(awcache),
      .io_awprot (awprot),
      .io_awvalid(awvalid),
      .io_awready(awready),
      .io_wdata  (wdata),
      .io_wstrb  (wstrb),
      .io_wlast  (wlast),
      .io_wvalid (wvalid),
      .io_wready (wready),
      .io_bid    (bid),
      .io_bresp  (bresp),
      .io_bvalid (bvalid),
      .io_bready (bready),
      .io_arid   (arid),
      .io_araddr (araddr),
      .io_arlen  (arlen),
      .io_arsize (arsize),
      .io_arburst(arburst),
      .io_arlock (arlock),
      .io_arcache(arcache),
      .io_arprot (arprot),
      .io_arvalid(arvalid),
      .io_arready(arready),
      .io_rid    (rid),
      .io_rdata  (rdata),
      .io_rresp  (rresp),
      .io_rlast  (rlast),
      .io_rvalid (rvalid),
      .io_rready (rready)
  );

  // CHECK BOOKKEEPING
  int checks;
  int failures;

  function automatic void check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      failures++;
      $error("%s", what);
    end
  endfunction

  // MEMORY
  // The home's memory and the masters' golden copy start from the same pattern. Some beats start
  // poisoned, and writes to some lines fail, by fixed rules of this testbench.
  logic [DATA_W-1:0] mem_data   [int];
  bit                mem_poison [int];
  logic [DATA_W-1:0] gold_data  [int];
  bit                gold_poison[int];

  function automatic logic [DATA_W-1:0] initial_data(int unsigned line, int unsigned beat);
    return {4{32'(line * 7919 + beat * 104729 + 32'h1234_5678)}};
  endfunction

  function automatic bit initial_poison(int unsigned line, int unsigned beat);
    return ((line * 4 + beat) % 23) == 5;
  endfunction

  function automatic bit write_fails(int unsigned line);
    return (line % 7) == 3;
  endfunction

  function automatic logic [DATA_W-1:0] mem_read(int unsigned line, int unsigned beat,
                                                 output bit poison);
    int key = line * 4 + beat;
    poison = mem_poison.exists(key) ? mem_poison[key] : initial_poison(line, beat);
    return mem_data.exists(key) ? mem_data[key] : initial_data(line, beat);
  endfunction

  function automatic logic [DATA_W-1:0] gold_read(int unsigned line, int unsigned beat,
                                                  output bit poison);
    int key = line * 4 + beat;
    poison = gold_poison.exists(key) ? gold_poison[key] : initial_poison(line, beat);
    return gold_data.exists(key) ? gold_data[key] : initial_data(line, beat);
  endfunction

  // MASTER SIDE
  typedef struct {
    int unsigned id;
    int unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    bit          legal;
    int unsigned line;
    int unsigned lines;
  } cmd_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit                last;
  } wbeat_t;

  typedef struct {
    cmd_t        cmd;
    logic [1:0]  resp;
    int unsigned beat;  // next R beat
  } txn_t;

  typedef struct {
    int unsigned line;
    int unsigned id;
  } line_req_t;

  cmd_t aw_queue[NUM_IO_PORTS][$];
  wbeat_t w_queue[NUM_IO_PORTS][$];
  cmd_t ar_queue[NUM_IO_PORTS][$];
  txn_t b_expect[NUM_IO_PORTS][IDS][$];
  txn_t r_expect[NUM_IO_PORTS][IDS][$];
  line_req_t wreq_expect[NUM_IO_PORTS][$];
  line_req_t rreq_expect[NUM_IO_PORTS][$];
  int write_busy[int];  // lines with a write in flight
  int read_busy[int];  // lines with a read in flight
  logic [DATA_W-1:0] wr_data[int];  // data of the write in flight, per line and beat
  bit wr_poison[int];
  int unsigned open_txns[NUM_IO_PORTS];
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned errors_done;
  bit generate_on;
  bit aw_fire[NUM_IO_PORTS];  // handshakes of the last rising edge
  bit w_fire[NUM_IO_PORTS];
  bit ar_fire[NUM_IO_PORTS];
  int unsigned ready_bias;  // percent of cycles with RREADY and BREADY high

  function automatic bit lines_free(int unsigned line, int unsigned lines, bit write);
    for (int unsigned l = line; l < line + lines; l++) begin
      if (write_busy.exists(l)) return 0;
      if (write && read_busy.exists(l)) return 0;
    end
    return 1;
  endfunction

  function automatic int unsigned pick_lines();
    int unsigned roll = $urandom_range(99);
    if (roll < 50) return 1;
    if (roll < 85) return $urandom_range(4, 2);
    if (roll < 97) return $urandom_range(16, 5);
    return PAGE_LINES;
  endfunction

  function automatic int unsigned pick_id();
    return ($urandom_range(3) == 0) ? $urandom_range(IDS - 1) : $urandom_range(2);
  endfunction

  // a shape the bridge answers SLVERR, each legal in AXI4
  function automatic cmd_t illegal_cmd(int unsigned id);
    cmd_t        c;
    int unsigned line = $urandom_range(LINES - 2);
    c.id    = id;
    c.legal = 0;
    c.line  = line;
    c.lines = 0;
    case ($urandom_range(
        4
    ))
      0: begin  // narrow INCR inside one line
        c.size  = 2;
        c.burst = BURST_INCR;
        c.len   = $urandom_range(15);
        c.addr  = line * LINE_BYTES;
      end
      1: begin  // full width but starting inside a line
        c.size  = 4;
        c.burst = BURST_INCR;
        c.len   = 3;
        c.addr  = line * LINE_BYTES + 16 * $urandom_range(3, 1);
        if ((line % PAGE_LINES) == PAGE_LINES - 1) c.addr -= LINE_BYTES;
      end
      2: begin  // part of a line
        c.size  = 4;
        c.burst = BURST_INCR;
        c.len   = 4 * $urandom_range(3) + $urandom_range(2);
        c.addr  = (line - (line % PAGE_LINES)) * LINE_BYTES;
      end
      3: begin
        c.size  = 4;
        c.burst = BURST_WRAP;
        c.len   = 3;
        c.addr  = line * LINE_BYTES + 16 * $urandom_range(3);
      end
      default: begin
        c.size  = 4;
        c.burst = BURST_FIXED;
        c.len   = $urandom_range(3);
        c.addr  = line * LINE_BYTES;
      end
    endcase
    return c;
  endfunction

  function automatic void new_write(int p);
    cmd_t c;
    txn_t t;
    bit   partial = 0;
    bit   failed = 0;
    if ($urandom_range(9) == 0) begin
      c = illegal_cmd(pick_id());
    end else begin
      c.lines = pick_lines();
      c.line = $urandom_range(LINES / PAGE_LINES - 1) * PAGE_LINES +
          $urandom_range(PAGE_LINES - c.lines);
      if (!lines_free(c.line, c.lines, 1)) return;
      c.id    = pick_id();
      c.legal = 1;
      c.size  = 4;
      c.burst = BURST_INCR;
      c.len   = c.lines * BEATS - 1;
      c.addr  = c.line * LINE_BYTES;
    end
    for (int unsigned n = 0; n <= c.len; n++) begin
      wbeat_t b;
      b.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      b.strb = '1;
      if (c.legal && $urandom_range(39) == 0) b.strb = STRB_W'($urandom());
      if (!c.legal && c.size != 4) b.strb = STRB_W'($urandom());
      b.last = (n == c.len);
      w_queue[p].push_back(b);
      if (c.legal) begin
        int key = (c.line + n / BEATS) * BEATS + n % BEATS;
        wr_data[key]   = b.data;
        wr_poison[key] = (b.strb != '1);
        partial |= (b.strb != '1);
      end
    end
    for (int unsigned l = c.line; c.legal && l < c.line + c.lines; l++) begin
      write_busy[l] = 1;
      failed |= write_fails(l);
      wreq_expect[p].push_back('{line: l, id: c.id});
    end
    t.cmd  = c;
    t.resp = (!c.legal || partial || failed) ? SLVERR : OKAY;
    t.beat = 0;
    b_expect[p][c.id].push_back(t);
    aw_queue[p].push_back(c);
    open_txns[p]++;
  endfunction

  function automatic void new_read(int p);
    cmd_t c;
    txn_t t;
    if ($urandom_range(9) == 0) begin
      c = illegal_cmd(pick_id());
    end else begin
      c.lines = pick_lines();
      c.line = $urandom_range(LINES / PAGE_LINES - 1) * PAGE_LINES +
          $urandom_range(PAGE_LINES - c.lines);
      if (!lines_free(c.line, c.lines, 0)) return;
      c.id    = pick_id();
      c.legal = 1;
      c.size  = 4;
      c.burst = BURST_INCR;
      c.len   = c.lines * BEATS - 1;
      c.addr  = c.line * LINE_BYTES;
    end
    for (int unsigned l = c.line; c.legal && l < c.line + c.lines; l++) begin
      read_busy[l] = read_busy.exists(l) ? read_busy[l] + 1 : 1;
      rreq_expect[p].push_back('{line: l, id: c.id});
    end
    t.cmd  = c;
    t.resp = OKAY;
    t.beat = 0;
    r_expect[p][c.id].push_back(t);
    ar_queue[p].push_back(c);
    open_txns[p]++;
  endfunction

  // a write's lines reach the golden copy with its B response, unless the home failed them
  function automatic void commit_write(txn_t t);
    for (int unsigned l = t.cmd.line; l < t.cmd.line + t.cmd.lines; l++) begin
      for (int unsigned b = 0; b < BEATS; b++) begin
        int key = l * BEATS + b;
        if (!write_fails(l)) begin
          gold_data[key]   = wr_data[key];
          gold_poison[key] = wr_poison[key];
        end
        wr_data.delete(key);
        wr_poison.delete(key);
      end
      write_busy.delete(l);
    end
  endfunction

  function automatic void release_read(txn_t t);
    for (int unsigned l = t.cmd.line; l < t.cmd.line + t.cmd.lines; l++) begin
      if (read_busy[l] == 1) read_busy.delete(l);
      else read_busy[l]--;
    end
  endfunction

  // master handshakes and response checks at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_IO_PORTS; p++) begin
        aw_fire[p] = awvalid[p] && awready[p];
        w_fire[p]  = wvalid[p] && wready[p];
        ar_fire[p] = arvalid[p] && arready[p];
        if (aw_fire[p]) void'(aw_queue[p].pop_front());
        if (w_fire[p]) void'(w_queue[p].pop_front());
        if (ar_fire[p]) void'(ar_queue[p].pop_front());

        if (bvalid[p] && bready[p]) begin
          if (b_expect[p][bid[p]].size() == 0) begin
            check(0, $sformatf("port %0d: B for ID %0d with no write open", p, bid[p]));
          end else begin
            automatic txn_t t = b_expect[p][bid[p]].pop_front();
            check(bresp[p] == t.resp, $sformatf(
                  "port %0d ID %0d line 0x%0x: BRESP %0d, expected %0d",
                  p,
                  bid[p],
                  t.cmd.line,
                  bresp[p],
                  t.resp
                  ));
            if (t.cmd.legal) commit_write(t);
            if (t.resp == OKAY) writes_done++;
            else errors_done++;
            open_txns[p]--;
          end
        end

        if (rvalid[p] && rready[p]) begin
          if (r_expect[p][rid[p]].size() == 0) begin
            check(0, $sformatf("port %0d: R for ID %0d with no read open", p, rid[p]));
          end else begin
            automatic txn_t t = r_expect[p][rid[p]][0];
            automatic bit   last = (t.beat == t.cmd.len);
            check(rlast[p] == last, $sformatf(
                  "port %0d ID %0d: RLAST %0d on beat %0d of %0d",
                  p,
                  rid[p],
                  rlast[p],
                  t.beat,
                  t.cmd.len + 1
                  ));
            if (t.cmd.legal) begin
              automatic bit poison;
              automatic
              logic [DATA_W-1:0]
              data = gold_read(
                  t.cmd.line + t.beat / BEATS, t.beat % BEATS, poison
              );
              check(rdata[p] == data && rresp[p] == (poison ? SLVERR : OKAY), $sformatf(
                    "port %0d ID %0d line 0x%0x beat %0d: data %h resp %0d, expected %h resp %0d",
                    p,
                    rid[p],
                    t.cmd.line + t.beat / BEATS,
                    t.beat % BEATS,
                    rdata[p],
                    rresp[p],
                    data,
                    poison ? SLVERR : OKAY
                    ));
            end else begin
              check(rresp[p] == SLVERR, $sformatf(
                    "port %0d ID %0d: RRESP %0d for a shape answered SLVERR", p, rid[p], rresp[p]));
            end
            r_expect[p][rid[p]][0].beat++;
            if (last) begin
              void'(r_expect[p][rid[p]].pop_front());
              if (t.cmd.legal) begin
                release_read(t);
                reads_done++;
              end else begin
                errors_done++;
              end
              open_txns[p]--;
            end
          end
        end
      end
    end
  end

  // master drive at the falling edge
  always @(negedge clk) begin
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      if (!rst_n) begin
        aw_fire[p] = 1'b0;
        w_fire[p]  = 1'b0;
        ar_fire[p] = 1'b0;
        awvalid[p] = 1'b0;
        wvalid[p]  = 1'b0;
        arvalid[p] = 1'b0;
        bready[p]  = 1'b0;
        rready[p]  = 1'b0;
      end else begin
        if (generate_on && open_txns[p] < 24 && $urandom_range(99) < 30) begin
          if ($urandom_range(1)) new_write(p);
          else new_read(p);
        end

        // a valid stays up until its handshake
        if (!awvalid[p] || aw_fire[p]) begin
          awvalid[p] = aw_queue[p].size() > 0 && $urandom_range(99) < 70;
          if (aw_queue[p].size() > 0) begin
            awid[p]    = AXI_ID_W'(aw_queue[p][0].id);
            awaddr[p]  = ADDR_W'(aw_queue[p][0].addr);
            awlen[p]   = 8'(aw_queue[p][0].len);
            awsize[p]  = 3'(aw_queue[p][0].size);
            awburst[p] = 2'(aw_queue[p][0].burst);
            awlock[p]  = 1'($urandom());
            awcache[p] = 4'($urandom());
            awprot[p]  = 3'($urandom());
          end
        end
        if (!wvalid[p] || w_fire[p]) begin
          wvalid[p] = w_queue[p].size() > 0 && $urandom_range(99) < 80;
          if (w_queue[p].size() > 0) begin
            wdata[p] = w_queue[p][0].data;
            wstrb[p] = w_queue[p][0].strb;
            wlast[p] = w_queue[p][0].last;
          end
        end
        if (!arvalid[p] || ar_fire[p]) begin
          arvalid[p] = ar_queue[p].size() > 0 && $urandom_range(99) < 70;
          if (ar_queue[p].size() > 0) begin
            arid[p]    = AXI_ID_W'(ar_queue[p][0].id);
            araddr[p]  = ADDR_W'(ar_queue[p][0].addr);
            arlen[p]   = 8'(ar_queue[p][0].len);
            arsize[p]  = 3'(ar_queue[p][0].size);
            arburst[p] = 2'(ar_queue[p][0].burst);
            arlock[p]  = 1'($urandom());
            arcache[p] = 4'($urandom());
            arprot[p]  = 3'($urandom());
          end
        end
        bready[p] = $urandom_range(99) < ready_bias;
        rready[p] = $urandom_range(99) < ready_bias;
      end
    end
  end

  // HOME SIDE
  typedef enum {
    TRK_FREE,
    TRK_READ_WAIT,
    TRK_READ_READY,
    TRK_WRITE,
    TRK_CLOSING
  } trk_state_e;

  typedef struct {
    trk_state_e  state;
    int          port;
    int unsigned line;
    int unsigned id;
    int          delay;
    bit          ordered;
    bit          data_done;
    bit [3:0]    beats;
  } trk_t;

  trk_t trk[NUM_TRK];
  logic [DATA_W-1:0] slot_data[NUM_TRK][BEATS];
  bit slot_poison[NUM_TRK][BEATS];
  trk_req_t ingress_q[NUM_IO_PORTS][$];
  int unsigned port_trackers[NUM_IO_PORTS];
  int unsigned unordered[NUM_IO_PORTS][IDS];  // writes not yet ordered, per ID
  bit lbr_pipe[LB_RD_LAT];
  int unsigned lbr_pipe_trk[LB_RD_LAT];
  int unsigned lbr_pipe_beat[LB_RD_LAT];
  int unsigned lb_beats_read[NUM_TRK];
  int unsigned port_lines[NUM_IO_PORTS];  // requests sent and not yet answered by the home
  int unsigned port_lines_max;

  function automatic void home_reset();
    for (int t = 0; t < NUM_TRK; t++) begin
      trk[t].state     = TRK_FREE;
      lb_beats_read[t] = 0;
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      ingress_q[p].delete();
      port_trackers[p] = 0;
      port_lines[p]    = 0;
      for (int i = 0; i < IDS; i++) unordered[p][i] = 0;
    end
    for (int s = 0; s < LB_RD_LAT; s++) lbr_pipe[s] = 0;
  endfunction

  // bridge outputs at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_IO_PORTS; p++) begin
        if (io_if.req_valid[p] && io_if.req_ready[p]) begin
          automatic trk_req_t r = io_if.req[p];
          automatic line_req_t want;
          automatic bit write = (r.op == TOP_IO_WRITE);
          check(r.op == TOP_IO_WRITE || r.op == TOP_IO_READ, $sformatf(
                "port %0d: request op %0d", p, r.op));
          check(r.agent == AGENT_W'(FIRST_AGENT + p) && r.io_full && r.addr[OFFSET_W-1:0] == 0,
                $sformatf(
                "port %0d: request agent %0d full %0d addr 0x%0x", p, r.agent, r.io_full, r.addr));
          if (write ? wreq_expect[p].size() == 0 : rreq_expect[p].size() == 0) begin
            check(0, $sformatf(
                  "port %0d: unexpected %s request for line 0x%0x",
                  p,
                  write ? "write" : "read",
                  line_of(
                      r.addr
                  )
                  ));
          end else begin
            want = write ? wreq_expect[p].pop_front() : rreq_expect[p].pop_front();
            check(line_of(r.addr) == want.line && r.txn_id == TXN_W'(want.id), $sformatf(
                  "port %0d: %s request line 0x%0x ID %0d, expected line 0x%0x ID %0d",
                  p,
                  write ? "write" : "read",
                  line_of(
                      r.addr
                  ),
                  r.txn_id,
                  want.line,
                  want.id
                  ));
          end
          if (write) begin
            check(
                unordered[p][r.txn_id] == 0, $sformatf(
                "port %0d: write request of ID %0d before the previous one was ordered", p, r.txn_id
                ));
            unordered[p][r.txn_id]++;
          end
          ingress_q[p].push_back(r);
          port_lines[p]++;
          if (port_lines[p] > port_lines_max) port_lines_max = port_lines[p];
          check(port_lines[p] <= IO_PORT_TRK, $sformatf(
                "port %0d: %0d line requests open", p, port_lines[p]));
        end
      end

      if (lbw_if.valid && lbw_if.ready) begin
        automatic int t = lbw_if.trk;
        check(trk[t].state == TRK_WRITE && !trk[t].beats[lbw_if.beat] && !trk[t].data_done,
              $sformatf(
              "line buffer write to tracker %0d beat %0d in state %s beats %b",
              t,
              lbw_if.beat,
              trk[t].state.name(),
              trk[t].beats
              ));
        slot_data[t][lbw_if.beat]   = lbw_if.data;
        slot_poison[t][lbw_if.beat] = lbw_if.poison;
        trk[t].beats[lbw_if.beat]   = 1'b1;
      end

      for (int t = 0; t < NUM_TRK; t++) begin
        if (io_if.wdata_done[t]) begin
          check(trk[t].state == TRK_WRITE && trk[t].beats == 4'hF && !trk[t].data_done, $sformatf(
                "wdata_done for tracker %0d in state %s beats %b",
                t,
                trk[t].state.name(),
                trk[t].beats
                ));
          trk[t].data_done = 1'b1;
        end
        if (io_if.rdata_taken[t]) begin
          check(trk[t].state == TRK_READ_READY && lb_beats_read[t] == BEATS, $sformatf(
                "rdata_taken for tracker %0d in state %s after %0d beats",
                t,
                trk[t].state.name(),
                lb_beats_read[t]
                ));
          trk[t].state = TRK_CLOSING;
          trk[t].delay = $urandom_range(3);
          port_lines[trk[t].port]--;
        end
      end

      for (int s = LB_RD_LAT - 1; s > 0; s--) begin
        lbr_pipe[s]      = lbr_pipe[s-1];
        lbr_pipe_trk[s]  = lbr_pipe_trk[s-1];
        lbr_pipe_beat[s] = lbr_pipe_beat[s-1];
      end
      lbr_pipe[0] = lbr_if.valid && lbr_if.ready;
      if (lbr_pipe[0]) begin
        check(
            trk[lbr_if.trk].state == TRK_READ_READY, $sformatf(
            "line buffer read of tracker %0d in state %s", lbr_if.trk, trk[lbr_if.trk].state.name()
            ));
        lbr_pipe_trk[0]  = lbr_if.trk;
        lbr_pipe_beat[0] = lbr_if.beat;
        lb_beats_read[lbr_if.trk]++;
      end
    end
  end

  // home drive at the falling edge: allocation, engine events and line buffer answers
  always @(negedge clk) begin
    io_if.alloc_valid = '0;
    io_if.ordered     = '0;
    io_if.wr_resp     = '0;
    io_if.wr_err      = '0;
    if (!rst_n) begin
      home_reset();
      io_if.req_ready   = '0;
      io_if.rdata_ready = '0;
      lbw_if.ready      = 1'b0;
      lbr_if.ready      = 1'b0;
      lbr_if.rvalid     = 1'b0;
    end else begin
      // ingress, in request order per port, with the port limit
      for (int p = 0; p < NUM_IO_PORTS; p++) begin
        io_if.req_ready[p] = $urandom_range(99) < 80;
        if (ingress_q[p].size() > 0 && port_trackers[p] < IO_PORT_TRK && $urandom_range(
                99
            ) < 60) begin
          automatic int free[$];
          for (int t = 0; t < NUM_TRK; t++) if (trk[t].state == TRK_FREE) free.push_back(t);
          if (free.size() > 0) begin
            // the lowest free tracker half of the time, so a tracker is soon reused by the other port
            automatic int t = $urandom_range(1) ? free[0] : free[$urandom_range(free.size()-1)];
            automatic trk_req_t r = ingress_q[p].pop_front();
            trk[t].port = p;
            trk[t].line = line_of(r.addr);
            trk[t].id = r.txn_id;
            trk[t].ordered = 0;
            trk[t].data_done = 0;
            trk[t].beats = '0;
            // now and then a slow one, as a line waiting on a far snoop, so later lines finish first
            trk[t].delay = ($urandom_range(9) == 0) ? $urandom_range(150, 60) :
                $urandom_range(30, 2);
            trk[t].state = (r.op == TOP_IO_WRITE) ? TRK_WRITE : TRK_READ_WAIT;
            lb_beats_read[t] = 0;
            port_trackers[p]++;
            io_if.alloc_valid[p] = 1'b1;
            io_if.alloc_trk[p]   = TRK_W'(t);
          end
        end
      end

      // engine
      for (int t = 0; t < NUM_TRK; t++) begin
        if (trk[t].delay > 0) trk[t].delay--;
        case (trk[t].state)
          TRK_READ_WAIT: begin
            if (trk[t].delay == 0) begin
              for (int b = 0; b < BEATS; b++)
              slot_data[t][b] = mem_read(trk[t].line, b, slot_poison[t][b]);
              trk[t].state = TRK_READ_READY;
            end
          end
          TRK_WRITE: begin
            if (!trk[t].ordered && trk[t].delay < 10 && $urandom_range(3) == 0) begin
              trk[t].ordered   = 1;
              io_if.ordered[t] = 1'b1;
              unordered[trk[t].port][trk[t].id]--;
            end
            if (trk[t].ordered && trk[t].data_done && trk[t].delay == 0) begin
              for (int b = 0; b < BEATS; b++) begin
                automatic int key = trk[t].line * BEATS + b;
                check(wr_data.exists(key
                      ) && slot_data[t][b] == wr_data[key] && slot_poison[t][b] == wr_poison[key],
                      $sformatf(
                      "tracker %0d line 0x%0x beat %0d: slot %h poison %0d, written %h poison %0d",
                      t,
                      trk[t].line,
                      b,
                      slot_data[t][b],
                      slot_poison[t][b],
                      wr_data.exists(
                          key
                      ) ? wr_data[key] : '0,
                      wr_data.exists(
                          key
                      ) ? wr_poison[key] : 0
                      ));
                if (!write_fails(trk[t].line)) begin
                  mem_data[key]   = slot_data[t][b];
                  mem_poison[key] = slot_poison[t][b];
                end
              end
              port_lines[trk[t].port]--;
              io_if.wr_resp[t] = 1'b1;
              io_if.wr_err[t]  = write_fails(trk[t].line);
              trk[t].state     = TRK_CLOSING;
              trk[t].delay     = $urandom_range(2);
            end
          end
          TRK_CLOSING: begin
            if (trk[t].delay == 0) begin
              trk[t].state = TRK_FREE;
              port_trackers[trk[t].port]--;
            end
          end
          default: ;
        endcase
        io_if.rdata_ready[t] = (trk[t].state == TRK_READ_READY);
      end

      // line buffer
      lbw_if.ready  = $urandom_range(99) < 75;
      lbr_if.ready  = $urandom_range(99) < 75;
      lbr_if.rvalid = lbr_pipe[LB_RD_LAT-1];
      if (lbr_pipe[LB_RD_LAT-1]) begin
        lbr_if.rdata   = slot_data[lbr_pipe_trk[LB_RD_LAT-1]][lbr_pipe_beat[LB_RD_LAT-1]];
        lbr_if.rpoison = slot_poison[lbr_pipe_trk[LB_RD_LAT-1]][lbr_pipe_beat[LB_RD_LAT-1]];
      end else begin
        lbr_if.rdata   = 'x;
        lbr_if.rpoison = 1'bx;
      end
    end
  end

  // RESET AND PHASES
  function automatic void master_reset();
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      aw_queue[p].delete();
      w_queue[p].delete();
      ar_queue[p].delete();
      wreq_expect[p].delete();
      rreq_expect[p].delete();
      for (int i = 0; i < IDS; i++) begin
        b_expect[p][i].delete();
        r_expect[p][i].delete();
      end
      open_txns[p] = 0;
    end
    // what the home wrote before the reset is what memory holds now
    gold_data   = mem_data;
    gold_poison = mem_poison;
    write_busy.delete();
    read_busy.delete();
    wr_data.delete();
    wr_poison.delete();
  endfunction

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n     = 1'b0;
    init_done = 1'b0;
    master_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    // masters start at once, before the filter is initialized
    repeat ($urandom_range(20, 3)) @(negedge clk);
    init_done = 1'b1;
  endtask

  function automatic bit all_idle();
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      if (open_txns[p] != 0) return 0;
    end
    for (int t = 0; t < NUM_TRK; t++) begin
      if (trk[t].state != TRK_FREE) return 0;
    end
    return 1;
  endfunction

  initial begin
    int unsigned sva_failures;
    rst_n           = 1'b0;
    init_done       = 1'b0;
    generate_on     = 1'b0;
    ready_bias      = 80;
    checks          = 0;
    failures        = 0;
    writes_done     = 0;
    reads_done      = 0;
    errors_done     = 0;
    port_lines_max  = 0;
    io_if.alloc_trk = '0;
    master_reset();
    home_reset();

    generate_on = 1'b1;
    apply_reset(5);

    // traffic with stretches of response backpressure, and resets in mid-traffic
    for (int phase = 0; phase < 6; phase++) begin
      ready_bias = (phase % 2) ? 30 : 85;
      repeat (5000) @(negedge clk);
      if (phase == 2 || phase == 4) apply_reset($urandom_range(4, 1));
    end

    // drain
    generate_on = 1'b0;
    ready_bias  = 100;
    for (int n = 0; n < 20000 && !all_idle(); n++) @(negedge clk);
    check(all_idle(), "traffic did not drain");
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      check(wreq_expect[p].size() == 0 && rreq_expect[p].size() == 0, $sformatf(
            "port %0d: %0d write and %0d read line requests never came",
            p,
            wreq_expect[p].size(),
            rreq_expect[p].size()
            ));
    end
    check(writes_done > 100 && reads_done > 100 && errors_done > 20, $sformatf(
          "too little traffic: %0d writes, %0d reads, %0d error responses",
          writes_done,
          reads_done,
          errors_done
          ));

    sva_failures = dut.u_io_bridge_sva.failures;
    failures += sva_failures;
    check(port_lines_max == IO_PORT_TRK, $sformatf("a port never had %0d lines open", IO_PORT_TRK));
    $display("%0d writes, %0d reads, %0d error responses, %0d lines open at most", writes_done,
             reads_done, errors_done, port_lines_max);
    if (failures == 0) $display("PASS: tb_io_bridge, %0d checks", checks);
    else $display("FAIL: tb_io_bridge, %0d of %0d checks failed", failures, checks);
    $finish;
  end

  initial begin
    #20ms;
    $error("timeout");
    $display("FAIL: tb_io_bridge, timeout");
    $finish;
  end

endmodule
