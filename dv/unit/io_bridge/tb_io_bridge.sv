// I/O bridge against AXI masters of every burst shape, a behavioral home with its line buffer, and a golden memory.
module tb_io_bridge #(
    parameter int unsigned NUM_IO_PORTS = 2
);
  import eh_pkg::*;

  localparam int unsigned IDS = 1 << AXI_ID_W;
  localparam int unsigned LINE_BYTES = 1 << OFFSET_W;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned PAGES = 8;
  localparam int unsigned FIRST_AGENT = NUM_AGENTS - NUM_IO_PORTS;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned BURST_FIXED = 0;
  localparam int unsigned BURST_INCR = 1;
  localparam int unsigned BURST_WRAP = 2;

  // CLOCK, RESET AND PORTS
  logic                                  clk;
  logic                                  rst_n;
  logic                                  init_done;

  eh_alloc_if init_if ();

  assign init_if.init_done = init_done;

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
  eh_upev_if up_if ();
  eh_mask_if mask_if ();

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  eh_io_bridge #(
      .NUM_IO_PORTS(NUM_IO_PORTS)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init      (init_if.init),
      .io        (io_if.bridge),
      .lbw       (lbw_if.writer),
      .lbr       (lbr_if.reader),
      .up        (up_if.sink),
      .mask      (mask_if.store),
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
  // Bytes are kept by address. The home's memory and the masters' golden copy start from the same
  // pattern; some beats start poisoned and writes to some lines fail, by fixed rules of this testbench.
  logic [7:0] mem_byte   [int];
  bit         mem_poison [int];  // per 16-byte beat, keyed by line * 4 + beat
  logic [7:0] gold_byte  [int];
  bit         gold_poison[int];

  function automatic logic [7:0] initial_byte(int unsigned addr);
    return 8'((addr * 131) ^ (addr >> 7) ^ 8'h5A);
  endfunction

  function automatic bit initial_poison(int unsigned key);
    return (key % 23) == 5;
  endfunction

  function automatic bit write_fails(int unsigned line);
    return (line % 29) == 3;
  endfunction

  function automatic logic [7:0] mem_get(int unsigned addr);
    return mem_byte.exists(addr) ? mem_byte[addr] : initial_byte(addr);
  endfunction

  function automatic bit mem_poisoned(int unsigned key);
    return mem_poison.exists(key) ? mem_poison[key] : initial_poison(key);
  endfunction

  function automatic logic [7:0] gold_get(int unsigned addr);
    return gold_byte.exists(addr) ? gold_byte[addr] : initial_byte(addr);
  endfunction

  function automatic bit gold_poisoned(int unsigned key);
    return gold_poison.exists(key) ? gold_poison[key] : initial_poison(key);
  endfunction

  // BURST MODEL
  // Beat addresses and byte lanes follow the AXI4 rules. Bursts are split into one line request per
  // run of consecutive beats in one line.
  typedef struct {
    int unsigned id;
    int unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned burst;
    bit          legal;
    bit          lock;
  } cmd_t;

  typedef struct {
    int unsigned       line;
    logic [DATA_W-1:0] data [BEATS];  // bytes written, valid under mask
    logic [STRB_W-1:0] mask [BEATS];
  } seg_t;

  function automatic int unsigned beat_addr(cmd_t c, int unsigned n);
    int unsigned bytes = 1 << c.size;
    int unsigned aligned = (c.addr / bytes) * bytes;
    int unsigned span = (c.len + 1) * bytes;
    int unsigned low = (c.addr / span) * span;
    case (c.burst)
      BURST_FIXED: return c.addr;
      BURST_WRAP: return low + ((c.addr - low + n * bytes) % span);
      default: return (n == 0) ? c.addr : aligned + n * bytes;
    endcase
  endfunction

  function automatic logic [STRB_W-1:0] beat_lanes(cmd_t c, int unsigned n);
    int unsigned addr = beat_addr(c, n);
    int unsigned bytes = 1 << c.size;
    int unsigned top = (addr / bytes) * bytes + bytes - 1;
    logic [STRB_W-1:0] lanes = '0;
    for (int unsigned a = addr; a <= top; a++) lanes[a%STRB_W] = 1'b1;
    return lanes;
  endfunction

  function automatic bit cmd_legal(cmd_t c);
    int unsigned bytes = 1 << c.size;
    if (c.size > 4 || c.burst > 2) return 0;
    if (c.burst == BURST_FIXED) return c.len < 16;
    if (c.burst == BURST_WRAP)
      return (c.len == 1 || c.len == 3 || c.len == 7 || c.len == 15) && (c.addr % bytes) == 0;
    return ((c.addr / bytes) * bytes) % PAGE_BYTES + (c.len + 1) * bytes <= PAGE_BYTES;
  endfunction

  // MASTER SIDE
  typedef struct {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    bit                last;
  } wbeat_t;

  typedef struct {
    cmd_t        cmd;
    seg_t        segs[$];
    logic [1:0]  resp;
    int unsigned beat;  // next R beat
  } txn_t;

  typedef struct {
    int unsigned line;
    int unsigned id;
    bit          full;
    seg_t        seg;
    bit          write;
    bit          repeat_line;  // another line request of the burst has this line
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
  int unsigned open_writes[NUM_IO_PORTS];
  int unsigned open_reads[NUM_IO_PORTS];
  int unsigned most_writes;
  int unsigned most_reads;
  int unsigned writes_done;
  int unsigned reads_done;
  int unsigned errors_done;
  int unsigned partial_lines;
  int unsigned merged_lines;
  int unsigned shapes_done[3][5];  // burst type and size of served bursts
  bit generate_on;
  bit aw_fire[NUM_IO_PORTS];
  bit w_fire[NUM_IO_PORTS];
  bit ar_fire[NUM_IO_PORTS];
  int unsigned ready_bias;  // percent of cycles with RREADY and BREADY high
  int unsigned valid_bias;  // percent of cycles a waiting AW, W or AR is shown

  // owner data given to a line by the home model, for the golden copy at B
  logic [7:0] owner_byte[int];
  bit owner_poison[int];

  function automatic int unsigned pick_id();
    return ($urandom_range(3) == 0) ? $urandom_range(IDS - 1) : $urandom_range(2);
  endfunction

  function automatic cmd_t random_cmd();
    cmd_t        c;
    int unsigned roll = $urandom_range(99);
    int unsigned page = $urandom_range(PAGES - 1) * PAGE_BYTES;
    c.id   = pick_id();
    c.lock = ($urandom_range(7) == 0);
    c.size = $urandom_range(4);
    if (roll < 25) c.size = 4;
    if (roll < 50) begin
      c.burst = BURST_INCR;
      c.len   = ($urandom_range(9) == 0) ? $urandom_range(255) : $urandom_range(15);
      if ($urandom_range(3) == 0) c.len = 4 * $urandom_range(4, 1) - 1;
    end else if (roll < 70) begin
      c.burst = BURST_WRAP;
      c.len   = (2 << $urandom_range(3)) - 1;
    end else if (roll < 82) begin
      c.burst = BURST_FIXED;
      c.len   = $urandom_range(15);
    end else begin
      c.burst = BURST_INCR;
      c.len   = $urandom_range(31);
    end
    c.addr = page + $urandom_range(PAGE_BYTES - 1);
    if ($urandom_range(2) == 0) c.addr = (c.addr / LINE_BYTES) * LINE_BYTES;
    if (c.burst == BURST_WRAP) c.addr = (c.addr >> c.size) << c.size;
    // keep INCR inside its page, as AXI4 requires
    if (c.burst == BURST_INCR) begin
      int unsigned bytes = (c.len + 1) << c.size;
      if ((c.addr % PAGE_BYTES) + bytes > PAGE_BYTES) c.addr = page + PAGE_BYTES - bytes;
      if ($urandom_range(1) && c.size > 0) c.addr += $urandom_range((1 << c.size) - 1);
      if (((c.addr >> c.size) << c.size) % PAGE_BYTES + bytes > PAGE_BYTES) c.addr = page;
    end
    c.legal = cmd_legal(c);
    return c;
  endfunction

  // a shape that breaks an AXI4 rule, each answered SLVERR
  function automatic cmd_t broken_cmd();
    cmd_t c;
    c.id   = pick_id();
    c.lock = 0;
    c.addr = $urandom_range(PAGES - 1) * PAGE_BYTES + $urandom_range(PAGE_BYTES - 1);
    case ($urandom_range(5))
      0: begin  // INCR across 4 KiB
        c.burst = BURST_INCR;
        c.size  = $urandom_range(4);
        c.len   = $urandom_range(255, 16);
        c.addr  = (c.addr / PAGE_BYTES) * PAGE_BYTES + PAGE_BYTES - (((c.len + 1) << c.size) / 2);
      end
      1: begin  // WRAP of a length AXI4 does not allow
        c.burst = BURST_WRAP;
        c.size  = $urandom_range(4);
        c.len   = 2 * $urandom_range(7);
        c.addr  = (c.addr >> c.size) << c.size;
      end
      2: begin  // unaligned WRAP
        c.burst = BURST_WRAP;
        c.size  = $urandom_range(4, 1);
        c.len   = 3;
        c.addr  = ((c.addr >> c.size) << c.size) + 1;
      end
      3: begin  // FIXED longer than 16 beats
        c.burst = BURST_FIXED;
        c.size  = $urandom_range(4);
        c.len   = $urandom_range(31, 16);
      end
      4: begin  // wider than the data bus
        c.burst = BURST_INCR;
        c.size  = $urandom_range(7, 5);
        c.len   = $urandom_range(3);
        c.addr  = (c.addr / PAGE_BYTES) * PAGE_BYTES;
      end
      default: begin  // reserved burst type
        c.burst = 3;
        c.size  = 4;
        c.len   = $urandom_range(7);
      end
    endcase
    c.legal = cmd_legal(c);
    return c;
  endfunction

  function automatic void split(cmd_t c, wbeat_t beats[$], ref seg_t segs[$]);
    segs.delete();
    for (int unsigned n = 0; n <= c.len; n++) begin
      int unsigned addr = beat_addr(c, n);
      int unsigned line = addr / LINE_BYTES;
      int unsigned b = (addr % LINE_BYTES) / STRB_W;
      logic [STRB_W-1:0] bytes;
      if (segs.size() == 0 || segs[$].line != line) begin
        seg_t s;
        s.line = line;
        for (int i = 0; i < BEATS; i++) begin
          s.mask[i] = '0;
          s.data[i] = '0;
        end
        segs.push_back(s);
      end
      if (beats.size() == 0) continue;
      bytes = beats[n].strb & beat_lanes(c, n);
      for (int l = 0; l < STRB_W; l++) begin
        if (bytes[l]) segs[$].data[b][8*l+:8] = beats[n].data[8*l+:8];
      end
      segs[$].mask[b] |= bytes;
    end
  endfunction

  function automatic bit lines_free(seg_t segs[$], bit write);
    foreach (segs[i]) begin
      if (write_busy.exists(segs[i].line)) return 0;
      if (write && read_busy.exists(segs[i].line)) return 0;
    end
    return 1;
  endfunction

  function automatic logic [STRB_W-1:0] random_strb();
    case ($urandom_range(9))
      0, 1, 2, 3, 4: return '1;
      5: return '0;
      6: return STRB_W'(16'h00FF) << (8 * $urandom_range(1));
      default: return STRB_W'($urandom());
    endcase
  endfunction

  function automatic bit full_seg(seg_t s);
    for (int b = 0; b < BEATS; b++) if (s.mask[b] != '1) return 0;
    return 1;
  endfunction

  function automatic void new_write(int p);
    cmd_t   c = ($urandom_range(11) == 0) ? broken_cmd() : random_cmd();
    wbeat_t beats[$];
    seg_t   segs[$];
    txn_t   t;
    bit     sparse = ($urandom_range(3) == 0);
    bit     failed = 0;
    for (int unsigned n = 0; n <= c.len; n++) begin
      wbeat_t b;
      b.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      b.strb = sparse ? random_strb() : '1;
      // strobes off the beat's lanes now and then, which the bridge ignores
      if (!sparse && $urandom_range(3) != 0) b.strb = beat_lanes(c, n);
      b.last = (n == c.len);
      beats.push_back(b);
    end
    if (c.legal) begin
      split(c, beats, segs);
      if (!lines_free(segs, 1)) return;
      foreach (segs[i]) begin
        automatic bit repeat_line = 0;
        foreach (segs[j]) if (j != i && segs[j].line == segs[i].line) repeat_line = 1;
        write_busy[segs[i].line] = 1;
        failed |= write_fails(segs[i].line);
        wreq_expect[p].push_back('{line: segs[i].line, id: c.id, full: full_seg(segs[i]), seg: segs[i],
                                   write: 1, repeat_line: repeat_line});
      end
    end
    foreach (beats[n]) w_queue[p].push_back(beats[n]);
    t.cmd  = c;
    t.segs = segs;
    t.resp = (!c.legal || failed) ? SLVERR : OKAY;
    t.beat = 0;
    b_expect[p][c.id].push_back(t);
    aw_queue[p].push_back(c);
    open_writes[p]++;
  endfunction

  function automatic void new_read(int p);
    cmd_t   c = ($urandom_range(11) == 0) ? broken_cmd() : random_cmd();
    wbeat_t none[$];
    seg_t   segs[$];
    txn_t   t;
    if (c.legal) begin
      split(c, none, segs);
      if (!lines_free(segs, 0)) return;
      foreach (segs[i]) begin
        read_busy[segs[i].line] = read_busy.exists(segs[i].line) ? read_busy[segs[i].line] + 1 : 1;
        rreq_expect[p].push_back('{line: segs[i].line, id: c.id, full: 0, seg: segs[i], write: 0,
                                   repeat_line: 0});
      end
    end
    t.cmd  = c;
    t.segs = segs;
    t.resp = OKAY;
    t.beat = 0;
    r_expect[p][c.id].push_back(t);
    ar_queue[p].push_back(c);
    open_reads[p]++;
  endfunction

  // a write's lines reach the golden copy with its B response, unless the home failed them
  function automatic void commit_write(txn_t t);
    foreach (t.segs[i]) begin
      seg_t s = t.segs[i];
      if (!write_fails(s.line)) begin
        for (int b = 0; b < BEATS; b++) begin
          int key = s.line * BEATS + b;
          bit owned = owner_poison.exists(key);
          for (int l = 0; l < STRB_W; l++) begin
            int unsigned addr = s.line * LINE_BYTES + b * STRB_W + l;
            if (s.mask[b][l]) gold_byte[addr] = s.data[b][8*l+:8];
            else if (owned) gold_byte[addr] = owner_byte[addr];
          end
          if (owned) gold_poison[key] = owner_poison[key] && s.mask[b] != '1;
          else if (s.mask[b] != '0) gold_poison[key] = 0;
        end
      end
      for (int b = 0; b < BEATS; b++) begin
        owner_poison.delete(s.line * BEATS + b);
        for (int l = 0; l < STRB_W; l++) owner_byte.delete(s.line * LINE_BYTES + b * STRB_W + l);
      end
      write_busy.delete(s.line);
    end
  endfunction

  function automatic void release_read(txn_t t);
    foreach (t.segs[i]) begin
      int unsigned l = t.segs[i].line;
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
                  "port %0d ID %0d addr 0x%0x len %0d size %0d burst %0d: BRESP %0d, expected %0d",
                  p, bid[p], t.cmd.addr, t.cmd.len, t.cmd.size, t.cmd.burst, bresp[p], t.resp));
            if (t.cmd.legal) begin
              commit_write(t);
              shapes_done[t.cmd.burst][t.cmd.size]++;
            end
            if (t.resp == OKAY) writes_done++;
            else errors_done++;
            open_writes[p]--;
          end
        end

        if (rvalid[p] && rready[p]) begin
          if (r_expect[p][rid[p]].size() == 0) begin
            check(0, $sformatf("port %0d: R for ID %0d with no read open", p, rid[p]));
          end else begin
            automatic txn_t t = r_expect[p][rid[p]][0];
            automatic bit last = (t.beat == t.cmd.len);
            check(rlast[p] == last, $sformatf("port %0d ID %0d: RLAST %0d on beat %0d of %0d", p,
                                              rid[p], rlast[p], t.beat, t.cmd.len + 1));
            if (t.cmd.legal) begin
              automatic int unsigned addr = beat_addr(t.cmd, t.beat);
              automatic int unsigned key = (addr / LINE_BYTES) * BEATS + (addr % LINE_BYTES) / STRB_W;
              automatic logic [STRB_W-1:0] lanes = beat_lanes(t.cmd, t.beat);
              automatic bit poison = gold_poisoned(key);
              check(rresp[p] == (poison ? SLVERR : OKAY), $sformatf(
                    "port %0d ID %0d addr 0x%0x: RRESP %0d, poison %0d", p, rid[p], addr, rresp[p], poison));
              for (int l = 0; l < STRB_W; l++) begin
                if (lanes[l] && !poison) begin
                  automatic int unsigned a = (addr / STRB_W) * STRB_W + l;
                  check(rdata[p][8*l+:8] == gold_get(a), $sformatf(
                        "port %0d ID %0d beat %0d of 0x%0x size %0d burst %0d: byte 0x%0x is %h, expected %h",
                        p, rid[p], t.beat, t.cmd.addr, t.cmd.size, t.cmd.burst, a, rdata[p][8*l+:8],
                        gold_get(a)));
                end
              end
            end else begin
              check(rresp[p] == SLVERR, $sformatf(
                    "port %0d ID %0d: RRESP %0d for a shape answered SLVERR", p, rid[p], rresp[p]));
            end
            r_expect[p][rid[p]][0].beat++;
            if (last) begin
              void'(r_expect[p][rid[p]].pop_front());
              if (t.cmd.legal) begin
                release_read(t);
                shapes_done[t.cmd.burst][t.cmd.size]++;
                reads_done++;
              end else begin
                errors_done++;
              end
              open_reads[p]--;
            end
          end
        end
      end
    end
  end

  // outstanding bursts as the port sees them, AW or AR accepted and response not yet sent
  int unsigned port_writes[NUM_IO_PORTS];
  int unsigned port_reads[NUM_IO_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      if (!rst_n) begin
        port_writes[p] = 0;
        port_reads[p]  = 0;
      end else begin
        port_writes[p] += (awvalid[p] && awready[p]) - (bvalid[p] && bready[p]);
        port_reads[p] += (arvalid[p] && arready[p]) - (rvalid[p] && rready[p] && rlast[p]);
        check(port_writes[p] <= 4 && port_reads[p] <= 4, $sformatf(
              "port %0d: %0d writes and %0d reads open", p, port_writes[p], port_reads[p]));
        if (port_writes[p] > most_writes) most_writes = port_writes[p];
        if (port_reads[p] > most_reads) most_reads = port_reads[p];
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
        if (generate_on && open_writes[p] + open_reads[p] < 12 && $urandom_range(99) < 30) begin
          if ($urandom_range(1)) new_write(p);
          else new_read(p);
        end

        // a valid stays up until its handshake
        if (!awvalid[p] || aw_fire[p]) begin
          awvalid[p] = aw_queue[p].size() > 0 && $urandom_range(99) < valid_bias;
          if (aw_queue[p].size() > 0) begin
            awid[p]    = AXI_ID_W'(aw_queue[p][0].id);
            awaddr[p]  = ADDR_W'(aw_queue[p][0].addr);
            awlen[p]   = 8'(aw_queue[p][0].len);
            awsize[p]  = 3'(aw_queue[p][0].size);
            awburst[p] = 2'(aw_queue[p][0].burst);
            awlock[p]  = aw_queue[p][0].lock;
            awcache[p] = 4'($urandom());
            awprot[p]  = 3'($urandom());
          end
        end
        if (!wvalid[p] || w_fire[p]) begin
          wvalid[p] = w_queue[p].size() > 0 && $urandom_range(99) < valid_bias;
          if (w_queue[p].size() > 0) begin
            wdata[p] = w_queue[p][0].data;
            wstrb[p] = w_queue[p][0].strb;
            wlast[p] = w_queue[p][0].last;
          end
        end
        if (!arvalid[p] || ar_fire[p]) begin
          arvalid[p] = ar_queue[p].size() > 0 && $urandom_range(99) < valid_bias;
          if (ar_queue[p].size() > 0) begin
            arid[p]    = AXI_ID_W'(ar_queue[p][0].id);
            araddr[p]  = ADDR_W'(ar_queue[p][0].addr);
            arlen[p]   = 8'(ar_queue[p][0].len);
            arsize[p]  = 3'(ar_queue[p][0].size);
            arburst[p] = 2'(ar_queue[p][0].burst);
            arlock[p]  = ar_queue[p][0].lock;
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
    int unsigned age;        // cycles since the allocation
    bit          ordered;
    bit          owner;      // a dirty owner returns the line into the slot before the order
    bit          owner_sent;
    bit          data_done;
    bit [3:0]    beats;
    line_req_t   req;
  } trk_t;

  trk_t trk[NUM_TRK];
  logic [DATA_W-1:0] slot_data[NUM_TRK][BEATS];
  bit slot_poison[NUM_TRK][BEATS];
  logic [DATA_W-1:0] owner_data[NUM_TRK][BEATS];
  bit owner_beat_poison[NUM_TRK][BEATS];
  trk_req_t ingress_q[NUM_IO_PORTS][$];
  line_req_t ingress_want[NUM_IO_PORTS][$];
  int unsigned port_trackers[NUM_IO_PORTS];
  int unsigned unordered[NUM_IO_PORTS][IDS];  // writes not yet ordered, per ID
  bit lbr_pipe[LB_RD_LAT];
  int unsigned lbr_pipe_trk[LB_RD_LAT];
  int unsigned lbr_pipe_beat[LB_RD_LAT];
  int unsigned port_lines[NUM_IO_PORTS];
  int unsigned port_lines_max;

  function automatic void home_reset();
    for (int t = 0; t < NUM_TRK; t++) begin
      trk[t].state = TRK_FREE;
    end
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      ingress_q[p].delete();
      ingress_want[p].delete();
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
          check(r.op == TOP_IO_WRITE || r.op == TOP_IO_READ, $sformatf("port %0d: request op %0d", p, r.op));
          check(r.agent == AGENT_W'(FIRST_AGENT + p) && r.addr[OFFSET_W-1:0] == 0, $sformatf(
                "port %0d: request agent %0d addr 0x%0x", p, r.agent, r.addr));
          if (write ? wreq_expect[p].size() == 0 : rreq_expect[p].size() == 0) begin
            check(0, $sformatf("port %0d: unexpected %s request for line 0x%0x", p,
                               write ? "write" : "read", line_of(r.addr)));
            want.line = line_of(r.addr);
            want.id = r.txn_id;
            want.full = r.io_full;
            want.write = write;
            want.repeat_line = 1;
          end else begin
            want = write ? wreq_expect[p].pop_front() : rreq_expect[p].pop_front();
            check(line_of(r.addr) == want.line && r.txn_id == TXN_W'(want.id) && r.io_full == want.full,
                  $sformatf("port %0d: %s request line 0x%0x ID %0d full %0d, expected line 0x%0x ID %0d full %0d",
                            p, write ? "write" : "read", line_of(r.addr), r.txn_id, r.io_full, want.line,
                            want.id, want.full));
          end
          if (write) begin
            check(unordered[p][r.txn_id] == 0, $sformatf(
                  "port %0d: write request of ID %0d before the previous one was ordered", p, r.txn_id));
            unordered[p][r.txn_id]++;
          end
          ingress_q[p].push_back(r);
          ingress_want[p].push_back(want);
          port_lines[p]++;
          if (port_lines[p] > port_lines_max) port_lines_max = port_lines[p];
          check(port_lines[p] <= IO_PORT_TRK, $sformatf("port %0d: %0d line requests open", p, port_lines[p]));
        end
      end

      if (lbw_if.valid && lbw_if.ready) begin
        automatic int t = lbw_if.trk;
        check(trk[t].state == TRK_WRITE && !trk[t].beats[lbw_if.beat] && !trk[t].data_done
              && (trk[t].req.full || trk[t].ordered), $sformatf(
              "line buffer write to tracker %0d beat %0d in state %s beats %b full %0d ordered %0d", t,
              lbw_if.beat, trk[t].state.name(), trk[t].beats, trk[t].req.full, trk[t].ordered));
        slot_data[t][lbw_if.beat]   = lbw_if.data;
        slot_poison[t][lbw_if.beat] = lbw_if.poison;
        trk[t].beats[lbw_if.beat]   = 1'b1;
      end

      for (int t = 0; t < NUM_TRK; t++) begin
        if (io_if.wdata_done[t]) begin
          check(trk[t].state == TRK_WRITE && trk[t].beats == 4'hF && !trk[t].data_done, $sformatf(
                "wdata_done for tracker %0d in state %s beats %b", t, trk[t].state.name(), trk[t].beats));
          trk[t].data_done = 1'b1;
        end
        if (io_if.rdata_taken[t]) begin
          check(trk[t].state == TRK_READ_READY, $sformatf(
                "rdata_taken for tracker %0d in state %s", t, trk[t].state.name()));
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
        automatic int t = lbr_if.trk;
        check(trk[t].state == TRK_READ_READY || (trk[t].state == TRK_WRITE && trk[t].owner && trk[t].ordered
              && !trk[t].req.full), $sformatf("line buffer read of tracker %0d in state %s", t,
                                                trk[t].state.name()));
        lbr_pipe_trk[0]  = t;
        lbr_pipe_beat[0] = lbr_if.beat;
      end
    end
  end

  // the home's memory write of a finished I/O write line
  function automatic void home_write(int t);
    seg_t s = trk[t].req.seg;
    for (int b = 0; b < BEATS; b++) begin
      automatic int key = trk[t].line * BEATS + b;
      automatic logic [STRB_W-1:0] mask = dut.u_mask.mask_q[t][b];
      check(mask == s.mask[b], $sformatf("tracker %0d line 0x%0x beat %0d: byte mask %h, expected %h", t,
                                         trk[t].line, b, mask, s.mask[b]));
      for (int l = 0; l < STRB_W; l++) begin
        automatic logic [7:0] want = s.mask[b][l] ? s.data[b][8*l+:8] : owner_data[t][b][8*l+:8];
        if (s.mask[b][l] || trk[t].owner) begin
          check(slot_data[t][b][8*l+:8] == want, $sformatf(
                "tracker %0d line 0x%0x beat %0d byte %0d: slot %h, expected %h (owner %0d)", t,
                trk[t].line, b, l, slot_data[t][b][8*l+:8], want, trk[t].owner));
        end
      end
      check(slot_poison[t][b] == (trk[t].owner && owner_beat_poison[t][b] && s.mask[b] != '1), $sformatf(
            "tracker %0d beat %0d: slot poison %0d", t, b, slot_poison[t][b]));
      if (!write_fails(trk[t].line)) begin
        // a partial line without owner data is a masked write, so only the written bytes change
        for (int l = 0; l < STRB_W; l++) begin
          if (trk[t].owner || mask[l]) mem_byte[trk[t].line*LINE_BYTES+b*STRB_W+l] = slot_data[t][b][8*l+:8];
        end
        if (trk[t].owner || mask != '0) mem_poison[key] = slot_poison[t][b];
      end
    end
  endfunction

  // home drive at the falling edge: allocation, engine events and line buffer answers
  always @(negedge clk) begin
    io_if.alloc_valid = '0;
    io_if.ordered     = '0;
    io_if.wr_resp     = '0;
    io_if.wr_err      = '0;
    up_if.dat_valid   = '0;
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
        if (ingress_q[p].size() > 0 && port_trackers[p] < IO_PORT_TRK && $urandom_range(99) < 60) begin
          automatic int free[$];
          for (int t = 0; t < NUM_TRK; t++) if (trk[t].state == TRK_FREE) free.push_back(t);
          if (free.size() > 0) begin
            // the lowest free tracker half of the time, so a tracker is soon reused by the other port
            automatic int t = $urandom_range(1) ? free[0] : free[$urandom_range(free.size()-1)];
            automatic trk_req_t r = ingress_q[p].pop_front();
            trk[t].req = ingress_want[p].pop_front();
            trk[t].port = p;
            trk[t].line = line_of(r.addr);
            trk[t].id = r.txn_id;
            trk[t].ordered = 0;
            trk[t].age = 0;
            trk[t].data_done = 0;
            trk[t].beats = '0;
            trk[t].owner_sent = 0;
            // A partial line may find a dirty owner, unless another line request of its burst has the
            // line: this home model does not chain requests of one line.
            trk[t].owner = (r.op == TOP_IO_WRITE) && !r.io_full && $urandom_range(2) == 0
                           && !trk[t].req.repeat_line;
            if (trk[t].owner) begin
              for (int b = 0; b < BEATS; b++) begin
                owner_data[t][b] = {$urandom(), $urandom(), $urandom(), $urandom()};
                owner_beat_poison[t][b] = $urandom_range(4) == 0;
                owner_poison[trk[t].line*BEATS+b] = owner_beat_poison[t][b];
                for (int l = 0; l < STRB_W; l++)
                  owner_byte[trk[t].line*LINE_BYTES+b*STRB_W+l] = owner_data[t][b][8*l+:8];
              end
              merged_lines++;
            end
            if (r.op == TOP_IO_WRITE && !r.io_full) partial_lines++;
            // now and then a slow one, as a line waiting on a far snoop, so later lines finish first
            trk[t].delay = ($urandom_range(9) == 0) ? $urandom_range(150, 60) : $urandom_range(30, 2);
            trk[t].state = (r.op == TOP_IO_WRITE) ? TRK_WRITE : TRK_READ_WAIT;
            port_trackers[p]++;
            io_if.alloc_valid[p] = 1'b1;
            io_if.alloc_trk[p]   = TRK_W'(t);
          end
        end
      end

      // engine
      for (int t = 0; t < NUM_TRK; t++) begin
        if (trk[t].delay > 0) trk[t].delay--;
        trk[t].age++;
        case (trk[t].state)
          TRK_READ_WAIT: begin
            if (trk[t].delay == 0) begin
              for (int b = 0; b < BEATS; b++) begin
                for (int l = 0; l < STRB_W; l++)
                  slot_data[t][b][8*l+:8] = mem_get(trk[t].line * LINE_BYTES + b * STRB_W + l);
                slot_poison[t][b] = mem_poisoned(trk[t].line * BEATS + b);
              end
              trk[t].state = TRK_READ_READY;
            end
          end
          TRK_WRITE: begin
            // The owner's SnpRespData lands in the slot, and the order follows a cycle later. Neither
            // comes before the lookup, which is at least four cycles after the allocation.
            if (trk[t].age >= 4 && trk[t].owner && !trk[t].owner_sent && !up_if.dat_valid[t%2] && trk[t].delay < 12
                && $urandom_range(3) == 0) begin
              for (int b = 0; b < BEATS; b++) begin
                slot_data[t][b]   = owner_data[t][b];
                slot_poison[t][b] = owner_beat_poison[t][b];
              end
              trk[t].owner_sent = 1;
              up_if.dat_valid[t%2] = 1'b1;
              up_if.dat_hdr[t%2] = '0;
              up_if.dat_hdr[t%2].opcode = DATU_SNP_RESP_DATA;
              up_if.dat_hdr[t%2].htid = TRK_W'(t);
              up_if.dat_hdr[t%2].beat = BEAT_W'(BEATS - 1);
              up_if.dat_hdr[t%2].dirty = 1'b1;
            end else if (trk[t].age >= 4 && !trk[t].ordered && (!trk[t].owner || trk[t].owner_sent)
                         && trk[t].delay < 10
                         && $urandom_range(3) == 0) begin
              trk[t].ordered   = 1;
              io_if.ordered[t] = 1'b1;
              unordered[trk[t].port][trk[t].id]--;
            end
            if (trk[t].ordered && trk[t].data_done && trk[t].delay == 0) begin
              home_write(t);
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
      open_writes[p] = 0;
      open_reads[p]  = 0;
    end
    // what the home wrote before the reset is what memory holds now
    gold_byte   = mem_byte;
    gold_poison = mem_poison;
    write_busy.delete();
    read_busy.delete();
    owner_byte.delete();
    owner_poison.delete();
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
      if (open_writes[p] != 0 || open_reads[p] != 0) return 0;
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
    valid_bias      = 70;
    checks          = 0;
    failures        = 0;
    writes_done     = 0;
    reads_done      = 0;
    errors_done     = 0;
    partial_lines   = 0;
    merged_lines    = 0;
    most_writes     = 0;
    most_reads      = 0;
    port_lines_max  = 0;
    io_if.alloc_trk = '0;
    up_if.rsp_valid = 1'b0;
    up_if.rsp       = '0;
    up_if.rsp_cluster = '0;
    up_if.dat_cluster = '0;
    up_if.dat_hdr   = '0;
    mask_if.trk     = '0;
    mask_if.beat    = '0;
    master_reset();
    home_reset();

    generate_on = 1'b1;
    apply_reset(5);

    // traffic with stretches of backpressure on every channel, and resets in mid-traffic
    for (int phase = 0; phase < 8; phase++) begin
      ready_bias = (phase % 2) ? 30 : 90;
      valid_bias = (phase % 4 < 2) ? 95 : 40;
      repeat (6000) @(negedge clk);
      if (phase == 3 || phase == 6) apply_reset($urandom_range(4, 1));
    end

    // drain
    generate_on = 1'b0;
    ready_bias  = 100;
    valid_bias  = 100;
    for (int n = 0; n < 40000 && !all_idle(); n++) @(negedge clk);
    check(all_idle(), "traffic did not drain");
    for (int p = 0; p < NUM_IO_PORTS; p++) begin
      check(wreq_expect[p].size() == 0 && rreq_expect[p].size() == 0, $sformatf(
            "port %0d: %0d write and %0d read line requests never came", p, wreq_expect[p].size(),
            rreq_expect[p].size()));
    end
    check(writes_done > 100 && reads_done > 100 && errors_done > 20, $sformatf(
          "too little traffic: %0d writes, %0d reads, %0d error responses", writes_done, reads_done,
          errors_done));
    check(partial_lines > 50 && merged_lines > 10, $sformatf(
          "too few partial lines: %0d, merged with owner data %0d", partial_lines, merged_lines));
    for (int b = 0; b < 3; b++) begin
      for (int s = 0; s < 5; s++) begin
        check(shapes_done[b][s] > 0, $sformatf("no burst of type %0d and size %0d served", b, s));
      end
    end
    check(most_writes == 4 && most_reads == 4, $sformatf(
          "a port had at most %0d writes and %0d reads open", most_writes, most_reads));

    sva_failures = dut.u_io_bridge_sva.failures;
    failures += sva_failures;
    check(port_lines_max == IO_PORT_TRK, $sformatf("a port never had %0d lines open", IO_PORT_TRK));
    $display("%0d writes, %0d reads, %0d error responses, %0d partial lines (%0d merged), %0d lines open at most",
             writes_done, reads_done, errors_done, partial_lines, merged_lines, port_lines_max);
    if (failures == 0) $display("PASS: tb_io_bridge, %0d checks", checks);
    else $display("FAIL: tb_io_bridge, %0d of %0d checks failed", failures, checks);
    $finish;
  end

  initial begin
    #50ms;
    $error("timeout");
    $display("FAIL: tb_io_bridge, timeout");
    $finish;
  end

endmodule
