// Unit testbench of the far-atomics unit on a line buffer, checked against a C model of the operations.

module tb_atomic;
  import eh_pkg::*;

  import "DPI-C" function void atomic_ref(
    input int op,
    input int bytes,
    input int offset,
    input longint unsigned beat_lo,
    input longint unsigned beat_hi,
    input longint unsigned operand_lo,
    input longint unsigned operand_hi,
    output longint unsigned old_value,
    output longint unsigned new_lo,
    output longint unsigned new_hi
  );

  localparam int unsigned OPS = 7;
  localparam int unsigned RANDOM_OPS = 6000;
  localparam int unsigned THREADS = 24;
  localparam int unsigned TIMEOUT = 2000;
  localparam int unsigned BURST = 16;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT AND LINE BUFFER
  // ---------------------------------------------------------------------------
  eh_atomic_if atomic_if ();
  eh_upev_if up_if ();
  eh_lb_wr_if wr_mem_if ();
  eh_lb_wr_if lane0_if ();
  eh_lb_wr_if lane1_if ();
  eh_lb_wr_if wr_io_if ();
  eh_lb_wr_if wr_atomic_if ();
  eh_lb_rd_if rd_dn_if ();
  eh_lb_rd_if rd_mem_if ();
  eh_lb_rd_if rd_io_if ();
  eh_lb_rd_if rd_atomic_if ();
  eh_inject_if inj_if ();
  eh_err_if err_if ();

  trk_req_t [NUM_TRK-1:0] entry;

  eh_line_buffer u_line_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_mem   (wr_mem_if.buffer),
      .wr_up0   (lane0_if.buffer),
      .wr_up1   (lane1_if.buffer),
      .wr_io    (wr_io_if.buffer),
      .wr_atomic(wr_atomic_if.buffer),
      .rd_dn    (rd_dn_if.buffer),
      .rd_mem   (rd_mem_if.buffer),
      .rd_io    (rd_io_if.buffer),
      .rd_atomic(rd_atomic_if.buffer),
      .inj      (inj_if.lbuf),
      .err      (err_if.lbuf)
  );

  eh_atomic_unit dut (
      .clk  (clk),
      .rst_n(rst_n),
      .atomic (atomic_if.unit),
      .entry(entry),
      .up   (up_if.sink),
      .lane0(lane0_if.monitor),
      .lane1(lane1_if.monitor),
      .lbr  (rd_atomic_if.reader),
      .lbw  (wr_atomic_if.writer)
  );

  assign inj_if.lb_arm  = 1'b0;
  assign inj_if.lb_trk  = '0;
  assign inj_if.lb_beat = '0;
  assign inj_if.lb_bit0 = '0;
  assign inj_if.lb_bit1 = '0;
  assign inj_if.lb_two  = 1'b0;

  // the router reports a lane beat in the cycle the line buffer takes it
  assign up_if.rsp_valid   = 1'b0;
  assign up_if.rsp_cluster = '0;
  assign up_if.rsp         = '0;
  assign up_if.dat_valid[0]   = lane0_if.valid && lane0_if.ready;
  assign up_if.dat_valid[1]   = lane1_if.valid && lane1_if.ready;
  assign up_if.dat_cluster    = '0;

  always_comb begin
    up_if.dat_hdr           = '0;
    up_if.dat_hdr[0].opcode = DATU_ATOMIC_DATA;
    up_if.dat_hdr[0].htid   = lane0_if.trk;
    up_if.dat_hdr[1].opcode = DATU_ATOMIC_DATA;
    up_if.dat_hdr[1].htid   = lane1_if.trk;
  end

  // ---------------------------------------------------------------------------
  // PORT DRIVERS
  // ---------------------------------------------------------------------------
  int unsigned cycle;
  int unsigned errors;
  semaphore    mem_port;
  semaphore    lane_port[2];
  semaphore    dn_port;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle++;

  task automatic write_beat(input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat,
                            input logic [DATA_W-1:0] data, input logic poison);
    mem_port.get(1);
    @(negedge clk);
    wr_mem_if.valid  = 1'b1;
    wr_mem_if.trk    = trk;
    wr_mem_if.beat   = beat;
    wr_mem_if.data   = data;
    wr_mem_if.poison = poison;
    @(negedge clk);
    wr_mem_if.valid = 1'b0;
    mem_port.put(1);
  endtask

  // the router sends even trackers on lane 0 and odd ones on lane 1
  task automatic send_operand(input logic [TRK_W-1:0] trk, input logic [DATA_W-1:0] data);
    int l = int'(trk[0]);
    lane_port[l].get(1);
    @(negedge clk);
    if (l == 0) begin
      lane0_if.valid  = 1'b1;
      lane0_if.trk    = trk;
      lane0_if.beat   = '0;
      lane0_if.data   = data;
      lane0_if.poison = 1'b0;
      @(posedge clk);
      while (!lane0_if.ready) @(posedge clk);
      @(negedge clk);
      lane0_if.valid = 1'b0;
    end else begin
      lane1_if.valid  = 1'b1;
      lane1_if.trk    = trk;
      lane1_if.beat   = '0;
      lane1_if.data   = data;
      lane1_if.poison = 1'b0;
      @(posedge clk);
      while (!lane1_if.ready) @(posedge clk);
      @(negedge clk);
      lane1_if.valid = 1'b0;
    end
    lane_port[l].put(1);
  endtask

  task automatic read_beat(input logic [TRK_W-1:0] trk, input logic [BEAT_W-1:0] beat,
                           output logic [DATA_W-1:0] data, output logic poison);
    dn_port.get(1);
    @(negedge clk);
    rd_dn_if.valid = 1'b1;
    rd_dn_if.trk   = trk;
    rd_dn_if.beat  = beat;
    @(posedge clk);
    while (!rd_dn_if.ready) @(posedge clk);
    @(negedge clk);
    rd_dn_if.valid = 1'b0;
    while (!rd_dn_if.rvalid) @(posedge clk);
    data   = rd_dn_if.rdata;
    poison = rd_dn_if.rpoison;
    dn_port.put(1);
  endtask

  // Background writes and reads of the I/O and memory ports compete for the banks. They use only
  // trackers 28 to 31, which no atomic uses.
  bit background;

  always @(negedge clk) begin
    wr_io_if.valid  <= background && ($urandom_range(2) == 0);
    wr_io_if.trk    <= TRK_W'(28 + $urandom_range(3));
    wr_io_if.beat   <= BEAT_W'($urandom());
    wr_io_if.data   <= {4{$urandom()}};
    wr_io_if.poison <= 1'b0;
    rd_io_if.valid  <= background && ($urandom_range(1) == 0);
    rd_io_if.trk    <= TRK_W'(28 + $urandom_range(3));
    rd_io_if.beat   <= BEAT_W'($urandom());
    rd_mem_if.valid <= background && ($urandom_range(2) == 0);
    rd_mem_if.trk   <= TRK_W'(28 + $urandom_range(3));
    rd_mem_if.beat  <= BEAT_W'($urandom());
  end

  // ---------------------------------------------------------------------------
  // ENGINE SIDE
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0] asked;
  int unsigned        take_cycle[NUM_TRK];
  int unsigned        done_cycle[NUM_TRK];
  bit                 taken[NUM_TRK];
  bit                 finished[NUM_TRK];

  assign atomic_if.req = asked;

  always @(posedge clk) begin
    for (int t = 0; t < NUM_TRK; t++) begin
      if (rst_n && atomic_if.take[t]) begin
        if (!asked[t] || taken[t]) fail($sformatf("take of tracker %0d, which did not ask", t));
        taken[t]      = 1'b1;
        take_cycle[t] = cycle;
        asked[t]      = 1'b0;
      end
      if (rst_n && atomic_if.done[t]) begin
        if (!taken[t] || finished[t]) fail($sformatf("done of tracker %0d, which was not taken", t));
        finished[t]   = 1'b1;
        done_cycle[t] = cycle;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CORNER VALUES AND TALLIES
  // ---------------------------------------------------------------------------
  int unsigned by_op[OPS][2];
  int unsigned cas_match[2];
  int unsigned cas_fail[2];
  int unsigned offsets_seen[2][16];
  int unsigned limits_seen;
  int unsigned wraps_seen;
  int unsigned poisoned_seen;
  int unsigned ops_done;
  int unsigned longest;
  int unsigned lines_in;

  function automatic logic [63:0] corner(input int bytes);
    logic [63:0] value;
    case ($urandom_range(9))
      0: value = 64'h8000_0000_0000_0000;
      1: value = 64'h7fff_ffff_ffff_ffff;
      2: value = '1;
      3: value = '0;
      4: value = 64'd1;
      5: value = 64'hffff_ffff_ffff_fffe;
      default: value = {$urandom(), $urandom()};
    endcase
    if (bytes == 4) begin
      case (value)
        64'h8000_0000_0000_0000: value = 64'h8000_0000;
        64'h7fff_ffff_ffff_ffff: value = 64'h7fff_ffff;
        default: value = value & 64'hffff_ffff;
      endcase
    end
    return value;
  endfunction

  function automatic bit is_limit(input logic [63:0] value, input int bytes);
    if (bytes == 8) return value inside {64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff, '1};
    return value[31:0] inside {32'h8000_0000, 32'h7fff_ffff, 32'hffff_ffff};
  endfunction

  // ---------------------------------------------------------------------------
  // ONE ATOMIC ON ONE TRACKER
  // ---------------------------------------------------------------------------
  task automatic run_one(input int unsigned t, input int op, input int bytes, input int offset,
                         input bit hold_request = 1'b0);
    logic [BEATS-1:0][DATA_W-1:0] line;
    logic [BEATS-1:0]             line_poison;
    logic [DATA_W-1:0]            operand;
    logic [63:0]                  old_in;
    logic [63:0]                  arg;
    logic [63:0]                  swap;
    logic [63:0]                  mask;
    int                           beat;
    int                           in_beat;
    longint unsigned              old_ref;
    longint unsigned              new_lo;
    longint unsigned              new_hi;
    logic [DATA_W-1:0]            got;
    logic                         got_poison;
    int unsigned                  waited;

    mask    = (bytes == 8) ? '1 : 64'hffff_ffff;
    beat    = offset / 16;
    in_beat = offset % 16;
    for (int b = 0; b < BEATS; b++) begin
      line[b]        = {$urandom(), $urandom(), $urandom(), $urandom()};
      line_poison[b] = ($urandom_range(15) == 0);
    end

    // the addressed value and the operand from corner values, CAS compare equal half the time
    old_in = corner(bytes);
    for (int i = 0; i < bytes; i++) line[beat][(in_beat+i)*8+:8] = old_in[i*8+:8];
    arg     = (op == ATOM_CAS && $urandom_range(1)) ? old_in : corner(bytes);
    operand = {$urandom(), $urandom(), $urandom(), $urandom()};
    operand[63:0]   = (bytes == 8) ? arg : {operand[63:32], arg[31:0]};
    swap            = corner(bytes);
    operand[127:64] = (bytes == 8) ? swap : {operand[127:96], swap[31:0]};

    // operand into beat 0 first, then the line over it, as the flow orders them
    send_operand(TRK_W'(t), operand);
    for (int b = 0; b < BEATS; b++) write_beat(TRK_W'(t), BEAT_W'(b), line[b], line_poison[b]);
    lines_in++;

    atomic_ref(op, bytes, in_beat, line[beat][63:0], line[beat][127:64], operand[63:0], operand[127:64],
               old_ref, new_lo, new_hi);

    @(negedge clk);
    entry[t]             = '0;
    entry[t].op          = TOP_ATOMIC;
    entry[t].addr        = {26'($urandom()), 6'(offset)};
    entry[t].atomic_op   = atomic_op_e'(op);
    entry[t].atomic_size = (bytes == 8);
    taken[t]             = 1'b0;
    finished[t]          = 1'b0;
    if (!hold_request) asked[t] = 1'b1;

    waited = 0;
    while (!finished[t] && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    asked[t] = 1'b0;
    if (!finished[t]) begin
      fail($sformatf("tracker %0d: no done", t));
      return;
    end
    if (done_cycle[t] - take_cycle[t] > longest) longest = done_cycle[t] - take_cycle[t];

    // old value and poison, then the whole beat in the slot
    @(negedge clk);
    if (atomic_if.old_value[t] !== 64'(old_ref))
      fail($sformatf("tracker %0d op %0d size %0d offset %0d: old value %h, expected %h", t, op, bytes,
                     offset, atomic_if.old_value[t], old_ref));
    if (atomic_if.old_poison[t] !== line_poison[beat])
      fail($sformatf("tracker %0d: old value poison %b, expected %b", t, atomic_if.old_poison[t],
                     line_poison[beat]));
    read_beat(TRK_W'(t), BEAT_W'(beat), got, got_poison);
    if (got !== {64'(new_hi), 64'(new_lo)})
      fail($sformatf("tracker %0d op %0d size %0d offset %0d: beat %h, expected %h", t, op, bytes, offset,
                     got, {64'(new_hi), 64'(new_lo)}));
    if (got_poison !== line_poison[beat]) fail($sformatf("tracker %0d: beat poison changed", t));
    read_beat(TRK_W'(t), BEAT_W'(beat ^ 1), got, got_poison);
    if (got !== line[beat^1] || got_poison !== line_poison[beat^1])
      fail($sformatf("tracker %0d: beat %0d changed", t, beat ^ 1));

    by_op[op][bytes==8]++;
    offsets_seen[bytes==8][offset/bytes%16]++;
    if (op == ATOM_CAS) begin
      if (((arg ^ old_in) & mask) == '0) cas_match[bytes==8]++;
      else cas_fail[bytes==8]++;
    end
    limits_seen += is_limit(old_in, bytes) || is_limit(arg, bytes);
    if (op == ATOM_ADD && ((bytes == 8) ? (old_in + arg < old_in) : (33'(old_in[31:0]) + 33'(arg[31:0]) > 33'hffff_ffff)))
      wraps_seen++;
    poisoned_seen += line_poison[beat];
    ops_done++;
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  task automatic random_thread(input int unsigned t, input int unsigned count);
    for (int i = 0; i < count; i++) begin
      int op = $urandom_range(OPS - 1);
      int bytes = $urandom_range(1) ? 8 : 4;
      int offset = $urandom_range(64 / bytes - 1) * bytes;
      run_one(t, op, bytes, offset);
    end
  endtask

  // every operation, size and aligned offset once on one tracker
  task automatic sweep();
    for (int op = 0; op < OPS; op++) begin
      for (int bytes = 4; bytes <= 8; bytes += 4) begin
        for (int offset = 0; offset < 64; offset += bytes) begin
          run_one(5, op, bytes, offset);
        end
      end
    end
  endtask

  // A burst of atomics on different trackers, all asked in one cycle, measures the unit's rate.
  task automatic burst(output real per_cycle);
    int unsigned first;
    int unsigned last;
    int unsigned start = lines_in;
    for (int t = 0; t < BURST; t++) begin
      fork
        automatic int unsigned tt = t;
        run_one(tt, ATOM_ADD, 8, 8 * (tt % 8), 1'b1);
      join_none
    end
    wait (lines_in == start + BURST);
    @(negedge clk);
    for (int t = 0; t < BURST; t++) asked[t] = 1'b1;
    wait fork;
    first = done_cycle[0];
    last  = 0;
    for (int t = 0; t < BURST; t++) begin
      if (done_cycle[t] < first) first = done_cycle[t];
      if (done_cycle[t] > last) last = done_cycle[t];
    end
    per_cycle = real'(BURST - 1) / real'(last - first);
  endtask

  initial begin
    real rate;
    mem_port     = new(1);
    lane_port[0] = new(1);
    lane_port[1] = new(1);
    dn_port      = new(1);
    errors       = 0;
    cycle        = 0;
    background   = 1'b0;
    asked        = '0;
    entry        = '0;
    wr_mem_if.valid  = 1'b0;
    lane0_if.valid   = 1'b0;
    lane1_if.valid   = 1'b0;
    rd_dn_if.valid   = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // the slots of the background traffic hold known data before they are read
    for (int t = 28; t < NUM_TRK; t++) begin
      for (int b = 0; b < BEATS; b++) write_beat(TRK_W'(t), BEAT_W'(b), '0, 1'b0);
    end

    sweep();
    burst(rate);

    // random operations on many trackers at once, with bank traffic from the other ports
    background = 1'b1;
    for (int t = 0; t < THREADS; t++) begin
      fork
        automatic int unsigned tt = t;
        random_thread(tt, RANDOM_OPS / THREADS);
      join_none
    end
    wait fork;
    background = 1'b0;

    // SUMMARY
    $display("tb_atomic: %0d operations, %0d CAS matched, %0d CAS failed, %0d on limits, %0d wraps, %0d poisoned",
             ops_done, cas_match[0] + cas_match[1], cas_fail[0] + cas_fail[1], limits_seen, wraps_seen,
             poisoned_seen);
    $display("tb_atomic: %0d atomics asked in one cycle done at %0.2f a cycle, longest take to done %0d cycles",
             BURST, rate, longest);
    for (int op = 0; op < OPS; op++) begin
      for (int w = 0; w < 2; w++) begin
        if (by_op[op][w] < 100) fail($sformatf("op %0d size %0d run %0d times only", op, w ? 8 : 4, by_op[op][w]));
      end
    end
    for (int w = 0; w < 2; w++) begin
      if (cas_match[w] < 20 || cas_fail[w] < 20) fail("too few CAS matches or failures");
      for (int i = 0; i < (w ? 8 : 16); i++) begin
        if (offsets_seen[w][i] == 0) fail($sformatf("offset %0d of size %0d never used", i, w ? 8 : 4));
      end
    end
    if (limits_seen < 500 || wraps_seen < 50 || poisoned_seen < 50) fail("too few corner values");
    if (rate < 0.8) fail($sformatf("%0.2f atomics a cycle, below 0.8", rate));
    errors += dut.u_sva.failures + u_line_buffer.u_sva.failures;
    if (errors == 0) begin
      $display("PASS tb_atomic");
    end else begin
      $display("FAIL tb_atomic: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL tb_atomic: hang");
    $finish;
  end

endmodule
