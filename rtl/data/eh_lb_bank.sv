// One line buffer bank: write and read arbitration, SECDED, poison flops and the 2-port RAM.
module eh_lb_bank
  import eh_pkg::*;
#(
    parameter int unsigned WRITERS  = 4,
    parameter int unsigned READERS  = 3,
    parameter int unsigned READER_W = 2
) (
    input logic clk,
    input logic rst_n,

    // WRITERS, index 0 always wins
    input  logic [WRITERS-1:0]             wr_req,
    input  logic [WRITERS-1:0][ TRK_W-2:0] wr_slot,
    input  logic [WRITERS-1:0][BEAT_W-1:0] wr_beat,
    input  logic [WRITERS-1:0][DATA_W-1:0] wr_data,
    input  logic [WRITERS-1:0]             wr_poison,
    output logic [WRITERS-1:0]             wr_grant,

    // READERS
    input  logic [READERS-1:0]             rd_req,
    input  logic [READERS-1:0][ TRK_W-2:0] rd_slot,
    input  logic [READERS-1:0][BEAT_W-1:0] rd_beat,
    input  logic [READERS-1:0]             rd_nocheck,
    output logic [READERS-1:0]             rd_grant,

    // INJECTION, bits flipped in the stored word at the next write of one row
    input  logic                             inj_valid,
    input  logic [         TRK_W+BEAT_W-2:0] inj_row,
    input  logic [2*(DATA_W/2+LB_ECC_W)-1:0] inj_flip,
    output logic                             inj_hit,

    // DECODED READ, one cycle after the grant
    output logic                out_valid,
    output logic [READER_W-1:0] out_reader,
    output logic [   TRK_W-2:0] out_slot,
    output logic [  DATA_W-1:0] out_data,
    output logic                out_poison,
    output logic                out_ce,
    output logic                out_ue
);

  localparam int unsigned SLOT_W = TRK_W - 1;
  localparam int unsigned SLOTS = 1 << SLOT_W;
  localparam int unsigned SLOT_ROW_W = SLOT_W + BEAT_W;
  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned CODE_W = HALF_W + LB_ECC_W;
  localparam int unsigned WORD_W = 2 * CODE_W;
  localparam int unsigned RR_W = WRITERS - 1;

  // ---------------------------------------------------------------------------
  // WRITE ARBITRATION
  // ---------------------------------------------------------------------------
  logic [      RR_W-1:0] wr_rr_grant;
  logic                  wr_rr_valid;
  logic                  wr_en;
  logic [SLOT_ROW_W-1:0] wr_addr;
  logic [    DATA_W-1:0] wr_sel_data;
  logic                  wr_sel_poison;
  logic [    WORD_W-1:0] wr_word;
  logic [    WORD_W-1:0] wr_stored;

  /* verilator lint_off PINCONNECTEMPTY */
  eh_rr_arb #(
      .N(RR_W)
  ) u_wr_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (wr_req[WRITERS-1:1]),
      .accept(!wr_req[0]),
      .grant (wr_rr_grant),
      .index (),
      .any   (wr_rr_valid)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign wr_grant = wr_req[0] ? WRITERS'(1) : {wr_rr_grant, 1'b0};
  // RAM writes are blocked in reset because the requests reach the bank ungated
  assign wr_en    = rst_n && (wr_req[0] || wr_rr_valid);

  // Fields are picked with the one-hot grant rather than the encoded index, so no select can fall
  // past the last writer.
  always_comb begin
    wr_addr       = '0;
    wr_sel_data   = '0;
    wr_sel_poison = 1'b0;
    for (int w = 0; w < WRITERS; w++) begin
      wr_addr       = wr_addr | (wr_grant[w] ? {wr_slot[w], wr_beat[w]} : '0);
      wr_sel_data   = wr_sel_data | (wr_grant[w] ? wr_data[w] : '0);
      wr_sel_poison = wr_sel_poison | (wr_grant[w] && wr_poison[w]);
    end
  end

  // CHECK BITS PER HALF
  for (genvar h = 0; h < 2; h++) begin : g_enc
    logic [LB_ECC_W-1:0] ecc;

    eh_secded_enc #(
        .DATA_W(HALF_W),
        .ECC_W (LB_ECC_W)
    ) u_enc (
        .data(wr_sel_data[h*HALF_W+:HALF_W]),
        .ecc (ecc)
    );

    assign wr_word[h*CODE_W+:CODE_W] = {ecc, wr_sel_data[h*HALF_W+:HALF_W]};
  end

  assign inj_hit   = wr_en && inj_valid && (wr_addr == inj_row);
  assign wr_stored = wr_word ^ (inj_hit ? inj_flip : '0);

  // ---------------------------------------------------------------------------
  // READ ARBITRATION
  // ---------------------------------------------------------------------------
  logic [  READER_W-1:0] rd_idx;
  logic                  rd_en;
  logic [SLOT_ROW_W-1:0] rd_addr;
  logic                  rd_sel_nocheck;

  eh_rr_arb #(
      .N      (READERS),
      .INDEX_W(READER_W)
  ) u_rd_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rd_req),
      .accept(1'b1),
      .grant (rd_grant),
      .index (rd_idx),
      .any   (rd_en)
  );

  always_comb begin
    rd_addr        = '0;
    rd_sel_nocheck = 1'b0;
    for (int r = 0; r < READERS; r++) begin
      rd_addr        = rd_addr | (rd_grant[r] ? {rd_slot[r], rd_beat[r]} : '0);
      rd_sel_nocheck = rd_sel_nocheck | (rd_grant[r] && rd_nocheck[r]);
    end
  end

  // ---------------------------------------------------------------------------
  // STORAGE
  // ---------------------------------------------------------------------------
  // The RAM write lags the grant by one cycle, and a read of the row in the write register takes the
  // register instead of the RAM. The macro returns X for a read of the row it writes in the same cycle,
  // and the lag keeps the read of a row written in the grant cycle returning the old word.
  logic                             wr_pend_q;
  logic [SLOT_ROW_W-1:0]            wr_pend_addr_q;
  logic [    WORD_W-1:0]            wr_pend_word_q;
  logic [   READERS-1:0]            rd_pend_each;
  logic                             rd_bypass;
  logic [    WORD_W-1:0]            ram_word;
  logic [    WORD_W-1:0]            rd_word;
  logic [     SLOTS-1:0][BEATS-1:0] poison_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pend_q <= 1'b0;
    end else begin
      wr_pend_q <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_en) begin
      wr_pend_addr_q <= wr_addr;
      wr_pend_word_q <= wr_stored;
    end
  end

  // each reader's address is compared beside the arbitration, like its poison flop
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      rd_pend_each[r] = wr_pend_q && ({rd_slot[r], rd_beat[r]} == wr_pend_addr_q);
    end
  end

  assign rd_bypass = (rd_grant & rd_pend_each) != '0;

  eh_sram_2p #(
      .DEPTH(SLOTS * BEATS),
      .WIDTH(WORD_W)
  ) u_sram (
      .clk    (clk),
      .wr_en  (wr_pend_q),
      .wr_addr(wr_pend_addr_q),
      .wr_data(wr_pend_word_q),
      .rd_en  (rd_en && !rd_bypass),
      .rd_addr(rd_addr),
      .rd_data(ram_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      poison_q <= '0;
    end else if (wr_en) begin
      poison_q[wr_addr[SLOT_ROW_W-1:BEAT_W]][wr_addr[BEAT_W-1:0]] <= wr_sel_poison;
    end
  end

  // ---------------------------------------------------------------------------
  // RAM READ STAGE
  // ---------------------------------------------------------------------------
  logic                s1_valid_q;
  logic [READER_W-1:0] s1_reader_q;
  logic [  SLOT_W-1:0] s1_slot_q;
  logic                s1_poison_q;
  logic                s1_nocheck_q;
  logic                s1_bypass_q;
  logic [  WORD_W-1:0] s1_bypass_word_q;
  logic [ READERS-1:0] rd_poison_each;

  // Each reader's poison flop is picked from its own address, beside the arbitration rather than behind it.
  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      rd_poison_each[r] = poison_q[rd_slot[r]][rd_beat[r]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= rd_en;
    end
  end

  // the poison flop is sampled with the RAM, so a same-cycle write is seen by neither
  always_ff @(posedge clk) begin
    if (rd_en) begin
      s1_reader_q  <= rd_idx;
      s1_slot_q    <= rd_addr[SLOT_ROW_W-1:BEAT_W];
      s1_poison_q  <= (rd_grant & rd_poison_each) != '0;
      s1_nocheck_q <= rd_sel_nocheck;
      s1_bypass_q  <= rd_bypass;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en && rd_bypass) begin
      s1_bypass_word_q <= wr_pend_word_q;
    end
  end

  assign rd_word = s1_bypass_q ? s1_bypass_word_q : ram_word;

  // ---------------------------------------------------------------------------
  // DECODE AND CORRECT
  // ---------------------------------------------------------------------------
  logic [1:0]        half_ce;
  logic [1:0]        half_ue;
  logic [DATA_W-1:0] dec_data;

  // correctable errors are fixed on the way out and stay in the RAM until the beat is written again
  for (genvar h = 0; h < 2; h++) begin : g_dec
    eh_secded_dec #(
        .DATA_W(HALF_W),
        .ECC_W (LB_ECC_W)
    ) u_dec (
        .data    (rd_word[h*CODE_W+:HALF_W]),
        .ecc     (rd_word[h*CODE_W+HALF_W+:LB_ECC_W]),
        .data_out(dec_data[h*HALF_W+:HALF_W]),
        .ce      (half_ce[h]),
        .ue      (half_ue[h])
    );
  end

  assign out_valid  = s1_valid_q;
  assign out_reader = s1_reader_q;
  assign out_slot   = s1_slot_q;
  // Forced poison skips the check and reads as zero, because the slot may hold a stale or never
  // written word whose check bits would raise a false LB_UE or LB_CE.
  assign out_data   = s1_nocheck_q ? '0 : dec_data;
  assign out_ue     = s1_valid_q && !s1_nocheck_q && (half_ue != '0);
  assign out_ce     = s1_valid_q && !s1_nocheck_q && (half_ce != '0) && (half_ue == '0);
  assign out_poison = s1_poison_q || s1_nocheck_q || (half_ue != '0);

endmodule
