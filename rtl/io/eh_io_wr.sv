// Write side of one I/O port: AW and W acceptance, line requests in ID order, and B responses.
module eh_io_wr
  import eh_pkg::*;
  import eh_io_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept, // port out of reset and initialized

    // AXI AW, W, B
    input  logic [   AXI_ID_W-1:0] awid,
    input  logic [     ADDR_W-1:0] awaddr,
    input  logic [  AXI_LEN_W-1:0] awlen,
    input  logic [ AXI_SIZE_W-1:0] awsize,
    input  logic [AXI_BURST_W-1:0] awburst,
    input  logic                   awvalid,
    output logic                   awready,
    input  logic [     DATA_W-1:0] wdata,
    input  logic [     STRB_W-1:0] wstrb,
    input  logic                   wvalid,
    output logic                   wready,
    output logic [   AXI_ID_W-1:0] bid,
    output logic [ AXI_RESP_W-1:0] bresp,
    output logic                   bvalid,
    input  logic                   bready,

    // line requests
    output logic                   line_valid,
    output logic [   AXI_ID_W-1:0] line_id,
    output logic [LINE_ADDR_W-1:0] line_addr,
    input  logic                   line_take,
    input  logic                   alloc_valid,
    input  logic [      TRK_W-1:0] alloc_trk,
    output logic                   line_retire,

    // engine events
    input logic [NUM_TRK-1:0] ordered,
    input logic [NUM_TRK-1:0] wr_resp,
    input logic [NUM_TRK-1:0] wr_err,

    // line buffer beats
    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [ TRK_W-1:0] beat_trk,
    output logic [BEAT_W-1:0] beat_idx,
    output logic [DATA_W-1:0] beat_data,
    output logic              beat_poison
);

  typedef struct packed {
    logic                valid;
    logic [AXI_ID_W-1:0] id;
    logic                trk_valid;
    logic [TRK_W-1:0]    trk;
    logic                ordered;
    logic                done;
    logic                err;        // write response error, or a beat without every strobe
  } wline_t;

  typedef struct packed {
    logic [TRK_W-1:0]  trk;
    logic [BEAT_W-1:0] beat;
    logic              poison;
    logic [DATA_W-1:0] data;
  } wbeat_t;

  localparam int unsigned CMD_IDX_W = CMD_PTR_W - 1;
  localparam int unsigned LINE_IDX_W = LINE_PTR_W - 1;

  io_cmd_t aw_cmd;
  io_cmd_t cmd_q[CMD_DEPTH];
  logic [CMD_PTR_W-1:0] cmd_put_q;
  logic [CMD_PTR_W-1:0] cmd_issue_q;
  logic [CMD_PTR_W-1:0] cmd_data_q;
  logic [CMD_PTR_W-1:0] cmd_resp_q;
  wline_t line_q[LINE_DEPTH];
  logic [LINE_PTR_W-1:0] line_put_q;
  logic [LINE_PTR_W-1:0] line_alloc_q;
  logic alloc_q;
  logic [TRK_W-1:0] alloc_trk_q;
  logic [LINE_PTR_W-1:0] line_data_q;
  logic [LINE_PTR_W-1:0] line_retire_q;
  logic [BURST_LINES_W-1:0] issue_count_q;
  logic [AXI_LEN_W-1:0] data_beat_q;
  logic [BURST_LINES_W-1:0] resp_count_q;
  logic resp_err_q;
  logic bvalid_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic [AXI_RESP_W-1:0] bresp_q;

  logic [CMD_IDX_W-1:0] issue_idx;
  logic [CMD_IDX_W-1:0] data_idx;
  logic [CMD_IDX_W-1:0] resp_idx;
  logic [LINE_IDX_W-1:0] data_slot;
  logic [LINE_IDX_W-1:0] head_slot;
  logic aw_fire;
  logic issue_pending;
  logic issue_skip;
  logic id_busy;
  logic data_pending;
  logic data_line_ready;
  logic w_fire;
  logic partial;
  logic w_partial;  // a beat without every strobe, taken for a served write
  logic wbuf_full;
  logic wbuf_empty;
  wbeat_t wbuf_in;
  wbeat_t wbuf_out;
  logic resp_pending;
  logic head_done;
  logic b_free;
  logic b_load;
  logic resp_err;
  logic retire;
  logic [1:0] unused_wbuf_count;

  // AW ACCEPTANCE
  eh_io_burst u_burst (
      .id   (awid),
      .addr (awaddr),
      .len  (awlen),
      .size (awsize),
      .burst(awburst),
      .cmd  (aw_cmd)
  );

  assign awready = accept && (cmd_put_q - cmd_resp_q) != CMD_PTR_W'(CMD_DEPTH);
  assign aw_fire = awvalid && awready;

  // The command's line field steps on to the next line as each one is taken, so the line request
  // leaves a register without an adder in front of the port.
  always_ff @(posedge clk) begin
    if (aw_fire) begin
      cmd_q[cmd_put_q[CMD_IDX_W-1:0]] <= aw_cmd;
    end
    if (line_take) begin
      cmd_q[issue_idx].line <= cmd_q[issue_idx].line + 1'b1;
    end
  end

  // LINE REQUESTS
  // A write waits until every earlier write line of its ID has been ordered by the home.
  assign issue_idx     = cmd_issue_q[CMD_IDX_W-1:0];
  assign issue_pending = cmd_issue_q != cmd_put_q;
  assign issue_skip    = issue_pending && !cmd_q[issue_idx].legal;

  always_comb begin
    id_busy = 1'b0;
    for (int e = 0; e < LINE_DEPTH; e++) begin
      if (line_q[e].valid && !line_q[e].ordered && line_q[e].id == cmd_q[issue_idx].id) begin
        id_busy = 1'b1;
      end
    end
  end

  assign line_valid = issue_pending && cmd_q[issue_idx].legal && !id_busy
                      && (line_put_q - line_retire_q) != LINE_PTR_W'(LINE_DEPTH);
  assign line_id = cmd_q[issue_idx].id;
  assign line_addr = cmd_q[issue_idx].line;

  // W ACCEPTANCE
  // WREADY stays low until the line the next beat belongs to has its tracker. Beats of an SLVERR command
  // are taken and dropped.
  assign data_idx = cmd_data_q[CMD_IDX_W-1:0];
  assign data_pending = cmd_data_q != cmd_put_q;
  assign data_slot = line_data_q[LINE_IDX_W-1:0];
  assign data_line_ready = line_data_q != line_put_q && line_q[data_slot].trk_valid && !wbuf_full;

  assign wready = accept && data_pending && (!cmd_q[data_idx].legal || data_line_ready);
  assign w_fire = wvalid && wready;
  assign partial = wstrb != '1;
  assign w_partial = w_fire && cmd_q[data_idx].legal && partial;

  assign wbuf_in.trk = line_q[data_slot].trk;
  assign wbuf_in.beat = data_beat_q[BEAT_W-1:0];
  assign wbuf_in.poison = partial;
  assign wbuf_in.data = wdata;

  eh_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(2)
  ) u_wbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .push (w_fire && cmd_q[data_idx].legal),
      .wdata(wbuf_in),
      .pop  (beat_valid && beat_ready),
      .rdata(wbuf_out),
      .empty(wbuf_empty),
      .full (wbuf_full),
      .count(unused_wbuf_count)
  );

  assign beat_valid   = !wbuf_empty;
  assign beat_trk     = wbuf_out.trk;
  assign beat_idx     = wbuf_out.beat;
  assign beat_data    = wbuf_out.data;
  assign beat_poison  = wbuf_out.poison;

  // B RESPONSES
  // Responses leave in AW order for the whole port, which keeps them in order per ID.
  assign resp_idx     = cmd_resp_q[CMD_IDX_W-1:0];
  assign resp_pending = cmd_resp_q != cmd_put_q;
  assign head_slot    = line_retire_q[LINE_IDX_W-1:0];
  assign head_done    = line_retire_q != line_put_q && line_q[head_slot].done;
  assign b_free       = !bvalid_q || bready;

  always_comb begin
    retire = 1'b0;
    b_load = 1'b0;
    if (resp_pending) begin
      if (!cmd_q[resp_idx].legal) begin
        b_load = b_free && cmd_data_q != cmd_resp_q;
      end else if (head_done) begin
        if (resp_count_q != cmd_q[resp_idx].lines_m1) begin
          retire = 1'b1;
        end else begin
          retire = b_free;
          b_load = b_free;
        end
      end
    end
  end

  assign line_retire = retire;
  assign resp_err    = !cmd_q[resp_idx].legal || resp_err_q || line_q[head_slot].err;

  // POINTERS AND COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_put_q     <= '0;
      cmd_issue_q   <= '0;
      cmd_data_q    <= '0;
      cmd_resp_q    <= '0;
      line_put_q    <= '0;
      line_alloc_q  <= '0;
      line_data_q   <= '0;
      line_retire_q <= '0;
      issue_count_q <= '0;
      data_beat_q   <= '0;
      resp_count_q  <= '0;
      resp_err_q    <= 1'b0;
    end else begin
      if (aw_fire) begin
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

      if (w_fire) begin
        if (data_beat_q == cmd_q[data_idx].len) begin
          data_beat_q <= '0;
          cmd_data_q  <= cmd_data_q + 1'b1;
        end else begin
          data_beat_q <= data_beat_q + 1'b1;
        end
        if (cmd_q[data_idx].legal && data_beat_q[BEAT_W-1:0] == BEAT_W'(BEATS - 1)) begin
          line_data_q <= line_data_q + 1'b1;
        end
      end

      if (retire) begin
        line_retire_q <= line_retire_q + 1'b1;
      end
      if (b_load) begin
        cmd_resp_q   <= cmd_resp_q + 1'b1;
        resp_count_q <= '0;
        resp_err_q   <= 1'b0;
      end else if (retire) begin
        resp_count_q <= resp_count_q + 1'b1;
        resp_err_q   <= resp_err_q || line_q[head_slot].err;
      end
    end
  end

  // LINE TABLE
  // The allocation is registered before it reaches the table, to keep the tracker table's F0 choice off
  // the table's flops. A tracker cannot report its order or write response that early.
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

  // Done and the error are taken only once, because a tracker that has answered may already serve another
  // agent while the line waits for its turn to retire.
  for (genvar e = 0; e < LINE_DEPTH; e++) begin : g_line
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_q[e] <= '0;
      end else begin
        if (line_take && line_put_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e)) begin
          line_q[e]       <= '0;
          line_q[e].valid <= 1'b1;
          line_q[e].id    <= cmd_q[issue_idx].id;
        end else if (retire && line_retire_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e)) begin
          line_q[e].valid <= 1'b0;
        end else begin
          if (alloc_q && line_alloc_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e)) begin
            line_q[e].trk_valid <= 1'b1;
            line_q[e].trk       <= alloc_trk_q;
          end
          if (line_q[e].trk_valid && ordered[line_q[e].trk]) begin
            line_q[e].ordered <= 1'b1;
          end
          if (line_q[e].trk_valid && !line_q[e].done && wr_resp[line_q[e].trk]) begin
            line_q[e].done <= 1'b1;
            line_q[e].err  <= line_q[e].err || wr_err[line_q[e].trk];
          end
          if (w_partial && data_slot == LINE_IDX_W'(e)) begin
            line_q[e].err <= 1'b1;
          end
        end
      end
    end
  end

  // B CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
    end else if (b_load) begin
      bvalid_q <= 1'b1;
    end else if (bready) begin
      bvalid_q <= 1'b0;
    end
  end

  // B fields are reset too, so that no output is unknown after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bid_q   <= '0;
      bresp_q <= AXI_RESP_OKAY;
    end else if (b_load) begin
      bid_q   <= cmd_q[resp_idx].id;
      bresp_q <= resp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign bvalid = bvalid_q;
  assign bid    = bid_q;
  assign bresp  = bresp_q;

endmodule
