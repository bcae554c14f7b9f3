// Line buffer: one four-beat slot per tracker in two SECDED-protected banks.
module eh_line_buffer
  import eh_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eh_lb_wr_if.buffer wr_mem,
          eh_lb_wr_if.buffer wr_up0,
          eh_lb_wr_if.buffer wr_up1,
          eh_lb_wr_if.buffer wr_io,
          eh_lb_wr_if.buffer wr_atomic,
          eh_lb_rd_if.buffer rd_dn,
          eh_lb_rd_if.buffer rd_mem,
          eh_lb_rd_if.buffer rd_io,
          eh_lb_rd_if.buffer rd_atomic,
          eh_inject_if.lbuf  inj,
          eh_err_if.lbuf     err
);

  localparam int unsigned BANKS = LB_BANKS;
  localparam int unsigned WRITERS = 5;
  localparam int unsigned READERS = 4;
  localparam int unsigned READER_W = 2;
  localparam int unsigned SLOT_W = TRK_W - 1;
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned CODE_W = HALF_W + LB_ECC_W;
  localparam int unsigned WORD_W = 2 * CODE_W;

  // ---------------------------------------------------------------------------
  // PORT GATHERING, writer 0 is memory read data
  // ---------------------------------------------------------------------------
  logic [WRITERS-1:0]             wr_valid;
  logic [WRITERS-1:0][ TRK_W-1:0] wr_trk;
  logic [WRITERS-1:0][BEAT_W-1:0] wr_beat;
  logic [WRITERS-1:0][DATA_W-1:0] wr_data;
  logic [WRITERS-1:0]             wr_poison;
  logic [WRITERS-1:1]             wr_ready;

  logic [READERS-1:0]             rd_valid;
  logic [READERS-1:0][ TRK_W-1:0] rd_trk;
  logic [READERS-1:0][BEAT_W-1:0] rd_beat;
  logic [READERS-1:0]             rd_nocheck;
  logic [READERS-1:0]             rd_ready;

  assign wr_valid  = {wr_atomic.valid, wr_io.valid, wr_up1.valid, wr_up0.valid, wr_mem.valid};
  assign wr_trk    = {wr_atomic.trk, wr_io.trk, wr_up1.trk, wr_up0.trk, wr_mem.trk};
  assign wr_beat   = {wr_atomic.beat, wr_io.beat, wr_up1.beat, wr_up0.beat, wr_mem.beat};
  assign wr_data   = {wr_atomic.data, wr_io.data, wr_up1.data, wr_up0.data, wr_mem.data};
  assign wr_poison = {wr_atomic.poison, wr_io.poison, wr_up1.poison, wr_up0.poison, wr_mem.poison};

  // memory read data is never stalled, it wins its bank outright
  assign wr_mem.ready = rst_n;
  assign wr_up0.ready = wr_ready[1];
  assign wr_up1.ready = wr_ready[2];
  assign wr_io.ready  = wr_ready[3];
  assign wr_atomic.ready = wr_ready[4];

  assign rd_valid = {rd_atomic.valid, rd_io.valid, rd_mem.valid, rd_dn.valid};
  assign rd_trk   = {rd_atomic.trk, rd_io.trk, rd_mem.trk, rd_dn.trk};
  assign rd_beat  = {rd_atomic.beat, rd_io.beat, rd_mem.beat, rd_dn.beat};
  assign rd_nocheck = {rd_atomic.nocheck, rd_io.nocheck, rd_mem.nocheck, rd_dn.nocheck};

  assign rd_dn.ready   = rd_ready[0];
  assign rd_mem.ready  = rd_ready[1];
  assign rd_io.ready   = rd_ready[2];
  assign rd_atomic.ready = rd_ready[3];

  // ---------------------------------------------------------------------------
  // ERROR INJECTION
  // ---------------------------------------------------------------------------
  // Bits 0-127 name data bits and 128-143 the check bits, low half first. The arm is ignored after
  // its flip until it drops, so a late drop by the registers cannot flip a second write.
  function automatic logic [WORD_W-1:0] flip_of(input logic [LB_BIT_W-1:0] index);
    logic [WORD_W-1:0] flip;
    logic [       3:0] check;
    flip  = '0;
    check = index[3:0];
    if (index < LB_BIT_W'(DATA_W)) begin
      flip[int'(index[6])*CODE_W+int'(index[5:0])] = 1'b1;
    end else if (index < LB_BIT_W'(DATA_W + 2 * LB_ECC_W)) begin
      flip[int'(check[3])*CODE_W+HALF_W+int'(check[2:0])] = 1'b1;
    end
    return flip;
  endfunction

  logic [ BANKS-1:0] inj_hit;
  logic              inj_used_q;
  logic [WORD_W-1:0] inj_flip;

  assign inj_flip = flip_of(inj.lb_bit0) | (inj.lb_two ? flip_of(inj.lb_bit1) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_used_q  <= 1'b0;
      inj.lb_done <= 1'b0;
    end else begin
      inj_used_q  <= inj.lb_arm && (inj_used_q || (inj_hit != '0));
      inj.lb_done <= inj_hit != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // BANKS ON TRK[0]
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][ WRITERS-1:0] bank_wr_grant;
  logic [BANKS-1:0][ READERS-1:0] bank_rd_grant;
  logic [BANKS-1:0]               out_valid;
  logic [BANKS-1:0][READER_W-1:0] out_reader;
  logic [BANKS-1:0][  SLOT_W-1:0] out_slot;
  logic [BANKS-1:0][  DATA_W-1:0] out_data;
  logic [BANKS-1:0]               out_poison;
  logic [BANKS-1:0]               out_ce;
  logic [BANKS-1:0]               out_ue;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [WRITERS-1:0]             wr_req;
    logic [WRITERS-1:0][SLOT_W-1:0] wr_slot;
    logic [READERS-1:0]             rd_req;
    logic [READERS-1:0][SLOT_W-1:0] rd_slot;

    for (genvar w = 0; w < WRITERS; w++) begin : g_wr
      assign wr_req[w]  = wr_valid[w] && (wr_trk[w][0] == 1'(b));
      assign wr_slot[w] = wr_trk[w][TRK_W-1:1];
    end

    for (genvar r = 0; r < READERS; r++) begin : g_rd
      assign rd_req[r]  = rd_valid[r] && (rd_trk[r][0] == 1'(b));
      assign rd_slot[r] = rd_trk[r][TRK_W-1:1];
    end

    eh_lb_bank #(
        .WRITERS (WRITERS),
        .READERS (READERS),
        .READER_W(READER_W)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .wr_req    (wr_req),
        .wr_slot   (wr_slot),
        .wr_beat   (wr_beat),
        .wr_data   (wr_data),
        .wr_poison (wr_poison),
        .wr_grant  (bank_wr_grant[b]),
        .rd_req    (rd_req),
        .rd_slot   (rd_slot),
        .rd_beat   (rd_beat),
        .rd_nocheck(rd_nocheck),
        .rd_grant  (bank_rd_grant[b]),
        .inj_valid (inj.lb_arm && !inj_used_q && (inj.lb_trk[0] == 1'(b))),
        .inj_row   ({inj.lb_trk[TRK_W-1:1], inj.lb_beat}),
        .inj_flip  (inj_flip),
        .inj_hit   (inj_hit[b]),
        .out_valid (out_valid[b]),
        .out_reader(out_reader[b]),
        .out_slot  (out_slot[b]),
        .out_data  (out_data[b]),
        .out_poison(out_poison[b]),
        .out_ce    (out_ce[b]),
        .out_ue    (out_ue[b])
    );
  end

  // Reset gates the readies here rather than the requests, because rst_n arrives late and the
  // arbitration behind a gated request did not fit in the cycle. The banks block their RAM writes.
  assign wr_ready = rst_n ? (bank_wr_grant[0][WRITERS-1:1] | bank_wr_grant[1][WRITERS-1:1]) : '0;
  assign rd_ready = rst_n ? (bank_rd_grant[0] | bank_rd_grant[1]) : '0;

  // ---------------------------------------------------------------------------
  // READ DATA PER READER
  // ---------------------------------------------------------------------------
  logic [READERS-1:0]             rvalid_q;
  logic [READERS-1:0][DATA_W-1:0] rdata_q;
  logic [READERS-1:0]             rpoison_q;

  for (genvar r = 0; r < READERS; r++) begin : g_out
    logic [BANKS-1:0] hit;
    logic             from_bank1;

    for (genvar b = 0; b < BANKS; b++) begin : g_hit
      assign hit[b] = out_valid[b] && (out_reader[b] == READER_W'(r));
    end

    assign from_bank1 = hit[1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rvalid_q[r] <= 1'b0;
      end else begin
        rvalid_q[r] <= (hit != '0);
      end
    end

    always_ff @(posedge clk) begin
      if (hit != '0) begin
        rdata_q[r]   <= from_bank1 ? out_data[1] : out_data[0];
        rpoison_q[r] <= from_bank1 ? out_poison[1] : out_poison[0];
      end
    end
  end

  assign rd_dn.rvalid   = rvalid_q[0];
  assign rd_dn.rdata    = rdata_q[0];
  assign rd_dn.rpoison  = rpoison_q[0];
  assign rd_mem.rvalid  = rvalid_q[1];
  assign rd_mem.rdata   = rdata_q[1];
  assign rd_mem.rpoison = rpoison_q[1];
  assign rd_io.rvalid   = rvalid_q[2];
  assign rd_io.rdata    = rdata_q[2];
  assign rd_io.rpoison  = rpoison_q[2];
  assign rd_atomic.rvalid  = rvalid_q[3];
  assign rd_atomic.rdata   = rdata_q[3];
  assign rd_atomic.rpoison = rpoison_q[3];

  // ---------------------------------------------------------------------------
  // ERROR REPORTS
  // ---------------------------------------------------------------------------
  // Each bank reads one beat a cycle, so a cycle brings at most one event a bank. Every bank keeps its
  // own report register, and the error manager counts both.
  logic [BANKS-1:0]            ue_q;
  logic [BANKS-1:0]            ce_q;
  logic [BANKS-1:0][TRK_W-1:0] event_trk_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ue_q <= '0;
      ce_q <= '0;
    end else begin
      ue_q <= out_ue;
      ce_q <= out_ce;
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_report
    always_ff @(posedge clk) begin
      if (out_valid[b]) begin
        event_trk_q[b] <= {out_slot[b], 1'(b)};
      end
    end
  end

  assign err.lb_ue     = ue_q;
  assign err.lb_ue_trk = event_trk_q;
  assign err.lb_ce     = ce_q;
  assign err.lb_ce_trk = event_trk_q;

endmodule
