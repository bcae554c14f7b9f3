// Upstream receive buffers of one cluster link: RSP up and DAT up, always sunk.
module eh_router_up
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic fenced,     // flits dropped, buffers emptied, no credits
    input logic readmit,

    // LINK
    input  logic         rspu_valid,
    input  rsp_up_flit_t rspu_flit,
    output logic         rspu_credit,
    input  logic         datu_valid,
    input  dat_up_flit_t datu_flit,
    output logic         datu_credit,

    // BUFFER HEADS
    output logic         rsp_head_valid,
    output rsp_up_flit_t rsp_head,
    input  logic         rsp_pop,
    output logic         dat_head_valid,
    output dat_up_flit_t dat_head,
    input  logic         dat_pop
);

  localparam int unsigned RSP_W = $bits(rsp_up_flit_t);
  localparam int unsigned DAT_W = $bits(dat_up_flit_t);

  // ---------------------------------------------------------------------------
  // RSP UP
  // ---------------------------------------------------------------------------
  // Entries of a fenced cluster leave one a cycle without being delivered, so no late answer of it
  // reaches a tracker that was answered on its behalf.
  logic rsp_empty;
  logic rsp_drop;

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH(RSP_W),
      .DEPTH(RSP_UP_CREDITS)
  ) u_rsp_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (rspu_valid && !fenced),
      .wdata(rspu_flit),
      .pop  (rsp_pop || rsp_drop),
      .rdata(rsp_head),
      .empty(rsp_empty),
      .full (),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign rsp_head_valid = !rsp_empty && !fenced;
  assign rsp_drop       = !rsp_empty && fenced;

  eh_credit_return #(
      .CREDITS(RSP_UP_CREDITS)
  ) u_rsp_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .fenced   (fenced),
      .readmit  (readmit),
      .freed    (rsp_pop),
      .credit   (rspu_credit)
  );

  // ---------------------------------------------------------------------------
  // DAT UP
  // ---------------------------------------------------------------------------
  // The head is a register in front of a FIFO, so the lane arbitration and everything behind it
  // start from flops rather than from a read mux. A flit that arrives at an empty queue still shows
  // at the head in the next cycle. The head and the FIFO hold at most the credits, so the FIFO never
  // fills.
  logic dat_empty;
  logic dat_drop;

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH   (DAT_W),
      .DEPTH   (DAT_UP_CREDITS),
      .HEAD_REG(1'b1)
  ) u_dat_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (datu_valid && !fenced),
      .wdata(datu_flit),
      .pop  (dat_pop || dat_drop),
      .rdata(dat_head),
      .empty(dat_empty),
      .full (),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign dat_head_valid = !dat_empty && !fenced;
  assign dat_drop       = !dat_empty && fenced;

  eh_credit_return #(
      .CREDITS(DAT_UP_CREDITS)
  ) u_dat_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_done(init_done),
      .fenced   (fenced),
      .readmit  (readmit),
      .freed    (dat_pop),
      .credit   (datu_credit)
  );

endmodule
