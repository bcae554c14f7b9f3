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
  localparam int unsigned TAIL_PTR_W = $clog2(DAT_UP_CREDITS);
  localparam int unsigned TAIL_COUNT_W = TAIL_PTR_W + 1;

  logic                    dat_empty;
  logic                    dat_drop;
  logic                    dat_push;
  logic                    head_free;
  logic                    tail_empty;
  logic                    tail_push;
  logic                    tail_pop;
  dat_up_flit_t            tail_head;
  dat_up_flit_t            tail_mem      [DAT_UP_CREDITS];
  logic [  TAIL_PTR_W-1:0] tail_wr_ptr;
  logic [  TAIL_PTR_W-1:0] tail_rd_ptr;
  logic [TAIL_COUNT_W-1:0] tail_count;

  assign dat_push  = datu_valid && !fenced;
  assign head_free = dat_empty || dat_pop || dat_drop;
  assign tail_push = dat_push && !(head_free && tail_empty);
  assign tail_pop  = head_free && !tail_empty;

  // FIFO
  // Every arriving flit is written at the write pointer, and only the pointers wait for the pop, which
  // comes late from the line buffer. A flit that goes straight to the head leaves a free slot written.
  always_ff @(posedge clk) begin
    if (dat_push) begin
      tail_mem[tail_wr_ptr] <= datu_flit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_wr_ptr <= '0;
      tail_rd_ptr <= '0;
      tail_count  <= '0;
    end else begin
      if (tail_push) begin
        tail_wr_ptr <= tail_wr_ptr + 1'b1;
      end
      if (tail_pop) begin
        tail_rd_ptr <= tail_rd_ptr + 1'b1;
      end
      tail_count <= tail_count + TAIL_COUNT_W'(tail_push) - TAIL_COUNT_W'(tail_pop);
    end
  end

  assign tail_head  = tail_mem[tail_rd_ptr];
  assign tail_empty = tail_count == '0;

  // HEAD
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dat_empty <= 1'b1;
    end else if (head_free) begin
      dat_empty <= tail_empty && !dat_push;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      dat_head <= tail_empty ? datu_flit : tail_head;
    end
  end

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
