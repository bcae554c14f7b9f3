// Memory write side: write queue, AW issue, W data read from the slots, and B.
module eh_mem_wr
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // ENGINE
    input  logic                   wr_valid,
    output logic                   wr_ready,
    input  logic [      TRK_W-1:0] wr_trk,
    input  logic [LINE_ADDR_W-1:0] wr_line,
    input  logic                   wr_poison,
    input  logic                   wr_masked,
    output logic                   wr_done,
    output logic [      TRK_W-1:0] wr_done_trk,
    output logic                   wr_done_err,

    // SLOT READS
    output logic              lbr_valid,
    input  logic              lbr_ready,
    output logic [ TRK_W-1:0] lbr_trk,
    output logic [BEAT_W-1:0] lbr_beat,
    input  logic              lbr_rvalid,
    input  logic [DATA_W-1:0] lbr_rdata,
    input  logic              lbr_rpoison,

    // BYTE MASKS
    output logic [ TRK_W-1:0] mask_trk,
    output logic [BEAT_W-1:0] mask_beat,
    input  logic [STRB_W-1:0] mask_strb,

    // AXI AW, W AND B
    output logic [MEM_ID_W-1:0] mem_awid,
    output logic [  ADDR_W-1:0] mem_awaddr,
    output logic                mem_awvalid,
    input  logic                mem_awready,
    output logic [  DATA_W-1:0] mem_wdata,
    output logic [  STRB_W-1:0] mem_wstrb,
    output logic                mem_wlast,
    output logic                mem_wuser,
    output logic                mem_wvalid,
    input  logic                mem_wready,
    input  logic [MEM_ID_W-1:0] mem_bid,
    input  logic [         1:0] mem_bresp,
    input  logic                mem_bvalid,
    output logic                mem_bready
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned WBUF_DEPTH = 4;  // covers the read latency at one beat a cycle
  localparam int unsigned SPACE_W = $clog2(WBUF_DEPTH + LB_RD_LAT + 1);
  localparam int unsigned AW_ENTRY_W = TRK_W + LINE_ADDR_W;
  localparam int unsigned W_ENTRY_W = TRK_W + 2;
  localparam int unsigned WBUF_W = DATA_W + STRB_W + 2;
  localparam logic [1:0] RESP_OKAY = 2'b00;

  // ---------------------------------------------------------------------------
  // WRITE QUEUES, address and data sides in the same order
  // ---------------------------------------------------------------------------
  logic                  aw_empty;
  logic                  aw_full;
  logic                  aw_pop;
  logic [AW_ENTRY_W-1:0] aw_head;
  logic                  w_empty;
  logic                  w_full;
  logic                  w_pop;
  logic [     TRK_W-1:0] w_head_trk;
  logic                  w_head_poison;
  logic                  w_head_masked;
  logic                  accept;

  assign wr_ready = !aw_full && !w_full;
  assign accept   = wr_valid && wr_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH(AW_ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_aw_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (accept),
      .wdata({wr_trk, wr_line}),
      .pop  (aw_pop),
      .rdata(aw_head),
      .empty(aw_empty),
      .full (aw_full),
      .count()
  );

  eh_fifo #(
      .WIDTH(W_ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_w_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (accept),
      .wdata({wr_trk, wr_poison, wr_masked}),
      .pop  (w_pop),
      .rdata({w_head_trk, w_head_poison, w_head_masked}),
      .empty(w_empty),
      .full (w_full),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // AW
  // ---------------------------------------------------------------------------
  logic                   aw_valid_q;
  logic [      TRK_W-1:0] aw_trk_q;
  logic [LINE_ADDR_W-1:0] aw_line_q;
  logic                   aw_free;

  assign aw_free = !aw_valid_q || mem_awready;
  assign aw_pop  = init_done && aw_free && !aw_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_free) begin
      aw_valid_q <= aw_pop;
    end
  end

  // AW fields are reset too, so that no output is unknown after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_trk_q  <= '0;
      aw_line_q <= '0;
    end else if (aw_pop) begin
      {aw_trk_q, aw_line_q} <= aw_head;
    end
  end

  assign mem_awvalid = aw_valid_q;
  assign mem_awid    = aw_trk_q;
  assign mem_awaddr  = {aw_line_q, OFFSET_W'(0)};

  // ---------------------------------------------------------------------------
  // SLOT READS INTO THE WRITE DATA BUFFER
  // ---------------------------------------------------------------------------
  // A read is issued only when the buffer has room for it beside the reads in flight.
  logic [  SPACE_W-1:0] wbuf_count;
  logic [  SPACE_W-1:0] inflight_q;
  logic [   BEAT_W-1:0] issue_beat_q;
  logic                 issue;
  logic [LB_RD_LAT-1:0] pipe_last_q;
  logic [LB_RD_LAT-1:0] pipe_poison_q;
  logic [STRB_W-1:0]    pipe_strb_q    [LB_RD_LAT];

  assign lbr_valid = init_done && !w_empty && ((wbuf_count + inflight_q) < SPACE_W'(WBUF_DEPTH));
  assign lbr_trk   = w_head_trk;
  assign lbr_beat  = issue_beat_q;
  assign issue     = lbr_valid && lbr_ready;
  assign w_pop     = issue && (issue_beat_q == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_beat_q <= '0;
      inflight_q   <= '0;
    end else begin
      inflight_q <= inflight_q + SPACE_W'(issue) - SPACE_W'(lbr_rvalid);
      if (issue) begin
        issue_beat_q <= issue_beat_q + 1'b1;
      end
    end
  end

  // A masked write takes the I/O write's byte mask of each beat as WSTRB, every other write all ones.
  assign mask_trk  = w_head_trk;
  assign mask_beat = issue_beat_q;

  always_ff @(posedge clk) begin
    pipe_last_q    <= {pipe_last_q[LB_RD_LAT-2:0], w_pop};
    pipe_poison_q  <= {pipe_poison_q[LB_RD_LAT-2:0], w_head_poison};
    pipe_strb_q[0] <= w_head_masked ? mask_strb : '1;
    for (int s = 1; s < LB_RD_LAT; s++) begin
      pipe_strb_q[s] <= pipe_strb_q[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // W
  // ---------------------------------------------------------------------------
  logic                            wbuf_empty;
  logic [$clog2(WBUF_DEPTH+1)-1:0] wbuf_fill;
  logic [              WBUF_W-1:0] wbuf_head;

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH(WBUF_W),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .push (lbr_rvalid),
      .wdata({pipe_last_q[LB_RD_LAT-1], lbr_rpoison || pipe_poison_q[LB_RD_LAT-1], pipe_strb_q[LB_RD_LAT-1],
              lbr_rdata}),
      .pop  (mem_wvalid && mem_wready),
      .rdata(wbuf_head),
      .empty(wbuf_empty),
      .full (),
      .count(wbuf_fill)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // W fields read as zero while the buffer is empty, so that no output is unknown after reset
  assign {mem_wlast, mem_wuser, mem_wstrb, mem_wdata} = wbuf_empty ? '0 : wbuf_head;

  assign wbuf_count = SPACE_W'(wbuf_fill);
  assign mem_wvalid = !wbuf_empty;

  // ---------------------------------------------------------------------------
  // B
  // ---------------------------------------------------------------------------
  logic b_ready_q;
  logic b_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      b_ready_q <= 1'b1;
      b_valid_q <= mem_bvalid && b_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_bvalid) begin
      wr_done_trk <= mem_bid;
      wr_done_err <= (mem_bresp != RESP_OKAY);
    end
  end

  assign mem_bready = b_ready_q;
  assign wr_done    = b_valid_q;

endmodule
