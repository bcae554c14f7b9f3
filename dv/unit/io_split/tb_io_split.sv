// Unit testbench of the I/O split with an AXI4 master and two slice bridge models.

module tb_io_split;
  import eh_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned RESET_AT = 14000;
  localparam int unsigned INIT_CYCLES = 40;
  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned SLICE_BURSTS = 4;  // read and write bursts a slice bridge keeps open
  localparam int unsigned MASTER_BURSTS = 12;  // reads and writes the master keeps open
  localparam logic [XRESP_W-1:0] OKAY = 2'b00;
  localparam logic [XRESP_W-1:0] SLVERR = 2'b10;
  localparam logic [AXBURST_W-1:0] FIXED = 2'b00;
  localparam logic [AXBURST_W-1:0] INCR = 2'b01;
  localparam logic [AXBURST_W-1:0] WRAP = 2'b10;

  typedef struct {
    int unsigned         serial;
    logic [AXI_ID_W-1:0] id;
    axi_ax_t             ax;
  } burst_t;

  typedef struct {
    int unsigned         serial;
    logic [AXI_ID_W-1:0] id;
    int unsigned         len;
    int unsigned beats;
    int unsigned ready_at;
  } slice_burst_t;

  typedef struct {
    int unsigned slice;
    int unsigned left;
  } w_route_t;

  logic clk;
  logic rst_n;
  logic init_done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic    [AXI_ID_W-1:0] io_awid;
  axi_ax_t                io_aw;
  logic                   io_awvalid;
  logic                   io_awready;
  axi_w_t                 io_w;
  logic                   io_wvalid;
  logic                   io_wready;
  logic    [AXI_ID_W-1:0] io_bid;
  logic    [ XRESP_W-1:0] io_bresp;
  logic                   io_bvalid;
  logic                   io_bready;
  logic    [AXI_ID_W-1:0] io_arid;
  axi_ax_t                io_ar;
  logic                   io_arvalid;
  logic                   io_arready;
  logic    [AXI_ID_W-1:0] io_rid;
  axi_r_t                 io_r;
  logic                   io_rvalid;
  logic                   io_rready;

  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_awid;
  axi_ax_t [NUM_SLICES-1:0]               sl_aw;
  logic    [NUM_SLICES-1:0]               sl_awvalid;
  logic    [NUM_SLICES-1:0]               sl_awready;
  axi_w_t  [NUM_SLICES-1:0]               sl_w;
  logic    [NUM_SLICES-1:0]               sl_wvalid;
  logic    [NUM_SLICES-1:0]               sl_wready;
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_bid;
  logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp;
  logic    [NUM_SLICES-1:0]               sl_bvalid;
  logic    [NUM_SLICES-1:0]               sl_bready;
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_arid;
  axi_ax_t [NUM_SLICES-1:0]               sl_ar;
  logic    [NUM_SLICES-1:0]               sl_arvalid;
  logic    [NUM_SLICES-1:0]               sl_arready;
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_rid;
  axi_r_t  [NUM_SLICES-1:0]               sl_r;
  logic    [NUM_SLICES-1:0]               sl_rvalid;
  logic    [NUM_SLICES-1:0]               sl_rready;

  eh_io_split dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .io_awid   (io_awid),
      .io_aw     (io_aw),
      .io_awvalid(io_awvalid),
      .io_awready(io_awready),
      .io_w      (io_w),
      .io_wvalid (io_wvalid),
      .io_wready (io_wready),
      .io_bid    (io_bid),
      .io_bresp  (io_bresp),
      .io_bvalid (io_bvalid),
      .io_bready (io_bready),
      .io_arid   (io_arid),
      .io_ar     (io_ar),
      .io_arvalid(io_arvalid),
      .io_arready(io_arready),
      .io_rid    (io_rid),
      .io_r      (io_r),
      .io_rvalid (io_rvalid),
      .io_rready (io_rready),
      .sl_awid   (sl_awid),
      .sl_aw     (sl_aw),
      .sl_awvalid(sl_awvalid),
      .sl_awready(sl_awready),
      .sl_w      (sl_w),
      .sl_wvalid (sl_wvalid),
      .sl_wready (sl_wready),
      .sl_bid    (sl_bid),
      .sl_bresp  (sl_bresp),
      .sl_bvalid (sl_bvalid),
      .sl_bready (sl_bready),
      .sl_arid   (sl_arid),
      .sl_ar     (sl_ar),
      .sl_arvalid(sl_arvalid),
      .sl_arready(sl_arready),
      .sl_rid    (sl_rid),
      .sl_r      (sl_r),
      .sl_rvalid (sl_rvalid),
      .sl_rready (sl_rready)
  );

  // ---------------------------------------------------------------------------
  // STATE OF THE MASTER, SCOREBOARD AND SLICE MODELS
  // ---------------------------------------------------------------------------
  burst_t       ar_wait     [$];  // bursts the master offers, in order
  burst_t       aw_wait     [$];
  axi_w_t       w_wait      [$];
  int unsigned  io_reads    [NUM_IDS][$];  // serials open at the port per ID, in AR order
  int unsigned  io_writes   [NUM_IDS][$];
  int unsigned  read_slice  [int unsigned];
  int unsigned  read_beats  [int unsigned];  // beats still due at the port
  w_route_t     w_routes    [$];  // port AWs still owed W beats
  burst_t       ar_expected [NUM_SLICES][$];  // taken at the port, not yet at the slice
  burst_t       aw_expected [NUM_SLICES][$];
  axi_w_t       w_expected  [NUM_SLICES][$];
  axi_r_t       r_sent      [int unsigned][$];  // beats a slice returned, per serial
  logic [XRESP_W-1:0] b_sent[int unsigned];

  slice_burst_t slice_reads [NUM_SLICES][$];
  slice_burst_t slice_writes[NUM_SLICES][$];
  slice_burst_t slice_b     [NUM_SLICES][$];

  bit           random_on;
  int unsigned  ask_percent;
  int unsigned  id_range;
  int unsigned  illegal_percent;
  int unsigned  serial;
  int unsigned  reads_open;
  int unsigned  writes_open;
  int unsigned  cycle;
  int unsigned  errors;
  int unsigned  reads_done;
  int unsigned  writes_done;
  int unsigned  r_beats;
  int unsigned  w_beats;
  int unsigned  illegal_bursts;
  int unsigned  id_slice_turns;  // a burst of an ID to the other slice than its last one
  int unsigned  both_r;
  int unsigned  handshakes_before_init;
  int unsigned  resets_done;
  int unsigned  last_slice[2][NUM_IDS];
  bit           slices_ready;  // slices take every address while they hold fewer than their limit
  int unsigned  taken_at    [int unsigned];  // cycle of a burst's handshake at the port, by serial
  int unsigned  delay_of    [int unsigned];  // cycles from the port handshake to the slice handshake
  int unsigned  ar_newest;  // serial after the latest AR at a slice, so port order is kept across slices
  int unsigned  aw_newest;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic reset_models();
    ar_wait.delete();
    aw_wait.delete();
    w_wait.delete();
    for (int id = 0; id < NUM_IDS; id++) begin
      io_reads[id].delete();
      io_writes[id].delete();
    end
    read_slice.delete();
    read_beats.delete();
    taken_at.delete();
    w_routes.delete();
    r_sent.delete();
    b_sent.delete();
    for (int s = 0; s < NUM_SLICES; s++) begin
      ar_expected[s].delete();
      aw_expected[s].delete();
      w_expected[s].delete();
      slice_reads[s].delete();
      slice_writes[s].delete();
      slice_b[s].delete();
    end
    reads_open  = 0;
    writes_open = 0;
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS ON EVERY EDGE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_models();
    end else begin
      // the split may pass a handshake through in its own cycle, in either direction
      watch_port_requests();
      watch_slices();
      watch_port_responses();
    end
    drive_next();
  end

  task automatic watch_port_requests();
    if (!init_done) handshakes_before_init += (io_arvalid && io_arready) + (io_awvalid && io_awready) +
        (io_wvalid && io_wready);

    if (io_arvalid && io_arready) begin
      burst_t burst = ar_wait.pop_front();
      int unsigned s = slice_of(burst.ax.addr);
      ar_expected[s].push_back(burst);
      taken_at[burst.serial] = cycle;
      io_reads[burst.id].push_back(burst.serial);
      read_slice[burst.serial] = s;
      read_beats[burst.serial] = burst.ax.len + 1;
      id_slice_turns += last_slice[0][burst.id] != s;
      last_slice[0][burst.id] = s;
    end

    if (io_awvalid && io_awready) begin
      burst_t burst = aw_wait.pop_front();
      w_route_t route;
      int unsigned s = slice_of(burst.ax.addr);
      aw_expected[s].push_back(burst);
      taken_at[burst.serial] = cycle;
      io_writes[burst.id].push_back(burst.serial);
      route.slice = s;
      route.left  = burst.ax.len + 1;
      w_routes.push_back(route);
      id_slice_turns += last_slice[1][burst.id] != s;
      last_slice[1][burst.id] = s;
    end

    if (io_wvalid && io_wready) begin
      axi_w_t beat = w_wait.pop_front();
      if (w_routes.size() == 0) begin
        fail("W beat taken at the port ahead of its AW");
      end else begin
        w_expected[w_routes[0].slice].push_back(beat);
        w_routes[0].left--;
        if (w_routes[0].left == 0) void'(w_routes.pop_front());
      end
      w_beats++;
    end
  endtask

  task automatic watch_slices();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sl_arvalid[s] && sl_arready[s]) begin
        if (ar_expected[s].size() == 0) begin
          fail($sformatf("slice %0d got an AR the port did not send it", s));
        end else begin
          burst_t burst = ar_expected[s].pop_front();
          slice_burst_t read;
          if (sl_arid[s] !== burst.id || sl_ar[s] !== burst.ax) begin
            fail($sformatf("slice %0d AR ID %0d addr %h, expected ID %0d addr %h", s, sl_arid[s],
                           sl_ar[s].addr, burst.id, burst.ax.addr));
          end
          if (burst.serial < ar_newest) fail($sformatf("AR %0d reached slice %0d after a later AR", burst.serial, s));
          ar_newest = burst.serial + 1;
          delay_of[burst.serial] = cycle - taken_at[burst.serial];
          read.serial   = burst.serial;
          read.id       = burst.id;
          read.len      = burst.ax.len;
          read.beats    = 0;
          read.ready_at = cycle + $urandom_range(1, 12);
          slice_reads[s].push_back(read);
        end
      end

      if (sl_awvalid[s] && sl_awready[s]) begin
        if (aw_expected[s].size() == 0) begin
          fail($sformatf("slice %0d got an AW the port did not send it", s));
        end else begin
          burst_t burst = aw_expected[s].pop_front();
          slice_burst_t write;
          if (sl_awid[s] !== burst.id || sl_aw[s] !== burst.ax) begin
            fail($sformatf("slice %0d AW ID %0d addr %h, expected ID %0d addr %h", s, sl_awid[s],
                           sl_aw[s].addr, burst.id, burst.ax.addr));
          end
          if (burst.serial < aw_newest) fail($sformatf("AW %0d reached slice %0d after a later AW", burst.serial, s));
          aw_newest = burst.serial + 1;
          delay_of[burst.serial] = cycle - taken_at[burst.serial];
          write.serial = burst.serial;
          write.id     = burst.id;
          write.len    = burst.ax.len;
          write.beats  = 0;
          slice_writes[s].push_back(write);
        end
      end

      if (sl_wvalid[s] && sl_wready[s]) begin
        int open = -1;
        for (int i = 0; i < slice_writes[s].size(); i++) begin
          if (slice_writes[s][i].beats <= slice_writes[s][i].len) begin
            open = i;
            break;
          end
        end
        if (w_expected[s].size() == 0 || open < 0) begin
          fail($sformatf("slice %0d got a W beat the port did not send it", s));
        end else begin
          axi_w_t beat = w_expected[s].pop_front();
          if (sl_w[s] !== beat) fail($sformatf("slice %0d W beat differs from the port's", s));
          slice_writes[s][open].beats++;
          if (slice_writes[s][open].beats == slice_writes[s][open].len + 1) begin
            slice_burst_t done = slice_writes[s][open];
            done.ready_at = cycle + $urandom_range(1, 16);
            slice_b[s].push_back(done);
          end
        end
      end

      if (sl_rvalid[s] && sl_rready[s]) begin
        slice_burst_t read = slice_reads[s][0];
        r_sent[read.serial].push_back(sl_r[s]);
        slice_reads[s][0].beats++;
        if (slice_reads[s][0].beats == read.len + 1) void'(slice_reads[s].pop_front());
      end
      both_r += sl_rvalid == '1;

      if (sl_bvalid[s] && sl_bready[s]) begin
        b_sent[slice_b[s][0].serial] = sl_bresp[s];
        for (int i = 0; i < slice_writes[s].size(); i++) begin
          if (slice_writes[s][i].serial == slice_b[s][0].serial) begin
            slice_writes[s].delete(i);
            break;
          end
        end
        void'(slice_b[s].pop_front());
      end
    end
  endtask

  task automatic watch_port_responses();
    if (io_rvalid && io_rready) begin
      if (io_reads[io_rid].size() == 0) begin
        fail($sformatf("R beat for ID %0d with no read open", io_rid));
      end else begin
        int unsigned burst = io_reads[io_rid][0];
        if (r_sent[burst].size() == 0) begin
          fail($sformatf("R beat for ID %0d ahead of the oldest read's data from slice %0d", io_rid,
                         read_slice[burst]));
        end else begin
          axi_r_t beat = r_sent[burst].pop_front();
          if (io_r !== beat) begin
            fail($sformatf("R beat of ID %0d is not the next beat of its oldest read (serial %0d)", io_rid,
                           burst));
          end
          read_beats[burst]--;
          if (read_beats[burst] == 0) begin
            if (!io_r.last) fail("RLAST missing at the port");
            void'(io_reads[io_rid].pop_front());
            r_sent.delete(burst);
            reads_open--;
            reads_done++;
          end
        end
      end
      r_beats++;
    end

    if (io_bvalid && io_bready) begin
      if (io_writes[io_bid].size() == 0) begin
        fail($sformatf("B for ID %0d with no write open", io_bid));
      end else begin
        int unsigned burst = io_writes[io_bid].pop_front();
        if (!b_sent.exists(burst)) fail($sformatf("B for ID %0d ahead of the oldest write's answer", io_bid));
        else if (io_bresp !== b_sent[burst]) fail($sformatf("BRESP of ID %0d differs from the slice's", io_bid));
        b_sent.delete(burst);
        writes_open--;
        writes_done++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // a legal burst mostly, or one that breaks a rule the slice's bridge answers
  function automatic axi_ax_t make_burst(output bit illegal);
    axi_ax_t ax;
    int unsigned page = $urandom_range(63);
    int unsigned kind = $urandom_range(99);
    ax.size  = 3'($urandom_range(4));
    ax.lock  = $urandom_range(9) == 0;
    ax.cache = 4'($urandom());
    ax.prot  = 3'($urandom());
    illegal  = 1'b0;
    if (kind < 55) begin
      int unsigned bytes;
      ax.burst = INCR;
      ax.len   = 8'($urandom_range(15));
      if ($urandom_range(9) == 0) ax.len = 8'($urandom_range(255));
      bytes   = (ax.len + 1) << ax.size;
      ax.addr = {20'(page), 12'($urandom_range(4096 - bytes))};
    end else if (kind < 75) begin
      ax.burst = WRAP;
      ax.len   = 8'((2 << $urandom_range(3)) - 1);
      ax.addr  = {20'(page), 12'($urandom())} & ~((32'(1) << ax.size) - 1);
    end else if (kind < 100 - illegal_percent) begin
      ax.burst = FIXED;
      ax.len   = 8'($urandom_range(15));
      ax.addr  = {20'(page), 12'($urandom())};
    end else begin
      illegal = 1'b1;
      ax.addr = {20'(page), 12'($urandom())};
      case ($urandom_range(5))
        0: begin
          ax.burst = INCR;
          ax.size  = 3'd4;
          ax.len   = 8'd3;
          ax.addr  = {20'(page), 12'hFE0};
        end
        1: begin
          ax.burst = WRAP;
          ax.len   = 8'd2;
        end
        2: begin
          ax.burst = WRAP;
          ax.size  = 3'd2;
          ax.len   = 8'd3;
          ax.addr  = {20'(page), 12'h002};
        end
        3: begin
          ax.burst = FIXED;
          ax.len   = 8'd16;
        end
        4: begin
          ax.burst = INCR;
          ax.size  = 3'd5;
          ax.len   = 8'd1;
        end
        default: begin
          ax.burst = 2'b11;
          ax.len   = 8'($urandom_range(7));
        end
      endcase
    end
    return ax;
  endfunction

  task automatic start_read(input logic [AXI_ID_W-1:0] id, input axi_ax_t ax);
    burst_t burst;
    burst.serial = serial++;
    burst.id     = id;
    burst.ax     = ax;
    ar_wait.push_back(burst);
    reads_open++;
  endtask

  task automatic start_write(input logic [AXI_ID_W-1:0] id, input axi_ax_t ax);
    burst_t burst;
    burst.serial = serial++;
    burst.id     = id;
    burst.ax     = ax;
    aw_wait.push_back(burst);
    for (int b = 0; b <= ax.len; b++) begin
      axi_w_t beat;
      beat.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      beat.strb = STRB_W'($urandom());
      beat.last = b == ax.len;
      w_wait.push_back(beat);
    end
    writes_open++;
  endtask

  task automatic drive_next();
    bit illegal;

    if (random_on && rst_n && reads_open < MASTER_BURSTS && $urandom_range(99) < ask_percent) begin
      axi_ax_t ax = make_burst(illegal);
      illegal_bursts += illegal;
      start_read(AXI_ID_W'($urandom_range(id_range - 1)), ax);
    end
    if (random_on && rst_n && writes_open < MASTER_BURSTS && $urandom_range(99) < ask_percent) begin
      axi_ax_t ax = make_burst(illegal);
      illegal_bursts += illegal;
      start_write(AXI_ID_W'($urandom_range(id_range - 1)), ax);
    end
    drive_master();
    for (int s = 0; s < NUM_SLICES; s++) drive_slice(s);
  endtask

  // The master offers W beats whether or not their AW has been taken, as AXI4 allows.
  task automatic drive_master();
    io_arvalid <= rst_n && ar_wait.size() != 0;
    if (ar_wait.size() != 0) begin
      io_arid <= ar_wait[0].id;
      io_ar   <= ar_wait[0].ax;
    end
    io_awvalid <= rst_n && aw_wait.size() != 0;
    if (aw_wait.size() != 0) begin
      io_awid <= aw_wait[0].id;
      io_aw   <= aw_wait[0].ax;
    end
    if (!io_wvalid || io_wready || !rst_n) begin
      io_wvalid <= rst_n && w_wait.size() != 0 && $urandom_range(99) < 80;
      if (w_wait.size() != 0) io_w <= w_wait[0];
    end
    io_rready <= $urandom_range(99) < 75;
    io_bready <= $urandom_range(99) < 75;
  endtask

  // A slice bridge keeps four bursts open each way, takes W only for its taken AWs, returns R bursts
  // whole in AR order and B in AW order.
  task automatic drive_slice(input int s);
    int unsigned owed = 0;
    for (int i = 0; i < slice_writes[s].size(); i++) owed += slice_writes[s][i].len + 1 - slice_writes[s][i].beats;

    sl_arready[s] <= rst_n && slice_reads[s].size() < SLICE_BURSTS && ($urandom_range(99) < 60 || slices_ready);
    sl_awready[s] <= rst_n && slice_writes[s].size() < SLICE_BURSTS && ($urandom_range(99) < 60 || slices_ready);
    sl_wready[s]  <= rst_n && owed != 0 && $urandom_range(99) < 70;

    if (!sl_rvalid[s] || sl_rready[s] || !rst_n) begin
      sl_rvalid[s] <= 1'b0;
      if (rst_n && slice_reads[s].size() != 0 && slice_reads[s][0].ready_at <= cycle &&
          $urandom_range(99) < 75) begin
        axi_r_t r;
        r.data = {32'(slice_reads[s][0].serial), 32'(slice_reads[s][0].beats), $urandom(), $urandom()};
        r.resp = ($urandom_range(15) == 0) ? SLVERR : OKAY;
        r.last = slice_reads[s][0].beats == slice_reads[s][0].len;
        sl_rvalid[s] <= 1'b1;
        sl_rid[s]    <= slice_reads[s][0].id;
        sl_r[s]      <= r;
      end
    end

    if (!sl_bvalid[s] || sl_bready[s] || !rst_n) begin
      sl_bvalid[s] <= 1'b0;
      if (rst_n && slice_b[s].size() != 0 && slice_b[s][0].ready_at <= cycle && $urandom_range(99) < 70)
      begin
        sl_bvalid[s] <= 1'b1;
        sl_bid[s]    <= slice_b[s][0].id;
        sl_bresp[s]  <= ($urandom_range(15) == 0) ? SLVERR : OKAY;
      end
    end
  endtask

  // a hang ends the run as a failure
  initial begin
    repeat (300000) @(posedge clk);
    $error("watchdog: no end after 300000 cycles");
    $display("FAIL tb_io_split: hang");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic wait_idle();
    random_on = 1'b0;
    repeat (4) @(posedge clk);
    while (reads_open + writes_open != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic check_drained();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ar_expected[s].size() + aw_expected[s].size() + w_expected[s].size() != 0)
        fail($sformatf("requests for slice %0d left in the split", s));
      if (slice_reads[s].size() + slice_b[s].size() != 0) fail($sformatf("slice %0d still busy", s));
    end
    if (w_wait.size() + w_routes.size() != 0) fail("W beats left over");
  endtask

  // Traffic waits at the port from the first cycle after reset until init_done.
  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    start_read(4'd1, make_burst_in(5'd2, 8'd3));
    start_write(4'd1, make_burst_in(5'd3, 8'd1));
    fork
      begin
        repeat (INIT_CYCLES) @(posedge clk);
        init_done <= 1'b1;
      end
    join_none
  endtask

  function automatic axi_ax_t make_burst_in(input logic [4:0] page, input logic [7:0] len);
    axi_ax_t ax;
    ax.addr  = {15'b0, page, 12'h040};
    ax.len   = len;
    ax.size  = 3'd4;
    ax.burst = INCR;
    ax.lock  = 1'b0;
    ax.cache = '0;
    ax.prot  = '0;
    return ax;
  endfunction

  // Bursts of one ID in pages of alternate slices, reads and writes together.
  task automatic alternate_slices(input logic [AXI_ID_W-1:0] id, input int count);
    for (int i = 0; i < count; i++) begin
      // pages 2i and 2i + 1 differ in one hash bit
      logic [4:0] page = 5'(2 * i);
      if (^page != 1'(i % 2)) page++;
      start_read(id, make_burst_in(page, 8'($urandom_range(7))));
      start_write(id, make_burst_in(page ^ 5'd1, 8'($urandom_range(7))));
    end
    wait_idle();
  endtask

  // Stages empty and slices ready, a burst must reach its slice in the cycle it is taken at the port. A
  // read whose ID is open at the other slice waits in the stage, and a read taken after it waits behind.
  task automatic lone_bursts();
    int unsigned delays[$];
    int unsigned first;

    slices_ready = 1'b1;
    for (int i = 0; i < 16; i++) begin
      first = serial;
      start_read(AXI_ID_W'(i), make_burst_in(5'(i), 8'd3));
      wait_idle();
      start_write(AXI_ID_W'(i), make_burst_in(5'(i), 8'd1));
      wait_idle();
      for (int k = 0; k < 2; k++) begin
        if (delay_of.exists(first + k)) delays.push_back(delay_of[first + k]);
      end
    end
    if (delays.size() != 32) fail($sformatf("%0d of 32 lone bursts reached a slice", delays.size()));
    else if (delays.max() [0] != 0) fail($sformatf("a lone burst took %0d cycles to its slice", delays.max() [0]));
    $display("tb_io_split: lone bursts reach their slice %0d to %0d cycles after the port handshake, %0d bursts",
             delays.min() [0], delays.max() [0], delays.size());

    // pages 1 and 3 hash to different slices
    first = serial;
    start_read(4'd2, make_burst_in(5'd1, 8'd7));
    start_read(4'd2, make_burst_in(5'd3, 8'd0));
    start_read(4'd5, make_burst_in(5'd1, 8'd0));
    wait_idle();
    slices_ready = 1'b0;
    if (!delay_of.exists(first) || delay_of[first] != 0) fail("the read ahead of a held read did not pass at once");
    if (!delay_of.exists(first + 1) || delay_of[first + 1] == 0) fail("a read of an ID open at the other slice passed");
    if (!delay_of.exists(first + 2) || delay_of[first + 2] == 0) fail("a read passed a held read's stage");
    delay_of.delete();
  endtask

  initial begin
    rst_n           = 1'b0;
    init_done       = 1'b0;
    random_on       = 1'b0;
    ask_percent     = 20;
    id_range        = 4;
    illegal_percent = 5;
    slices_ready    = 1'b0;
    ar_newest       = 0;
    aw_newest       = 0;
    serial          = 0;
    cycle           = 0;
    errors          = 0;
    io_arvalid      = 1'b0;
    io_awvalid      = 1'b0;
    io_wvalid       = 1'b0;
    sl_rvalid       = '0;
    sl_bvalid       = '0;
    reset_models();

    repeat (4) @(posedge clk);
    release_reset();
    wait (init_done);
    wait_idle();
    lone_bursts();
    alternate_slices(4'd7, 12);

    random_on = 1'b1;
    repeat (RESET_AT) @(posedge clk);
    random_on = 1'b0;
    rst_n <= 1'b0;
    init_done <= 1'b0;
    repeat (3) @(posedge clk);
    resets_done++;
    release_reset();
    wait (init_done);

    // few IDs, so bursts of one ID keep meeting at both slices
    id_range  = 2;
    random_on = 1'b1;
    repeat ((RANDOM_CYCLES - RESET_AT) / 2) @(posedge clk);
    id_range  = NUM_IDS;
    repeat ((RANDOM_CYCLES - RESET_AT) / 2) @(posedge clk);
    wait_idle();
    check_drained();

    $display("tb_io_split: %0d reads, %0d writes, %0d R beats, %0d W beats, %0d breaking a rule",
             reads_done, writes_done, r_beats, w_beats, illegal_bursts);
    $display("tb_io_split: %0d bursts to the other slice than their ID's last, both slices offered R in %0d cycles",
             id_slice_turns, both_r);
    if (handshakes_before_init != 0) fail("handshakes at the port before init_done");
    if (reads_done < 1000 || writes_done < 1000) fail("too little traffic");
    if (id_slice_turns < 1000 || both_r < 500) fail("slices seldom met");
    if (illegal_bursts < 50) fail("too few bursts breaking a rule");
    if (resets_done != 1) fail("the reset in mid-traffic did not run");
    errors += dut.u_sva.failures;
    if (errors == 0) $display("PASS tb_io_split");
    else $display("FAIL tb_io_split: %0d errors", errors);
    $finish;
  end

endmodule
