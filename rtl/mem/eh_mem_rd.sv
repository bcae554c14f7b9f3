// Memory read side: read queue, AR issue and R beats into the tracker slots.
module eh_mem_rd
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // ENGINE
    input  logic                   rd_valid,
    input  logic [      TRK_W-1:0] rd_trk,
    input  logic [LINE_ADDR_W-1:0] rd_line,
    output logic                   rd_done,
    output logic [      TRK_W-1:0] rd_done_trk,
    output logic                   rd_done_poison,

    // SLOT WRITES, never refused
    output logic              lbw_valid,
    output logic [ TRK_W-1:0] lbw_trk,
    output logic [BEAT_W-1:0] lbw_beat,
    output logic [DATA_W-1:0] lbw_data,
    output logic              lbw_poison,

    // ERROR REPORT
    output logic             mem_poison,
    output logic [TRK_W-1:0] mem_poison_trk,

    // AXI AR AND R
    output logic [MEM_ID_W-1:0] mem_arid,
    output logic [  ADDR_W-1:0] mem_araddr,
    output logic                mem_arvalid,
    input  logic                mem_arready,
    input  logic [MEM_ID_W-1:0] mem_rid,
    input  logic [  DATA_W-1:0] mem_rdata,
    input  logic [         1:0] mem_rresp,
    input  logic                mem_ruser,
    input  logic                mem_rvalid,
    output logic                mem_rready
);

  localparam int unsigned ENTRY_W = TRK_W + LINE_ADDR_W;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // READ QUEUE, one entry per tracker
  // ---------------------------------------------------------------------------
  logic                   queue_empty;
  logic [    ENTRY_W-1:0] queue_head;
  logic                   stage_valid_q;
  logic [    ENTRY_W-1:0] stage_entry_q;
  logic                   ar_valid_q;
  logic [      TRK_W-1:0] ar_trk_q;
  logic [LINE_ADDR_W-1:0] ar_line_q;
  logic                   ar_free;
  logic                   from_queue;
  logic                   bypass;

  // an empty queue hands the F2 read straight to the AR register, to meet the miss latency
  assign ar_free    = !ar_valid_q || mem_arready;
  assign from_queue = init_done && ar_free && !queue_empty;
  assign bypass     = init_done && ar_free && queue_empty && !stage_valid_q && rd_valid;

  // A read that misses the bypass is registered and pushed in the next cycle, so the queue's write
  // enable comes from a flop. The bypass stays closed while the stage is full, to keep reads in order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= rd_valid && !bypass;
    end
  end

  always_ff @(posedge clk) begin
    stage_entry_q <= {rd_trk, rd_line};
  end

  /* verilator lint_off PINCONNECTEMPTY */
  eh_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_TRK)
  ) u_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .push (stage_valid_q),
      .wdata(stage_entry_q),
      .pop  (from_queue),
      .rdata(queue_head),
      .empty(queue_empty),
      .full (),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // AR
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= from_queue || bypass;
    end
  end

  // AR fields are reset too, so that no output is unknown after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_trk_q  <= '0;
      ar_line_q <= '0;
    end else if (from_queue) begin
      {ar_trk_q, ar_line_q} <= queue_head;
    end else if (bypass) begin
      ar_trk_q  <= rd_trk;
      ar_line_q <= rd_line;
    end
  end

  assign mem_arvalid = ar_valid_q;
  assign mem_arid    = ar_trk_q;
  assign mem_araddr  = {ar_line_q, OFFSET_W'(0)};

  // ---------------------------------------------------------------------------
  // R INPUT REGISTER
  // ---------------------------------------------------------------------------
  logic              r_ready_q;
  logic              r_valid_q;
  logic [ TRK_W-1:0] r_id_q;
  logic [DATA_W-1:0] r_data_q;
  logic              r_poison_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      r_ready_q <= 1'b1;
      r_valid_q <= mem_rvalid && r_ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_rvalid) begin
      r_id_q     <= mem_rid;
      r_data_q   <= mem_rdata;
      r_poison_q <= mem_ruser || (mem_rresp == RESP_SLVERR) || (mem_rresp == RESP_DECERR);
    end
  end

  assign mem_rready = r_ready_q;

  // ---------------------------------------------------------------------------
  // BEAT COUNT PER TRACKER, IDS MAY INTERLEAVE
  // ---------------------------------------------------------------------------
  logic [NUM_TRK-1:0][BEAT_W-1:0] beat_q;
  logic [NUM_TRK-1:0]             poisoned_q;
  logic [ BEAT_W-1:0]             beat;
  logic                           last;

  assign beat = beat_q[r_id_q];
  assign last = (beat == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q     <= '0;
      poisoned_q <= '0;
    end else if (r_valid_q) begin
      beat_q[r_id_q]     <= beat + 1'b1;
      poisoned_q[r_id_q] <= !last && (poisoned_q[r_id_q] || r_poison_q);
    end
  end

  assign lbw_valid      = r_valid_q;
  assign lbw_trk        = r_id_q;
  assign lbw_beat       = beat;
  assign lbw_data       = r_data_q;
  assign lbw_poison     = r_poison_q;

  assign rd_done        = r_valid_q && last;
  assign rd_done_trk    = r_id_q;
  assign rd_done_poison = poisoned_q[r_id_q] || r_poison_q;

  assign mem_poison     = r_valid_q && r_poison_q;
  assign mem_poison_trk = r_id_q;

endmodule
