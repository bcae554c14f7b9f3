// Unit testbench of the memory interface with an AXI4 memory model and a slot model.

module tb_mem_if;
  import eh_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned RESET_AT = 14000;
  localparam int unsigned INIT_CYCLES = 24;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  typedef enum int {
    TRK_IDLE,
    TRK_READ,
    TRK_WRITE
  } trk_state_e;

  typedef struct {
    logic [DATA_W-1:0] data[BEATS];
    bit                poison[BEATS];
  } line_t;

  typedef struct {
    logic [TRK_W-1:0]       trk;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            ready_at;
    int unsigned            beat;
  } mem_read_t;

  typedef struct {
    logic [TRK_W-1:0]       trk;
    logic [LINE_ADDR_W-1:0] line;
    int unsigned            beat;
    line_t                  received;
  } mem_write_t;

  typedef struct {
    logic [TRK_W-1:0] trk;
    logic [1:0]       resp;
    int unsigned      ready_at;
  } mem_resp_t;

  typedef struct {
    logic [BEAT_W-1:0] beat;
    logic [DATA_W-1:0] data;
    bit                poison;
  } sent_beat_t;

  typedef struct {
    int unsigned       due;
    logic [DATA_W-1:0] data;
    bit                poison;
  } slot_read_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    bit                poison;
    bit                last;
    logic [STRB_W-1:0] strb;
  } w_beat_t;

  logic clk;
  logic rst_n;
  logic init_done;

  eh_alloc_if init_if ();

  assign init_if.init_done = init_done;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  eh_memreq_if req ();
  eh_lb_wr_if lbw ();
  eh_lb_rd_if lbr ();
  eh_err_if err ();
  eh_mask_if mask ();

  // byte masks of the slots, as the I/O bridge would hold them
  logic [NUM_TRK-1:0][BEATS-1:0][STRB_W-1:0] slot_mask;
  assign mask.strb = slot_mask[mask.trk][mask.beat];

  logic [MEM_ID_W-1:0] awid;
  logic [  ADDR_W-1:0] awaddr;
  logic [         7:0] awlen;
  logic [         2:0] awsize;
  logic [         1:0] awburst;
  logic                awlock;
  logic [         3:0] awcache;
  logic [         2:0] awprot;
  logic                awvalid;
  logic                awready;
  logic [  DATA_W-1:0] wdata;
  logic [  STRB_W-1:0] wstrb;
  logic                wlast;
  logic                wuser;
  logic                wvalid;
  logic                wready;
  logic [MEM_ID_W-1:0] bid;
  logic [         1:0] bresp;
  logic                bvalid;
  logic                bready;
  logic [MEM_ID_W-1:0] arid;
  logic [  ADDR_W-1:0] araddr;
  logic [         7:0] arlen;
  logic [         2:0] arsize;
  logic [         1:0] arburst;
  logic                arlock;
  logic [         3:0] arcache;
  logic [         2:0] arprot;
  logic                arvalid;
  logic                arready;
  logic [MEM_ID_W-1:0] rid;
  logic [  DATA_W-1:0] rdata;
  logic [         1:0] rresp;
  logic                rlast;
  logic                ruser;
  logic                rvalid;
  logic                rready;

  // the line buffer takes memory data whenever it is out of reset
  assign lbw.ready = rst_n;

  eh_mem_if dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .init       (init_if.init),
      .req        (req.mem),
      .lbw        (lbw.writer),
      .lbr        (lbr.reader),
      .err        (err.mem),
      .mask       (mask.reader),
      .mem_awid   (awid),
      .mem_awaddr (awaddr),
      .mem_awlen  (awlen),
      .mem_awsize (awsize),
      .mem_awburst(awburst),
      .mem_awlock (awlock),
      .mem_awcache(awcache),
      .mem_awprot (awprot),
      .mem_awvalid(awvalid),
      .mem_awready(awready),
      .mem_wdata  (wdata),
      .mem_wstrb  (wstrb),
      .mem_wlast  (wlast),
      .mem_wuser  (wuser),
      .mem_wvalid (wvalid),
      .mem_wready (wready),
      .mem_bid    (bid),
      .mem_bresp  (bresp),
      .mem_bvalid (bvalid),
      .mem_bready (bready),
      .mem_arid   (arid),
      .mem_araddr (araddr),
      .mem_arlen  (arlen),
      .mem_arsize (arsize),
      .mem_arburst(arburst),
      .mem_arlock (arlock),
      .mem_arcache(arcache),
      .mem_arprot (arprot),
      .mem_arvalid(arvalid),
      .mem_arready(arready),
      .mem_rid    (rid),
      .mem_rdata  (rdata),
      .mem_rresp  (rresp),
      .mem_rlast  (rlast),
      .mem_ruser  (ruser),
      .mem_rvalid (rvalid),
      .mem_rready (rready)
  );

  // ---------------------------------------------------------------------------
  // STATE OF THE ENGINE, SLOT AND MEMORY MODELS
  // ---------------------------------------------------------------------------
  trk_state_e                    trk_state            [NUM_TRK];
  logic        [LINE_ADDR_W-1:0] trk_line             [NUM_TRK];
  bit                            trk_wr_poison        [NUM_TRK];
  logic [BEATS-1:0]              trk_wr_poison_beats  [NUM_TRK];
  bit                            trk_wr_masked        [NUM_TRK];
  bit                            trk_aw_seen          [NUM_TRK];
  int unsigned                   trk_beats_written    [NUM_TRK];
  bit                            trk_read_poisoned    [NUM_TRK];
  sent_beat_t                    trk_sent             [NUM_TRK]                     [    $];

  logic        [     DATA_W-1:0] slot_data            [NUM_TRK]                     [BEATS];
  bit                            slot_poison          [NUM_TRK]                     [BEATS];
  slot_read_t                    slot_reads           [      $];

  line_t                         memory               [logic     [LINE_ADDR_W-1:0]];
  mem_read_t                     mem_reads            [      $];
  mem_write_t                    mem_writes           [      $];
  w_beat_t                       w_beats              [      $];
  mem_resp_t                     mem_resps            [      $];
  mem_resp_t                     b_pending            [      $];

  bit                            random_on;
  int unsigned                   cycle;
  int unsigned                   errors;
  int unsigned                   reads_done;
  int unsigned                   reads_poisoned;
  int unsigned                   writes_done;
  int unsigned                   write_errors;
  int unsigned                   beats_checked;
  int unsigned                   masked_beats;
  int unsigned                   forced_beats;
  int unsigned                   slot_stalls;
  int unsigned                   most_reads_open;
  int unsigned                   interleaved_beats;
  logic        [      TRK_W-1:0] last_rid;
  bit                            last_r_open;
  int unsigned                   resets_done;
  int unsigned                   first_cycle_requests;
  bit                            after_reset;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  function automatic line_t line_content(input logic [LINE_ADDR_W-1:0] line);
    line_t content;
    if (memory.exists(line)) return memory[line];
    for (int b = 0; b < BEATS; b++) begin
      content.data[b]   = {line, 6'(b), 32'hC0FFEE00 ^ 32'(line), 64'(line) * 64'h9E3779B97F4A7C15};
      content.poison[b] = 1'b0;
    end
    return content;
  endfunction

  function automatic bit line_busy(input logic [LINE_ADDR_W-1:0] line);
    for (int t = 0; t < NUM_TRK; t++) begin
      if (trk_state[t] != TRK_IDLE && trk_line[t] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int count_state(input trk_state_e state);
    int count = 0;
    for (int t = 0; t < NUM_TRK; t++) count += (trk_state[t] == state);
    return count;
  endfunction

  task automatic reset_models();
    for (int t = 0; t < NUM_TRK; t++) begin
      trk_state[t] = TRK_IDLE;
      trk_sent[t].delete();
    end
    slot_reads.delete();
    mem_reads.delete();
    mem_writes.delete();
    w_beats.delete();
    mem_resps.delete();
    b_pending.delete();
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS AND MODELS ON EVERY EDGE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_models();
      after_reset = 1'b1;
    end else begin
      if (after_reset) begin
        first_cycle_requests += 32'(req.rd_valid) + 32'(req.wr_valid && req.wr_ready);
        after_reset = 1'b0;
      end
      watch_slots();
      watch_engine_side();
      watch_axi();
    end
    drive_next();
  end

  task automatic watch_engine_side();
    if (req.rd_done) begin
      logic [TRK_W-1:0] trk = req.rd_done_trk;
      if (trk_state[trk] != TRK_READ) begin
        fail($sformatf("rd_done for tracker %0d with no read", trk));
      end else begin
        if (trk_beats_written[trk] != BEATS) begin
          fail($sformatf("rd_done for tracker %0d after %0d beats", trk, trk_beats_written[trk]));
        end
        if (req.rd_done_poison !== trk_read_poisoned[trk]) begin
          fail($sformatf("rd_done_poison %b for tracker %0d", req.rd_done_poison, trk));
        end
        reads_done++;
        reads_poisoned += trk_read_poisoned[trk];
        trk_state[trk] = TRK_IDLE;
      end
    end

    if (req.wr_done) begin
      logic [TRK_W-1:0] trk = req.wr_done_trk;
      if (trk_state[trk] != TRK_WRITE || b_pending.size() == 0) begin
        fail($sformatf("wr_done for tracker %0d with no write", trk));
      end else begin
        mem_resp_t resp = b_pending.pop_front();
        if (resp.trk != trk)
          fail($sformatf("wr_done for tracker %0d, B was for %0d", trk, resp.trk));
        if (req.wr_done_err !== (resp.resp != OKAY)) fail("wr_done_err differs from BRESP");
        write_errors += req.wr_done_err;
        writes_done++;
        trk_state[trk] = TRK_IDLE;
      end
    end else if (b_pending.size() != 0 && b_pending[0].ready_at < cycle) begin
      fail("wr_done missing one cycle after B");
      void'(b_pending.pop_front());
    end
  endtask

  task automatic watch_slots();
    if (lbw.valid) begin
      logic [TRK_W-1:0] trk = lbw.trk;
      if (trk_sent[trk].size() == 0) begin
        fail($sformatf("slot write for tracker %0d with no R beat", trk));
      end else begin
        sent_beat_t sent = trk_sent[trk].pop_front();
        if (lbw.beat !== sent.beat || lbw.data !== sent.data || lbw.poison !== sent.poison) begin
          fail($sformatf(
               "slot write tracker %0d beat %0d differs from R beat %0d", trk, lbw.beat, sent.beat
               ));
        end
        if (err.mem_poison !== sent.poison || (sent.poison && err.mem_poison_trk !== trk)) begin
          fail("mem_poison report wrong");
        end
        slot_data[trk][lbw.beat]   = lbw.data;
        slot_poison[trk][lbw.beat] = lbw.poison;
        trk_beats_written[trk]++;
        trk_read_poisoned[trk] |= lbw.poison;
        beats_checked++;
      end
    end else if (err.mem_poison) begin
      fail("mem_poison without a slot write");
    end

    if (lbr.valid && lbr.ready) begin
      slot_read_t rd;
      bit forced = trk_wr_poison[lbr.trk] || trk_wr_poison_beats[lbr.trk][lbr.beat];
      if (trk_state[lbr.trk] != TRK_WRITE)
        fail($sformatf("slot read of tracker %0d, not writing", lbr.trk));
      if (lbr.nocheck !== forced)
        fail($sformatf("slot read of tracker %0d beat %0d: no-check %b, expected %b", lbr.trk, lbr.beat,
                       lbr.nocheck, forced));
      // the line buffer returns a forced beat as zero data, poisoned
      rd.due    = cycle + LB_RD_LAT;
      rd.data   = forced ? '0 : slot_data[lbr.trk][lbr.beat];
      rd.poison = forced || slot_poison[lbr.trk][lbr.beat];
      forced_beats += forced;
      slot_reads.push_back(rd);
    end
    slot_stalls += lbr.valid && !lbr.ready;
  endtask

  task automatic watch_axi();
    if (init_done && (!rready || !bready)) fail("RREADY or BREADY low");

    if (arvalid && arready) begin
      mem_read_t rd;
      if (trk_state[arid] != TRK_READ) fail($sformatf("AR for tracker %0d with no read", arid));
      if (araddr != {trk_line[arid], 6'b0})
        fail($sformatf("ARADDR %h for tracker %0d", araddr, arid));
      if (arlen != 8'd3 || arsize != 3'd4 || arburst != 2'b01) fail("AR burst fields");
      rd.trk      = arid;
      rd.line     = araddr[ADDR_W-1:OFFSET_W];
      rd.ready_at = cycle + $urandom_range(2, 30);
      rd.beat     = 0;
      mem_reads.push_back(rd);
      if (mem_reads.size() > most_reads_open) most_reads_open = mem_reads.size();
    end

    if (rvalid && rready) begin
      interleaved_beats += last_r_open && (rid != last_rid);
      last_rid    = rid;
      last_r_open = !rlast;
      foreach (mem_reads[i]) begin
        if (mem_reads[i].trk == rid) begin
          sent_beat_t sent;
          sent.beat   = BEAT_W'(mem_reads[i].beat);
          sent.data   = rdata;
          sent.poison = ruser || rresp == SLVERR || rresp == DECERR;
          trk_sent[rid].push_back(sent);
          mem_reads[i].beat++;
          if (mem_reads[i].beat == BEATS) mem_reads.delete(i);
          break;
        end
      end
    end

    if (awvalid && awready) begin
      mem_write_t wr;
      if (trk_state[awid] != TRK_WRITE || trk_aw_seen[awid])
        fail($sformatf("AW for tracker %0d", awid));
      if (awaddr != {trk_line[awid], 6'b0})
        fail($sformatf("AWADDR %h for tracker %0d", awaddr, awid));
      if (awlen != 8'd3 || awsize != 3'd4 || awburst != 2'b01) fail("AW burst fields");
      trk_aw_seen[awid] = 1'b1;
      wr.trk = awid;
      wr.line = awaddr[ADDR_W-1:OFFSET_W];
      wr.beat = 0;
      mem_writes.push_back(wr);
    end

    if (wvalid && wready) begin
      w_beat_t beat;
      beat.strb   = wstrb;
      beat.data   = wdata;
      beat.poison = wuser;
      beat.last   = wlast;
      w_beats.push_back(beat);
    end

    // W beats belong to the AWs in order
    while (mem_writes.size() != 0 && w_beats.size() != 0) begin
      w_beat_t beat = w_beats.pop_front();
      int unsigned index = mem_writes[0].beat;
      logic [TRK_W-1:0] trk = mem_writes[0].trk;
      bit forced = trk_wr_poison[trk] || trk_wr_poison_beats[trk][index];
      if (beat.data !== (forced ? '0 : slot_data[trk][index]) ||
          beat.poison !== (slot_poison[trk][index] || forced)) begin
        fail($sformatf("W beat %0d of tracker %0d differs from its slot", index, trk));
      end
      if (beat.last != (index == BEATS - 1)) fail("WLAST misplaced");
      if (beat.strb !== (trk_wr_masked[trk] ? slot_mask[trk][index] : '1)) begin
        fail($sformatf("WSTRB %h on beat %0d of tracker %0d, masked %0d, mask %h", beat.strb, index, trk,
                       trk_wr_masked[trk], slot_mask[trk][index]));
      end
      masked_beats += trk_wr_masked[trk];
      mem_writes[0].received.data[index]   = beat.data;
      mem_writes[0].received.poison[index] = beat.poison;
      mem_writes[0].beat++;
      beats_checked++;
      if (mem_writes[0].beat == BEATS) begin
        mem_resp_t resp;
        memory[mem_writes[0].line] = mem_writes[0].received;
        resp.trk                   = trk;
        resp.resp                  = ($urandom_range(19) == 0) ? SLVERR : OKAY;
        resp.ready_at              = cycle + $urandom_range(1, 12);
        mem_resps.push_back(resp);
        void'(mem_writes.pop_front());
      end
    end

    if (bvalid && bready) begin
      mem_resp_t done;
      done.trk      = bid;
      done.resp     = bresp;
      done.ready_at = cycle + 1;
      b_pending.push_back(done);
      trk_aw_seen[bid] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  task automatic drive_next();
    // memory handshakes
    arready <= ($urandom_range(99) < 70);
    awready <= ($urandom_range(99) < 60);
    wready <= ($urandom_range(99) < 75);
    lbr.ready <= ($urandom_range(99) < 70);

    // slot read data, LB_RD_LAT after the grant
    lbr.rvalid <= 1'b0;
    lbr.rdata <= 'x;
    lbr.rpoison <= 1'b0;
    if (slot_reads.size() != 0 && slot_reads[0].due == cycle + 1) begin
      slot_read_t rd = slot_reads.pop_front();
      lbr.rvalid  <= 1'b1;
      lbr.rdata   <= rd.data;
      lbr.rpoison <= rd.poison;
    end

    // one R beat from any read whose latency has passed, so IDs interleave
    if (!rvalid || rready) begin
      int candidates[$];
      rvalid <= 1'b0;
      rid    <= 'x;
      rdata  <= 'x;
      rlast  <= 1'b0;
      foreach (mem_reads[i]) begin
        if (mem_reads[i].ready_at <= cycle) candidates.push_back(i);
      end
      if (rst_n && candidates.size() != 0 && $urandom_range(99) < 80) begin
        int pick = candidates[$urandom_range(candidates.size()-1)];
        line_t content = line_content(mem_reads[pick].line);
        int unsigned beat = mem_reads[pick].beat;
        int unsigned roll = $urandom_range(99);
        rvalid <= 1'b1;
        rid    <= mem_reads[pick].trk;
        rdata  <= content.data[beat];
        rlast  <= (beat == BEATS - 1);
        ruser  <= content.poison[beat] || roll < 4;
        rresp  <= (roll == 5) ? SLVERR : (roll == 6) ? DECERR : OKAY;
      end
    end

    // B responses in any order once due
    if (!bvalid || bready) begin
      int candidates[$];
      bvalid <= 1'b0;
      foreach (mem_resps[i]) begin
        if (mem_resps[i].ready_at <= cycle) candidates.push_back(i);
      end
      if (rst_n && candidates.size() != 0 && $urandom_range(99) < 70) begin
        int pick = candidates[$urandom_range(candidates.size()-1)];
        bvalid <= 1'b1;
        bid    <= mem_resps[pick].trk;
        bresp  <= mem_resps[pick].resp;
        mem_resps.delete(pick);
      end
    end

    // engine requests
    req.rd_valid <= 1'b0;
    if (req.wr_valid && req.wr_ready && rst_n) req.wr_valid <= 1'b0;
    if (random_on && rst_n) begin
      int trk = $urandom_range(NUM_TRK - 1);
      logic [LINE_ADDR_W-1:0] line = LINE_ADDR_W'($urandom());
      if (trk_state[trk] == TRK_IDLE && !line_busy(line) && $urandom_range(99) < 30) begin
        if ($urandom_range(99) < 55) begin
          start_read(trk, line);
        end else if (!req.wr_valid || req.wr_ready) begin
          start_write(trk, line);
        end
      end
    end
  endtask

  task automatic start_read(input int trk, input logic [LINE_ADDR_W-1:0] line);
    trk_state[trk]         = TRK_READ;
    trk_line[trk]          = line;
    trk_beats_written[trk] = 0;
    trk_read_poisoned[trk] = 1'b0;
    trk_sent[trk].delete();
    req.rd_valid <= 1'b1;
    req.rd_trk   <= TRK_W'(trk);
    req.rd_line  <= line;
  endtask

  task automatic start_write(input int trk, input logic [LINE_ADDR_W-1:0] line);
    trk_state[trk]     = TRK_WRITE;
    trk_line[trk]      = line;
    trk_wr_poison[trk] = ($urandom_range(9) == 0);
    trk_wr_poison_beats[trk] = ($urandom_range(4) == 0) ? BEATS'($urandom()) : '0;
    trk_wr_masked[trk] = ($urandom_range(2) == 0);
    trk_aw_seen[trk]   = 1'b0;
    for (int b = 0; b < BEATS; b++) begin
      slot_data[trk][b]   = {$urandom(), $urandom(), $urandom(), $urandom()};
      slot_poison[trk][b] = ($urandom_range(9) == 0);
      case ($urandom_range(3))
        0: slot_mask[trk][b] = '0;
        1: slot_mask[trk][b] = '1;
        default: slot_mask[trk][b] = STRB_W'($urandom());
      endcase
    end
    req.wr_valid  <= 1'b1;
    req.wr_trk    <= TRK_W'(trk);
    req.wr_line   <= line;
    req.wr_poison <= trk_wr_poison[trk];
    req.wr_poison_beats <= trk_wr_poison_beats[trk];
    req.wr_masked <= trk_wr_masked[trk];
  endtask

  // a hang ends the run as a failure
  initial begin
    repeat (200000) @(posedge clk);
    $error("watchdog: no end after 200000 cycles");
    $display("FAIL tb_mem_if: hang");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic wait_idle();
    random_on = 1'b0;
    repeat (4) @(posedge clk);
    while (count_state(TRK_READ) + count_state(TRK_WRITE) != 0) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic reset_for(input int cycles);
    random_on = 1'b0;
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // a read and a write asked in the first cycle after reset wait for init_done
  task automatic release_with_requests(input int read_trk, input int write_trk);
    @(negedge clk);
    rst_n = 1'b1;
    start_read(read_trk, LINE_ADDR_W'($urandom()));
    start_write(write_trk, LINE_ADDR_W'($urandom()));
    fork
      begin
        repeat (INIT_CYCLES) @(posedge clk);
        init_done <= 1'b1;
      end
    join_none
  endtask

  // the read asked with the queue empty and AR free shows ARVALID in the next cycle
  task automatic check_read_latency(input int trk);
    @(negedge clk);
    start_read(trk, LINE_ADDR_W'($urandom()));
    @(posedge clk);
    @(negedge clk);
    if (!arvalid || arid != TRK_W'(trk)) fail("ARVALID not in the cycle after rd_valid");
    wait_idle();
  endtask

  initial begin
    rst_n         = 1'b0;
    init_done     = 1'b0;
    random_on     = 1'b0;
    cycle         = 0;
    errors        = 0;
    req.rd_valid  = 1'b0;
    req.wr_valid  = 1'b0;
    req.wr_masked = 1'b0;
    req.wr_poison_beats = '0;
    forced_beats  = 0;
    rvalid        = 1'b0;
    bvalid        = 1'b0;
    reset_models();

    repeat (4) @(posedge clk);
    release_with_requests(3, 4);
    wait (init_done);
    wait_idle();
    if (first_cycle_requests != 2) fail("first-cycle requests after reset not taken");
    for (int i = 0; i < 8; i++) check_read_latency(i * 4 + 1);

    random_on = 1'b1;
    repeat (RESET_AT) @(posedge clk);
    reset_for(5);
    resets_done++;
    release_with_requests(7, 8);
    wait (init_done);
    random_on = 1'b1;
    repeat (RANDOM_CYCLES - RESET_AT) @(posedge clk);
    wait_idle();
    if (first_cycle_requests != 4) fail("first-cycle requests after the second reset not taken");
    check_read_latency(30);

    $display(
        "tb_mem_if: %0d reads (%0d poisoned), %0d writes (%0d error responses), %0d beats checked, %0d masked, %0d forced poison",
        reads_done, reads_poisoned, writes_done, write_errors, beats_checked, masked_beats, forced_beats);
    $display(
        "tb_mem_if: up to %0d reads open at the memory, %0d interleaved R beats, %0d slot read stalls",
        most_reads_open, interleaved_beats, slot_stalls);
    if (reads_done < 1000 || writes_done < 1000) fail("too little traffic");
    if (masked_beats < 1000) fail("too few masked write beats");
    if (forced_beats < 500) fail("too few forced poison write beats");
    if (reads_poisoned < 50 || write_errors < 20) fail("too few poisoned reads or error responses");
    if (most_reads_open < 8 || interleaved_beats < 1000) fail("reads never overlapped");
    if (resets_done != 1) fail("the reset in mid-traffic did not run");
    errors += dut.u_sva.failures;
    if (errors == 0) begin
      $display("PASS tb_mem_if");
    end else begin
      $display("FAIL tb_mem_if: %0d errors", errors);
    end
    $finish;
  end

endmodule
