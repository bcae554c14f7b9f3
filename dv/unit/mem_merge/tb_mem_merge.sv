// Unit testbench of the memory merge with two slice masters and an AXI4 memory model.

module tb_mem_merge;
  import eh_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 24000;
  localparam int unsigned RESET_AT = 11000;
  localparam logic [XRESP_W-1:0] OKAY = 2'b00;
  localparam logic [XRESP_W-1:0] SLVERR = 2'b10;

  typedef enum int {
    TRK_IDLE,
    TRK_READ,
    TRK_WRITE
  } trk_state_e;

  typedef struct {
    logic [MEM_ID_W-1:0] trk;
    axi_ax_t             ax;
  } slice_ax_t;

  typedef struct {
    logic [TOP_MEM_ID_W-1:0] id;
    int unsigned             ready_at;
    int unsigned             beat;
  } mem_read_t;

  typedef struct {
    logic [TOP_MEM_ID_W-1:0] id;
    logic [XRESP_W-1:0]      resp;
    int unsigned             ready_at;
  } mem_resp_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    axi_r_t              r;
    logic                user;
  } r_beat_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [XRESP_W-1:0]  resp;
  } b_resp_t;

  typedef struct {
    axi_w_t w;
    logic   user;
  } w_beat_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_awid;
  axi_ax_t [NUM_SLICES-1:0]               sl_aw;
  logic    [NUM_SLICES-1:0]               sl_awvalid;
  logic    [NUM_SLICES-1:0]               sl_awready;
  axi_w_t  [NUM_SLICES-1:0]               sl_w;
  logic    [NUM_SLICES-1:0]               sl_wuser;
  logic    [NUM_SLICES-1:0]               sl_wvalid;
  logic    [NUM_SLICES-1:0]               sl_wready;
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_bid;
  logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp;
  logic    [NUM_SLICES-1:0]               sl_bvalid;
  logic    [NUM_SLICES-1:0]               sl_bready;
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_arid;
  axi_ax_t [NUM_SLICES-1:0]               sl_ar;
  logic    [NUM_SLICES-1:0]               sl_arvalid;
  logic    [NUM_SLICES-1:0]               sl_arready;
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_rid;
  axi_r_t  [NUM_SLICES-1:0]               sl_r;
  logic    [NUM_SLICES-1:0]               sl_ruser;
  logic    [NUM_SLICES-1:0]               sl_rvalid;
  logic    [NUM_SLICES-1:0]               sl_rready;

  logic    [TOP_MEM_ID_W-1:0] mem_awid;
  axi_ax_t                    mem_aw;
  logic                       mem_awvalid;
  logic                       mem_awready;
  axi_w_t                     mem_w;
  logic                       mem_wuser;
  logic                       mem_wvalid;
  logic                       mem_wready;
  logic    [TOP_MEM_ID_W-1:0] mem_bid;
  logic    [     XRESP_W-1:0] mem_bresp;
  logic                       mem_bvalid;
  logic                       mem_bready;
  logic    [TOP_MEM_ID_W-1:0] mem_arid;
  axi_ax_t                    mem_ar;
  logic                       mem_arvalid;
  logic                       mem_arready;
  logic    [TOP_MEM_ID_W-1:0] mem_rid;
  axi_r_t                     mem_r;
  logic                       mem_ruser;
  logic                       mem_rvalid;
  logic                       mem_rready;

  eh_mem_merge dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .sl_awid    (sl_awid),
      .sl_aw      (sl_aw),
      .sl_awvalid (sl_awvalid),
      .sl_awready (sl_awready),
      .sl_w       (sl_w),
      .sl_wuser   (sl_wuser),
      .sl_wvalid  (sl_wvalid),
      .sl_wready  (sl_wready),
      .sl_bid     (sl_bid),
      .sl_bresp   (sl_bresp),
      .sl_bvalid  (sl_bvalid),
      .sl_bready  (sl_bready),
      .sl_arid    (sl_arid),
      .sl_ar      (sl_ar),
      .sl_arvalid (sl_arvalid),
      .sl_arready (sl_arready),
      .sl_rid     (sl_rid),
      .sl_r       (sl_r),
      .sl_ruser   (sl_ruser),
      .sl_rvalid  (sl_rvalid),
      .sl_rready  (sl_rready),
      .mem_awid   (mem_awid),
      .mem_aw     (mem_aw),
      .mem_awvalid(mem_awvalid),
      .mem_awready(mem_awready),
      .mem_w      (mem_w),
      .mem_wuser  (mem_wuser),
      .mem_wvalid (mem_wvalid),
      .mem_wready (mem_wready),
      .mem_bid    (mem_bid),
      .mem_bresp  (mem_bresp),
      .mem_bvalid (mem_bvalid),
      .mem_bready (mem_bready),
      .mem_arid   (mem_arid),
      .mem_ar     (mem_ar),
      .mem_arvalid(mem_arvalid),
      .mem_arready(mem_arready),
      .mem_rid    (mem_rid),
      .mem_r      (mem_r),
      .mem_ruser  (mem_ruser),
      .mem_rvalid (mem_rvalid),
      .mem_rready (mem_rready)
  );

  // ---------------------------------------------------------------------------
  // STATE OF THE SLICE AND MEMORY MODELS
  // ---------------------------------------------------------------------------
  trk_state_e              trk_state   [NUM_SLICES][NUM_TRK];
  int unsigned             trk_beats   [NUM_SLICES][NUM_TRK];  // R beats seen at the slice
  w_beat_t                 trk_data    [NUM_SLICES][NUM_TRK][BEATS];
  axi_ax_t                 trk_ax      [NUM_SLICES][NUM_TRK];

  slice_ax_t               ar_wait     [NUM_SLICES][$];  // asked by the slice, not yet driven
  slice_ax_t               aw_wait     [NUM_SLICES][$];
  w_beat_t                 w_wait      [NUM_SLICES][$];  // in the slice's own AW order
  slice_ax_t               ar_expected [NUM_SLICES][$];  // taken from the slice, not yet at memory
  slice_ax_t               aw_expected [NUM_SLICES][$];
  int unsigned             w_taken     [NUM_SLICES];
  r_beat_t                 r_expected  [NUM_SLICES][$];
  b_resp_t                 b_expected  [NUM_SLICES][$];

  bit                      mem_read_open [logic [TOP_MEM_ID_W-1:0]];
  bit                      mem_write_open[logic [TOP_MEM_ID_W-1:0]];
  mem_read_t               mem_reads   [$];
  logic [TOP_MEM_ID_W-1:0] mem_aw_order[$];  // AWs at the memory waiting for W beats
  int unsigned             mem_w_beat;
  w_beat_t                 mem_w_early [$];  // beats ahead of their AW
  mem_resp_t               mem_resps   [$];

  bit                      random_on;
  int unsigned             ask_percent;
  int unsigned             ready_percent;
  int unsigned             cycle;
  int unsigned             errors;
  int unsigned             reads_done;
  int unsigned             writes_done;
  int unsigned             r_beats;
  int unsigned             w_beats;
  int unsigned             both_ar_waiting;
  int unsigned             both_aw_waiting;
  int unsigned             w_before_aw;
  int unsigned             resets_done;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic int count_busy();
    int count = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int t = 0; t < NUM_TRK; t++) count += (trk_state[s][t] != TRK_IDLE);
    end
    return count;
  endfunction

  function automatic axi_ax_t line_access(input logic [LINE_ADDR_W-1:0] line);
    axi_ax_t ax;
    ax.addr  = {line, 6'b0};
    ax.len   = 8'(BEATS - 1);
    ax.size  = 3'd4;
    ax.burst = 2'b01;
    ax.lock  = 1'b0;
    ax.cache = 4'b0011;
    ax.prot  = '0;
    return ax;
  endfunction

  task automatic reset_models();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int t = 0; t < NUM_TRK; t++) trk_state[s][t] = TRK_IDLE;
      ar_wait[s].delete();
      aw_wait[s].delete();
      w_wait[s].delete();
      ar_expected[s].delete();
      aw_expected[s].delete();
      r_expected[s].delete();
      b_expected[s].delete();
      w_taken[s] = 0;
    end
    mem_read_open.delete();
    mem_write_open.delete();
    mem_reads.delete();
    mem_aw_order.delete();
    mem_w_early.delete();
    mem_resps.delete();
    mem_w_beat = 0;
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS ON EVERY EDGE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_models();
    end else begin
      // the merge may pass a beat through in the cycle it takes it, in either direction
      watch_slice_requests();
      watch_memory_side();
      watch_slice_responses();
    end
    drive_next();
  end

  task automatic watch_slice_requests();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sl_arvalid[s] && sl_arready[s]) ar_expected[s].push_back(ar_wait[s].pop_front());
      if (sl_awvalid[s] && sl_awready[s]) aw_expected[s].push_back(aw_wait[s].pop_front());
      if (sl_wvalid[s] && sl_wready[s]) begin
        void'(w_wait[s].pop_front());
        w_taken[s]++;
      end
    end
    both_ar_waiting += sl_arvalid == '1;
    both_aw_waiting += sl_awvalid == '1;
  endtask

  task automatic watch_slice_responses();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sl_rvalid[s] && sl_rready[s]) begin
        if (r_expected[s].size() == 0) begin
          fail($sformatf("slice %0d got an R beat for tracker %0d that the memory did not send", s,
                         sl_rid[s]));
        end else begin
          r_beat_t beat = r_expected[s].pop_front();
          if (sl_rid[s] !== beat.id || sl_r[s] !== beat.r || sl_ruser[s] !== beat.user) begin
            fail($sformatf("slice %0d R beat: tracker %0d last %b, expected tracker %0d last %b", s,
                           sl_rid[s], sl_r[s].last, beat.id, beat.r.last));
          end
          if (trk_state[s][sl_rid[s]] != TRK_READ) begin
            fail($sformatf("slice %0d R beat for tracker %0d with no read", s, sl_rid[s]));
          end else begin
            trk_beats[s][sl_rid[s]]++;
            if (trk_beats[s][sl_rid[s]] == BEATS) begin
              trk_state[s][sl_rid[s]] = TRK_IDLE;
              reads_done++;
            end
          end
        end
      end

      if (sl_bvalid[s] && sl_bready[s]) begin
        if (b_expected[s].size() == 0) begin
          fail($sformatf("slice %0d got a B for tracker %0d that the memory did not send", s, sl_bid[s]));
        end else begin
          b_resp_t resp = b_expected[s].pop_front();
          if (sl_bid[s] !== resp.id || sl_bresp[s] !== resp.resp) begin
            fail($sformatf("slice %0d B for tracker %0d, expected %0d", s, sl_bid[s], resp.id));
          end
          if (trk_state[s][sl_bid[s]] != TRK_WRITE) begin
            fail($sformatf("slice %0d B for tracker %0d with no write", s, sl_bid[s]));
          end else begin
            trk_state[s][sl_bid[s]] = TRK_IDLE;
            writes_done++;
          end
        end
      end
    end
  endtask

  task automatic watch_memory_side();
    if (mem_arvalid && mem_arready) begin
      int s = int'(mem_arid[TOP_MEM_ID_W-1]);
      if (ar_expected[s].size() == 0) begin
        fail($sformatf("memory AR %h of slice %0d that the slice did not hand over", mem_arid, s));
      end else begin
        slice_ax_t ask = ar_expected[s].pop_front();
        if (mem_arid[MEM_ID_W-1:0] !== ask.trk || mem_ar !== ask.ax) begin
          fail($sformatf("memory AR %h addr %h, expected tracker %0d addr %h of slice %0d", mem_arid,
                         mem_ar.addr, ask.trk, ask.ax.addr, s));
        end
      end
      if (mem_read_open.exists(mem_arid)) fail($sformatf("memory AR ID %h already open", mem_arid));
      else begin
        mem_read_t rd;
        rd.id = mem_arid;
        rd.ready_at = cycle + $urandom_range(1, 24);
        rd.beat = 0;
        mem_read_open[mem_arid] = 1'b1;
        mem_reads.push_back(rd);
      end
    end

    if (mem_awvalid && mem_awready) begin
      int s = int'(mem_awid[TOP_MEM_ID_W-1]);
      if (aw_expected[s].size() == 0) begin
        fail($sformatf("memory AW %h of slice %0d that the slice did not hand over", mem_awid, s));
      end else begin
        slice_ax_t ask = aw_expected[s].pop_front();
        if (mem_awid[MEM_ID_W-1:0] !== ask.trk || mem_aw !== ask.ax) begin
          fail($sformatf("memory AW %h addr %h, expected tracker %0d addr %h of slice %0d", mem_awid,
                         mem_aw.addr, ask.trk, ask.ax.addr, s));
        end
      end
      if (mem_write_open.exists(mem_awid)) fail($sformatf("memory AW ID %h already open", mem_awid));
      mem_write_open[mem_awid] = 1'b1;
      mem_aw_order.push_back(mem_awid);
    end

    if (mem_wvalid && mem_wready) begin
      w_beat_t beat;
      beat.w    = mem_w;
      beat.user = mem_wuser;
      mem_w_early.push_back(beat);
      w_beats++;
      w_before_aw += mem_aw_order.size() == 0;
    end

    // W beats belong to the memory AWs in their order
    while (mem_aw_order.size() != 0 && mem_w_early.size() != 0) begin
      w_beat_t beat = mem_w_early.pop_front();
      logic [TOP_MEM_ID_W-1:0] id = mem_aw_order[0];
      int s = int'(id[TOP_MEM_ID_W-1]);
      int t = int'(id[MEM_ID_W-1:0]);
      if (beat.w !== trk_data[s][t][mem_w_beat].w || beat.user !== trk_data[s][t][mem_w_beat].user) begin
        fail($sformatf("memory W beat %0d of ID %h differs from what slice %0d sent", mem_w_beat, id, s));
      end
      mem_w_beat++;
      if (mem_w_beat == BEATS) begin
        mem_resp_t resp;
        resp.id       = id;
        resp.resp     = ($urandom_range(15) == 0) ? SLVERR : OKAY;
        resp.ready_at = cycle + $urandom_range(1, 10);
        mem_resps.push_back(resp);
        void'(mem_aw_order.pop_front());
        mem_w_beat = 0;
      end
    end

    if (mem_rvalid && mem_rready) begin
      r_beat_t beat;
      int s = int'(mem_rid[TOP_MEM_ID_W-1]);
      beat.id   = mem_rid[MEM_ID_W-1:0];
      beat.r    = mem_r;
      beat.user = mem_ruser;
      r_expected[s].push_back(beat);
      r_beats++;
    end

    if (mem_bvalid && mem_bready) begin
      b_resp_t resp;
      int s = int'(mem_bid[TOP_MEM_ID_W-1]);
      resp.id   = mem_bid[MEM_ID_W-1:0];
      resp.resp = mem_bresp;
      b_expected[s].push_back(resp);
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic drive_next();
    mem_arready <= ($urandom_range(99) < ready_percent);
    mem_awready <= ($urandom_range(99) < ready_percent - 10);
    mem_wready  <= ($urandom_range(99) < 75);
    sl_rready   <= rst_n ? '1 : '0;
    sl_bready   <= rst_n ? '1 : '0;

    // one R beat of any due read, so IDs interleave; the memory is reset with the home
    if (!mem_rvalid || mem_rready || !rst_n) begin
      int candidates[$];
      mem_rvalid <= 1'b0;
      foreach (mem_reads[i]) if (mem_reads[i].ready_at <= cycle) candidates.push_back(i);
      if (rst_n && candidates.size() != 0 && $urandom_range(99) < 80) begin
        int pick = candidates[$urandom_range(candidates.size() - 1)];
        axi_r_t r;
        r.data = {$urandom(), $urandom(), $urandom(), $urandom()};
        r.resp = ($urandom_range(19) == 0) ? SLVERR : OKAY;
        r.last = mem_reads[pick].beat == BEATS - 1;
        mem_rvalid <= 1'b1;
        mem_rid    <= mem_reads[pick].id;
        mem_r      <= r;
        mem_ruser  <= ($urandom_range(15) == 0);
        mem_reads[pick].beat++;
        if (r.last) begin
          mem_read_open.delete(mem_reads[pick].id);
          mem_reads.delete(pick);
        end
      end
    end

    // B responses in any order once due
    if (!mem_bvalid || mem_bready || !rst_n) begin
      int candidates[$];
      mem_bvalid <= 1'b0;
      foreach (mem_resps[i]) if (mem_resps[i].ready_at <= cycle) candidates.push_back(i);
      if (rst_n && candidates.size() != 0 && $urandom_range(99) < 70) begin
        int pick = candidates[$urandom_range(candidates.size() - 1)];
        mem_bvalid <= 1'b1;
        mem_bid    <= mem_resps[pick].id;
        mem_bresp  <= mem_resps[pick].resp;
        mem_write_open.delete(mem_resps[pick].id);
        mem_resps.delete(pick);
      end
    end

    for (int s = 0; s < NUM_SLICES; s++) begin
      if (random_on && rst_n && $urandom_range(99) < ask_percent) begin
        int t = $urandom_range(NUM_TRK - 1);
        if (trk_state[s][t] == TRK_IDLE) begin
          if ($urandom_range(1)) start_read(s, t);
          else start_write(s, t);
        end
      end
      drive_slice(s);
    end
  endtask

  // A slice holds each request until it is taken, and may offer W beats before their AW is taken.
  task automatic drive_slice(input int s);
    bit w_gap = $urandom_range(99) < 25;
    sl_arvalid[s] <= rst_n && ar_wait[s].size() != 0;
    if (ar_wait[s].size() != 0) begin
      sl_arid[s] <= ar_wait[s][0].trk;
      sl_ar[s]   <= ar_wait[s][0].ax;
    end
    sl_awvalid[s] <= rst_n && aw_wait[s].size() != 0;
    if (aw_wait[s].size() != 0) begin
      sl_awid[s] <= aw_wait[s][0].trk;
      sl_aw[s]   <= aw_wait[s][0].ax;
    end
    if (!sl_wvalid[s] || sl_wready[s] || !rst_n) begin
      sl_wvalid[s] <= rst_n && w_wait[s].size() != 0 && !w_gap;
      if (w_wait[s].size() != 0) begin
        sl_w[s]     <= w_wait[s][0].w;
        sl_wuser[s] <= w_wait[s][0].user;
      end
    end
  endtask

  // the request is visible to watch_slice_side from the next edge on
  task automatic start_read(input int s, input int t);
    slice_ax_t ask;
    ask.trk = MEM_ID_W'(t);
    ask.ax  = line_access(LINE_ADDR_W'($urandom()));
    trk_state[s][t] = TRK_READ;
    trk_beats[s][t] = 0;
    trk_ax[s][t]    = ask.ax;
    ar_wait[s].push_back(ask);
  endtask

  task automatic start_write(input int s, input int t);
    slice_ax_t ask;
    ask.trk = MEM_ID_W'(t);
    ask.ax  = line_access(LINE_ADDR_W'($urandom()));
    trk_state[s][t] = TRK_WRITE;
    trk_ax[s][t]    = ask.ax;
    for (int b = 0; b < BEATS; b++) begin
      trk_data[s][t][b].w.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      trk_data[s][t][b].w.strb = ($urandom_range(3) == 0) ? STRB_W'($urandom()) : '1;
      trk_data[s][t][b].w.last = b == BEATS - 1;
      trk_data[s][t][b].user   = ($urandom_range(9) == 0);
      w_wait[s].push_back(trk_data[s][t][b]);
    end
    aw_wait[s].push_back(ask);
  endtask

  // a hang ends the run as a failure
  initial begin
    repeat (200000) @(posedge clk);
    $error("watchdog: no end after 200000 cycles");
    $display("FAIL tb_mem_merge: hang");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic wait_idle();
    random_on = 1'b0;
    repeat (4) @(posedge clk);
    while (count_busy() != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic check_drained();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (ar_expected[s].size() + aw_expected[s].size() + r_expected[s].size() + b_expected[s].size() != 0)
        fail($sformatf("slice %0d: requests or responses left in the merge", s));
      if (w_wait[s].size() != 0) fail($sformatf("slice %0d: W beats not taken", s));
    end
    if (mem_w_early.size() != 0 || mem_aw_order.size() != 0) fail("memory W beats and AWs do not pair up");
  endtask

  // A lone read of one slice with the memory ready is taken in the cycle the slice offers it.
  task automatic check_lone_read(input int s, input int t);
    @(negedge clk);
    start_read(s, t);
    force mem_arready = 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (!mem_arvalid || mem_arid !== {SLICE_W'(s), MEM_ID_W'(t)})
      fail($sformatf("lone AR of slice %0d tracker %0d not at the memory in its first cycle", s, t));
    @(posedge clk);
    release mem_arready;
    wait_idle();
  endtask

  initial begin
    rst_n       = 1'b0;
    random_on   = 1'b0;
    ask_percent = 30;
    ready_percent = 70;
    cycle       = 0;
    errors      = 0;
    sl_arvalid  = '0;
    sl_awvalid  = '0;
    sl_wvalid   = '0;
    sl_rready   = '0;
    sl_bready   = '0;
    mem_rvalid  = 1'b0;
    mem_bvalid  = 1'b0;
    reset_models();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    check_lone_read(0, 3);
    check_lone_read(1, 3);
    check_lone_read(1, 17);

    // heavy phase, so both slices wait on AR and AW together
    ask_percent   = 70;
    ready_percent = 40;
    random_on     = 1'b1;
    repeat (RESET_AT) @(posedge clk);
    rst_n <= 1'b0;
    random_on = 1'b0;
    repeat (3) @(posedge clk);
    resets_done++;
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // light phase, with idle gaps
    ask_percent   = 15;
    ready_percent = 70;
    random_on     = 1'b1;
    repeat (RANDOM_CYCLES - RESET_AT) @(posedge clk);
    wait_idle();
    check_drained();
    check_lone_read(1, 30);

    $display("tb_mem_merge: %0d reads, %0d writes, %0d R beats, %0d W beats, %0d W beats ahead of their AW",
             reads_done, writes_done, r_beats, w_beats, w_before_aw);
    $display("tb_mem_merge: both slices offered AR in %0d cycles and AW in %0d cycles", both_ar_waiting,
             both_aw_waiting);
    if (reads_done < 2000 || writes_done < 2000) fail("too little traffic");
    if (both_ar_waiting < 500 || both_aw_waiting < 500) fail("slices seldom met at AR or AW");
    if (resets_done != 1) fail("the reset in mid-traffic did not run");
    errors += dut.u_sva.failures;
    if (errors == 0) $display("PASS tb_mem_merge");
    else $display("FAIL tb_mem_merge: %0d errors", errors);
    $finish;
  end

endmodule
