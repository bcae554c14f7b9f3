// Filter walker beside the lookups: scrub grid, ERR way clear and sweep passes, with its own decoder.
module eh_filter_walk
  import eh_pkg::*;
  import eh_filter_pkg::*;
#(
    parameter int unsigned LOOKUP_SLOTS = 3
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

          eh_walk_if.filter     walk,
          eh_walk_trk_if.walker trk,
          eh_err_if.filter      err,

    // LOOKUPS
    input logic [LOOKUP_SLOTS-1:0]            lookup_valid,  // F1 to F3
    input logic [LOOKUP_SLOTS-1:0][SET_W-1:0] lookup_set,
    input logic                               f3_bank_write,
    input logic [      BANK_W-1:0]            f3_bank,
    input logic [   NUM_BANKS-1:0]            f0_wait_banks,  // banks of the lookups offered to F0, late
    input logic                               reissue_fire,  // late
    input logic [       SET_W-1:0]            reissue_set,
    input logic                               alloc_fire,    // late
    input logic [       SET_W-1:0]            alloc_set,
    input logic                               f2_valid,

    // INJECTION
    input  logic                     inj_open,     // armed and not taken yet
    input  logic                     inj_any_set,
    input  logic [        SET_W-1:0] inj_set,
    input  logic [        WAY_W-1:0] inj_way,
    input  logic [FILTER_WORD_W-1:0] inj_flip,
    output logic                     inj_take,
    output logic                     inj_written,

    // BANKS
    output logic                                  rd_valid,
    output logic [   BANK_W-1:0]                  rd_bank,
    output logic [    ROW_W-1:0]                  rd_row,
    input  logic [NUM_BANKS-1:0][ ROW_BITS-1:0]   bank_entry_rd,
    input  logic [NUM_BANKS-1:0][PLRU_BITS-1:0]   bank_plru_rd,
    output logic                                  wr_entry_en,
    output logic                                  wr_plru_en,
    output logic [   BANK_W-1:0]                  wr_bank,
    output logic [    ROW_W-1:0]                  wr_row,
    output logic [ ROW_BITS-1:0]                  wr_data,
    output logic [ ROW_BITS-1:0]                  wr_mask,

    // INTERLOCK
    output logic [LOOKUP_SLOTS-1:0]            lock_valid,  // W1 to W3, rows that hold lookups
    output logic [LOOKUP_SLOTS-1:0][SET_W-1:0] lock_set,
    output logic [   NUM_BANKS-1:0]            hold_banks   // kept from lookups, from registered state
);

  eh_walk_pick_if #(.SLOTS(LOOKUP_SLOTS)) pick_if ();

  eh_filter_walk_sched #(
      .LOOKUP_SLOTS(LOOKUP_SLOTS)
  ) u_sched (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .walk         (walk),
      .pick_if      (pick_if.sched),
      .lookup_valid (lookup_valid),
      .lookup_set   (lookup_set),
      .f3_bank_write(f3_bank_write),
      .f3_bank      (f3_bank),
      .reissue_fire (reissue_fire),
      .reissue_set  (reissue_set),
      .alloc_fire   (alloc_fire),
      .alloc_set    (alloc_set),
      .hold_banks   (hold_banks)
  );

  eh_filter_walk_rows #(
      .LOOKUP_SLOTS(LOOKUP_SLOTS)
  ) u_rows (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (init_done),
      .walk         (walk),
      .trk          (trk),
      .err          (err),
      .pick_if      (pick_if.rows),
      .f3_bank_write(f3_bank_write),
      .f3_bank      (f3_bank),
      .f0_wait_banks(f0_wait_banks),
      .reissue_fire (reissue_fire),
      .reissue_set  (reissue_set),
      .alloc_fire   (alloc_fire),
      .alloc_set    (alloc_set),
      .f2_valid     (f2_valid),
      .inj_open     (inj_open),
      .inj_any_set  (inj_any_set),
      .inj_set      (inj_set),
      .inj_way      (inj_way),
      .inj_flip     (inj_flip),
      .inj_take     (inj_take),
      .inj_written  (inj_written),
      .bank_entry_rd(bank_entry_rd),
      .bank_plru_rd (bank_plru_rd),
      .wr_entry_en  (wr_entry_en),
      .wr_plru_en   (wr_plru_en),
      .wr_bank      (wr_bank),
      .wr_row       (wr_row),
      .wr_data      (wr_data),
      .wr_mask      (wr_mask),
      .lock_valid   (lock_valid),
      .lock_set     (lock_set)
  );

  assign rd_valid = pick_if.rd_valid;
  assign rd_bank  = bank_of(pick_if.rd_set);
  assign rd_row   = row_of(pick_if.rd_set);

endmodule
