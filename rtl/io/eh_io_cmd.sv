// Address side of one I/O channel: burst commands, their split into line requests, and the beat walk.
module eh_io_cmd
  import eh_pkg::*;
  import eh_io_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic accept, // port out of reset and initialized

    // AXI ADDRESS CHANNEL
    input  logic [   AXI_ID_W-1:0] a_id,
    input  logic [     ADDR_W-1:0] a_addr,
    input  logic [  AXI_LEN_W-1:0] a_len,
    input  logic [ AXI_SIZE_W-1:0] a_size,
    input  logic [AXI_BURST_W-1:0] a_burst,
    input  logic                   a_valid,
    output logic                   a_ready,
    input  logic                   a_held,   // a released command still waits for its response handshake

    // LINE REQUESTS
    input  logic                   line_allow,
    output logic                   line_valid,
    output logic [   AXI_ID_W-1:0] line_id,
    output logic [LINE_ADDR_W-1:0] line_addr,
    output logic [ LINE_PTR_W-2:0] line_slot,   // table entry the request takes
    input  logic                   line_take,
    input  logic                   alloc_valid,
    input  logic [      TRK_W-1:0] alloc_trk,

    // LINE TABLE
    output logic [LINE_DEPTH-1:0]                live,
    output logic [LINE_DEPTH-1:0]                has_trk,
    output logic [LINE_DEPTH-1:0][   TRK_W-1:0] trk,
    output logic [LINE_DEPTH-1:0][AXI_ID_W-1:0] ids,
    output logic [LINE_PTR_W-2:0]                use_slot,   // next line to move data
    output logic                                 use_valid,
    input  logic                                 use_step,
    output logic [LINE_PTR_W-2:0]                head_slot,  // oldest line
    output logic                                 head_valid,
    output logic                                 head_last,  // last line of its burst
    input  logic                                 retire,

    // BEAT WALK
    output logic                  beat_valid,
    output logic                  beat_legal,
    output logic [  AXI_ID_W-1:0] beat_id,
    output logic [    BEAT_W-1:0] beat_idx,
    output logic [    BEAT_W-1:0] beat_next_idx,  // slot beat of the beat after this one
    output logic [    STRB_W-1:0] beat_lanes,
    output logic                  beat_last,   // last beat of the burst
    output logic                  beat_end,    // last beat of its line request
    input  logic                  beat_step,

    // OLDEST COMMAND
    output logic                head_cmd_valid,
    output logic [AXI_ID_W-1:0] head_cmd_id,
    output logic                head_cmd_legal,
    output logic                head_cmd_walked,  // every beat of it has been taken
    input  logic                cmd_release
);

  localparam int unsigned CMD_IDX_W = CMD_PTR_W - 1;
  localparam int unsigned LINE_IDX_W = LINE_PTR_W - 1;

  typedef struct packed {
    logic                live;
    logic [AXI_ID_W-1:0] id;
    logic                last;
    logic                has_trk;
    logic [TRK_W-1:0]    trk;
  } line_entry_t;

  io_cmd_t     a_cmd;
  io_cmd_t     cmd_q      [CMD_DEPTH];
  logic [CMD_PTR_W-1:0] cmd_put_q;
  logic [CMD_PTR_W-1:0] cmd_issue_q;
  logic [CMD_PTR_W-1:0] cmd_walk_q;
  logic [CMD_PTR_W-1:0] cmd_release_q;
  line_entry_t line_q     [LINE_DEPTH];
  logic [LINE_PTR_W-1:0] line_put_q;
  logic [LINE_PTR_W-1:0] line_alloc_q;
  logic [LINE_PTR_W-1:0] line_use_q;
  logic [LINE_PTR_W-1:0] line_retire_q;
  logic                  alloc_q;
  logic [TRK_W-1:0]      alloc_trk_q;

  // COMMAND QUEUE
  eh_io_burst u_burst (
      .id   (a_id),
      .addr (a_addr),
      .len  (a_len),
      .size (a_size),
      .burst(a_burst),
      .cmd  (a_cmd)
  );

  assign a_ready = accept && (cmd_put_q - cmd_release_q) + CMD_PTR_W'(a_held) < CMD_PTR_W'(CMD_DEPTH);

  always_ff @(posedge clk) begin
    if (a_valid && a_ready) begin
      cmd_q[cmd_put_q[CMD_IDX_W-1:0]] <= a_cmd;
    end
  end

  assign head_cmd_valid  = cmd_release_q != cmd_put_q;
  assign head_cmd_id     = cmd_q[cmd_release_q[CMD_IDX_W-1:0]].id;
  assign head_cmd_legal  = cmd_q[cmd_release_q[CMD_IDX_W-1:0]].legal;
  assign head_cmd_walked = cmd_release_q != cmd_walk_q;

  // LINE SPLIT
  io_cmd_t              issue_cmd;
  logic                 issue_first_q;
  logic [PAGE_W-1:0]    issue_addr_q;
  logic [COUNT_W-1:0]   issue_left_q;  // beats not yet covered by a request
  logic [PAGE_W-1:0]    issue_addr;
  logic [COUNT_W-1:0]   issue_left;
  logic [COUNT_W-1:0]   issue_span;
  logic [COUNT_W-1:0]   issue_beats;
  logic                 issue_pending;
  logic                 issue_skip;
  logic                 issue_done;

  assign issue_cmd     = cmd_q[cmd_issue_q[CMD_IDX_W-1:0]];
  assign issue_pending = cmd_issue_q != cmd_put_q;
  assign issue_skip    = issue_pending && !issue_cmd.legal;
  assign issue_addr    = issue_first_q ? issue_cmd.addr[PAGE_W-1:0] : issue_addr_q;
  assign issue_left    = issue_first_q ? issue_cmd.count : issue_left_q;
  assign issue_span    = span_beats(issue_cmd, issue_addr);
  assign issue_beats   = (issue_span < issue_left) ? issue_span : issue_left;
  assign issue_done    = issue_beats == issue_left;

  assign line_valid = issue_pending && issue_cmd.legal && line_allow
                      && (line_put_q - line_retire_q) != LINE_PTR_W'(LINE_DEPTH);
  assign line_id    = issue_cmd.id;
  assign line_addr  = {issue_cmd.addr[ADDR_W-1:PAGE_W], issue_addr[PAGE_W-1:OFFSET_W]};
  assign line_slot  = line_put_q[LINE_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_first_q <= 1'b1;
      issue_addr_q  <= '0;
      issue_left_q  <= '0;
    end else if (line_take) begin
      issue_first_q <= issue_done;
      issue_addr_q  <= next_span(issue_cmd, issue_addr);
      issue_left_q  <= issue_left - issue_beats;
    end
  end

  // BEAT WALK
  io_cmd_t              walk_cmd;
  logic                 walk_first_q;
  logic [PAGE_W-1:0]    walk_addr_q;
  logic [AXI_LEN_W-1:0] walk_left_q;  // beats after this one
  logic [PAGE_W-1:0]    walk_addr;
  logic [AXI_LEN_W-1:0] walk_left;
  logic [PAGE_W-1:0]    walk_next;

  assign walk_cmd  = cmd_q[cmd_walk_q[CMD_IDX_W-1:0]];
  assign walk_addr = walk_first_q ? walk_cmd.addr[PAGE_W-1:0] : walk_addr_q;
  assign walk_left = walk_first_q ? walk_cmd.len : walk_left_q;
  assign walk_next = next_beat(walk_cmd, walk_addr);

  assign beat_valid = cmd_walk_q != cmd_put_q;
  assign beat_legal = walk_cmd.legal;
  assign beat_id    = walk_cmd.id;
  assign beat_idx   = walk_addr[OFFSET_W-1:LANE_W];
  assign beat_next_idx = walk_next[OFFSET_W-1:LANE_W];
  assign beat_lanes = lanes_of(walk_cmd, walk_addr);
  assign beat_last  = walk_left == '0;
  assign beat_end   = beat_last || walk_next[PAGE_W-1:OFFSET_W] != walk_addr[PAGE_W-1:OFFSET_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_first_q <= 1'b1;
      walk_addr_q  <= '0;
      walk_left_q  <= '0;
    end else if (beat_step) begin
      walk_first_q <= beat_last;
      walk_addr_q  <= walk_next;
      walk_left_q  <= walk_left - 1'b1;
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_put_q     <= '0;
      cmd_issue_q   <= '0;
      cmd_walk_q    <= '0;
      cmd_release_q <= '0;
      line_put_q    <= '0;
      line_alloc_q  <= '0;
      line_use_q    <= '0;
      line_retire_q <= '0;
    end else begin
      if (a_valid && a_ready) begin
        cmd_put_q <= cmd_put_q + 1'b1;
      end
      if (issue_skip || (line_take && issue_done)) begin
        cmd_issue_q <= cmd_issue_q + 1'b1;
      end
      if (beat_step && beat_last) begin
        cmd_walk_q <= cmd_walk_q + 1'b1;
      end
      if (cmd_release) begin
        cmd_release_q <= cmd_release_q + 1'b1;
      end
      if (line_take) begin
        line_put_q <= line_put_q + 1'b1;
      end
      if (alloc_q) begin
        line_alloc_q <= line_alloc_q + 1'b1;
      end
      if (use_step) begin
        line_use_q <= line_use_q + 1'b1;
      end
      if (retire) begin
        line_retire_q <= line_retire_q + 1'b1;
      end
    end
  end

  // LINE TABLE
  // The allocation is registered before it reaches the table, to keep the tracker table's F0 choice off
  // the table's flops. A tracker cannot report anything for the line that early.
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

  // A free entry at the put pointer copies the issuing line's ID and last flag every cycle, and only
  // the live and tracker flags wait for the take. The take comes through the port's tracker limit and
  // the request register, too late to enable the whole entry.
  for (genvar e = 0; e < LINE_DEPTH; e++) begin : g_line
    logic put_here;
    logic alloc_here;

    assign put_here   = line_put_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e);
    assign alloc_here = alloc_q && line_alloc_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        line_q[e] <= '0;
      end else begin
        if (put_here && !line_q[e].live) begin
          line_q[e].id   <= issue_cmd.id;
          line_q[e].last <= issue_done;
        end
        if (alloc_here) begin
          line_q[e].trk <= alloc_trk_q;
        end

        if (line_take && put_here) begin
          line_q[e].live    <= 1'b1;
          line_q[e].has_trk <= 1'b0;
        end else begin
          if (retire && line_retire_q[LINE_IDX_W-1:0] == LINE_IDX_W'(e)) begin
            line_q[e].live <= 1'b0;
          end
          if (alloc_here) begin
            line_q[e].has_trk <= 1'b1;
          end
        end
      end
    end

    assign live[e]    = line_q[e].live;
    assign has_trk[e] = line_q[e].has_trk;
    assign trk[e]     = line_q[e].trk;
    assign ids[e]     = line_q[e].id;
  end

  assign use_slot   = line_use_q[LINE_IDX_W-1:0];
  assign use_valid  = line_use_q != line_put_q && line_q[use_slot].has_trk;
  assign head_slot  = line_retire_q[LINE_IDX_W-1:0];
  assign head_valid = line_retire_q != line_put_q;
  assign head_last  = line_q[head_slot].last;

endmodule
