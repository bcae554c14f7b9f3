// Read side of one I/O port: AR acceptance, line requests, and R beats from the line buffer.
module eh_io_rd
  import eh_pkg::*;
  import eh_io_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept, // port out of reset and initialized

    // AXI AR, R
    input  logic [   AXI_ID_W-1:0] arid,
    input  logic [     ADDR_W-1:0] araddr,
    input  logic [  AXI_LEN_W-1:0] arlen,
    input  logic [ AXI_SIZE_W-1:0] arsize,
    input  logic [AXI_BURST_W-1:0] arburst,
    input  logic                   arvalid,
    output logic                   arready,
    output logic [   AXI_ID_W-1:0] rid,
    output logic [     DATA_W-1:0] rdata,
    output logic [ AXI_RESP_W-1:0] rresp,
    output logic                   rlast,
    output logic                   rvalid,
    input  logic                   rready,

    // line requests
    output logic                   line_valid,
    output logic [   AXI_ID_W-1:0] line_id,
    output logic [LINE_ADDR_W-1:0] line_addr,
    input  logic                   line_take,
    input  logic                   alloc_valid,
    input  logic [      TRK_W-1:0] alloc_trk,
    output logic                   line_retire,

    // engine events
    input  logic [NUM_TRK-1:0] rdata_ready,
    output logic [NUM_TRK-1:0] rdata_taken,

    // line buffer reads
    output logic              lb_valid,
    input  logic              lb_grant,
    output logic [ TRK_W-1:0] lb_trk,
    output logic [BEAT_W-1:0] lb_beat,
    input  logic              lb_rvalid,
    input  logic [DATA_W-1:0] lb_rdata,
    input  logic              lb_rpoison
);

  typedef struct packed {
    logic             trk_valid;
    logic [TRK_W-1:0] trk;
  } rline_t;

  // a beat on its way to the R buffer, with or without a line buffer read
  typedef struct packed {
    logic                valid;
    logic                from_lb;
    logic [AXI_ID_W-1:0] id;
    logic                last;
    logic                line_end;
    logic [TRK_W-1:0]    trk;
  } rtag_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic                err;
    logic                last;
    logic                line_end;
    logic [TRK_W-1:0]    trk;
    logic [DATA_W-1:0]   data;
  } rbeat_t;

  localparam int unsigned CMD_IDX_W = CMD_PTR_W - 1;
  localparam int unsigned LINE_IDX_W = LINE_PTR_W - 1;
  localparam int unsigned RBUF_CNT_W = $clog2(RBUF_DEPTH + 1);

  io_cmd_t                     ar_cmd;
  io_cmd_t                     cmd_q                                              [ CMD_DEPTH];
  logic    [    CMD_PTR_W-1:0] cmd_put_q;
  logic    [    CMD_PTR_W-1:0] cmd_issue_q;
  logic    [    CMD_PTR_W-1:0] cmd_read_q;
  rline_t                      line_q                                             [LINE_DEPTH];
  logic    [   LINE_PTR_W-1:0] line_put_q;
  logic    [   LINE_PTR_W-1:0] line_alloc_q;
  logic    [   LINE_PTR_W-1:0] line_read_q;
  logic    [   LINE_PTR_W-1:0] line_retire_q;
  logic    [BURST_LINES_W-1:0] issue_count_q;
  logic    [    AXI_LEN_W-1:0] read_beat_q;
  rtag_t                       tag_q                                              [ LB_RD_LAT];
  logic    [      NUM_TRK-1:0] taken_q;
  logic    [   LINE_DEPTH-1:0] ready_q;  // the slot's tracker has the line's data
  logic                        alloc_q;
  logic    [        TRK_W-1:0] alloc_trk_q;

  logic    [    CMD_IDX_W-1:0] issue_idx;
  logic    [    CMD_IDX_W-1:0] read_idx;
  logic    [   LINE_IDX_W-1:0] read_slot;
  logic                        ar_fire;
  logic                        issue_pending;
  logic                        issue_skip;
  logic                        line_room;
  logic                        line_ready;
  logic                        read_pending;
  logic                        credit;
  logic                        err_beat;
  logic                        beat_go;
  rtag_t                       tag_in;
  rtag_t                       tag_out;
  rbeat_t                      rbuf_in;
  rbeat_t                      rbuf_head;
  rbeat_t                      rbuf_out;
  logic                        rbuf_empty;
  logic    [   RBUF_CNT_W-1:0] rbuf_count;
  logic    [   RBUF_CNT_W-1:0] in_flight;
  logic                        r_fire;
  logic                        unused_rbuf_full;

  // AR ACCEPTANCE
  eh_io_burst u_burst (
      .id   (arid),
      .addr (araddr),
      .len  (arlen),
      .size (arsize),
      .burst(arburst),
      .cmd  (ar_cmd)
  );

  assign arready = accept && (cmd_put_q - cmd_read_q) != CMD_PTR_W'(CMD_DEPTH);
  assign ar_fire = arvalid && arready;

  // The command's line field steps on to the next line as each one is taken, so the line request
  // leaves a register without an adder in front of the port.
  always_ff @(posedge clk) begin
    if (ar_fire) begin
      cmd_q[cmd_put_q[CMD_IDX_W-1:0]] <= ar_cmd;
    end
    if (line_take) begin
      cmd_q[issue_idx].line <= cmd_q[issue_idx].line + 1'b1;
    end
  end

  // LINE REQUESTS
  assign issue_idx = cmd_issue_q[CMD_IDX_W-1:0];
  assign issue_pending = cmd_issue_q != cmd_put_q;
  assign issue_skip = issue_pending && !cmd_q[issue_idx].legal;

  assign line_room = (line_put_q - line_retire_q) != LINE_PTR_W'(LINE_DEPTH);
  assign line_valid = issue_pending && cmd_q[issue_idx].legal && line_room;
  assign line_id = cmd_q[issue_idx].id;
  assign line_addr = cmd_q[issue_idx].line;

  // BEAT ISSUE
  // A beat is started only while the R buffer has room for it and every beat still in flight, so the
  // line buffer read never has to wait for RREADY. SLVERR beats take the same path to keep R in order.
  always_comb begin
    in_flight = '0;
    for (int s = 0; s < LB_RD_LAT; s++) begin
      in_flight = in_flight + RBUF_CNT_W'(tag_q[s].valid);
    end
  end

  assign credit = (rbuf_count + in_flight) < RBUF_CNT_W'(RBUF_DEPTH);
  assign read_idx = cmd_read_q[CMD_IDX_W-1:0];
  assign read_pending = cmd_read_q != cmd_put_q;
  assign read_slot = line_read_q[LINE_IDX_W-1:0];

  assign lb_trk = line_q[read_slot].trk;
  assign line_ready = line_read_q != line_put_q && line_q[read_slot].trk_valid && ready_q[read_slot];
  assign lb_valid = read_pending && cmd_q[read_idx].legal && credit && line_ready;
  assign lb_beat = read_beat_q[BEAT_W-1:0];
  assign err_beat = read_pending && !cmd_q[read_idx].legal && credit;
  assign beat_go = (lb_valid && lb_grant) || err_beat;

  always_comb begin
    tag_in          = '0;
    tag_in.valid    = beat_go;
    tag_in.from_lb  = cmd_q[read_idx].legal;
    tag_in.id       = cmd_q[read_idx].id;
    tag_in.last     = read_beat_q == cmd_q[read_idx].len;
    tag_in.line_end = cmd_q[read_idx].legal && read_beat_q[BEAT_W-1:0] == BEAT_W'(BEATS - 1);
    tag_in.trk      = line_q[read_slot].trk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < LB_RD_LAT; s++) begin
        tag_q[s] <= '0;
      end
    end else begin
      tag_q[0] <= tag_in;
      for (int s = 1; s < LB_RD_LAT; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  // R BUFFER
  assign tag_out          = tag_q[LB_RD_LAT-1];
  assign rbuf_in.id       = tag_out.id;
  // A line buffer beat that does not come back in time is answered as poisoned rather than with stale data.
  assign rbuf_in.err      = !tag_out.from_lb || !lb_rvalid || lb_rpoison;
  assign rbuf_in.last     = tag_out.last;
  assign rbuf_in.line_end = tag_out.line_end;
  assign rbuf_in.trk      = tag_out.trk;
  assign rbuf_in.data     = tag_out.from_lb ? lb_rdata : '0;

  eh_fifo #(
      .WIDTH($bits(rbeat_t)),
      .DEPTH(RBUF_DEPTH)
  ) u_rbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .push (tag_out.valid),
      .wdata(rbuf_in),
      .pop  (r_fire),
      .rdata(rbuf_head),
      .empty(rbuf_empty),
      .full (unused_rbuf_full),
      .count(rbuf_count)
  );

  // the head reads as zero while the buffer is empty, so that no output is unknown after reset
  assign rbuf_out = rbuf_empty ? '0 : rbuf_head;

  assign rvalid = !rbuf_empty;
  assign rid    = rbuf_out.id;
  assign rdata  = rbuf_out.data;
  assign rresp  = rbuf_out.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign rlast  = rbuf_out.last;
  assign r_fire = rvalid && rready;

  // The engine frees the slot on this pulse, one cycle after the last beat of the line left on R.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= '0;
      if (r_fire && rbuf_out.line_end) begin
        taken_q[rbuf_out.trk] <= 1'b1;
      end
    end
  end

  assign rdata_taken = taken_q;
  assign line_retire = r_fire && rbuf_out.line_end;

  // POINTERS AND COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_put_q     <= '0;
      cmd_issue_q   <= '0;
      cmd_read_q    <= '0;
      line_put_q    <= '0;
      line_alloc_q  <= '0;
      line_read_q   <= '0;
      line_retire_q <= '0;
      issue_count_q <= '0;
      read_beat_q   <= '0;
    end else begin
      if (ar_fire) begin
        cmd_put_q <= cmd_put_q + 1'b1;
      end

      if (issue_skip) begin
        cmd_issue_q <= cmd_issue_q + 1'b1;
      end else if (line_take) begin
        line_put_q <= line_put_q + 1'b1;
        if (issue_count_q == cmd_q[issue_idx].lines_m1) begin
          issue_count_q <= '0;
          cmd_issue_q   <= cmd_issue_q + 1'b1;
        end else begin
          issue_count_q <= issue_count_q + 1'b1;
        end
      end

      if (alloc_q) begin
        line_alloc_q <= line_alloc_q + 1'b1;
      end

      if (beat_go) begin
        if (read_beat_q == cmd_q[read_idx].len) begin
          read_beat_q <= '0;
          cmd_read_q  <= cmd_read_q + 1'b1;
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
        if (tag_in.line_end) begin
          line_read_q <= line_read_q + 1'b1;
        end
      end

      if (line_retire) begin
        line_retire_q <= line_retire_q + 1'b1;
      end
    end
  end

  // LINE TABLE
  // The allocation is registered before it reaches the table, and each slot registers its tracker's
  // data-ready flag, so neither the tracker table nor the engine's flags reach the line buffer request in
  // the same cycle. A flag is one cycle late and only counts while the slot holds a tracker, which it did
  // in the cycle before as well.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
    end else begin
      alloc_q <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    alloc_trk_q <= alloc_trk;
  end

  for (genvar e = 0; e < LINE_DEPTH; e++) begin : g_line
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_q[e] <= '0;
      end else if (line_take && line_put_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e)) begin
        line_q[e] <= '0;
      end else if (alloc_q && line_alloc_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e)) begin
        line_q[e].trk_valid <= 1'b1;
        line_q[e].trk       <= alloc_trk_q;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ready_q[e] <= 1'b0;
      end else begin
        ready_q[e] <= line_q[e].trk_valid && rdata_ready[line_q[e].trk];
      end
    end
  end

endmodule
