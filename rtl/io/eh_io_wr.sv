// Write side of one I/O port: AW and W acceptance, staged line data, slot writes and B responses.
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
    output logic                   line_full,    // every byte of the line is written
    input  logic                   line_take,
    input  logic                   alloc_valid,
    input  logic [      TRK_W-1:0] alloc_trk,
    output logic                   line_retire,

    // engine events
    input logic [NUM_TRK-1:0] ordered,
    input logic [NUM_TRK-1:0] wr_resp,
    input logic [NUM_TRK-1:0] wr_err,
    input logic [NUM_TRK-1:0] owner_data,  // the owner's line has landed in the slot

    // line buffer writes
    output logic              beat_valid,
    input  logic              beat_ready,
    output logic [ TRK_W-1:0] beat_trk,
    output logic [BEAT_W-1:0] beat_idx,
    output logic [DATA_W-1:0] beat_data,
    output logic [STRB_W-1:0] beat_strb,
    output logic              beat_poison,
    output logic              beat_last,

    // line buffer reads for a merge
    output logic              rd_valid,
    input  logic              rd_grant,
    output logic [ TRK_W-1:0] rd_trk,
    output logic [BEAT_W-1:0] rd_beat,
    input  logic              lb_rvalid,
    input  logic [DATA_W-1:0] lb_rdata,
    input  logic              lb_rpoison
);

  localparam int unsigned LINE_IDX_W = LINE_PTR_W - 1;
  localparam int unsigned STAGE_IDX_W = STAGE_PTR_W - 1;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  logic                                 line_allow;
  logic [ LINE_IDX_W-1:0]               line_slot;
  logic [ LINE_DEPTH-1:0]               live;
  logic [ LINE_DEPTH-1:0]               has_trk;
  logic [ LINE_DEPTH-1:0][   TRK_W-1:0] trk;
  logic [ LINE_DEPTH-1:0][AXI_ID_W-1:0] ids;
  logic [ LINE_IDX_W-1:0]               use_slot;
  logic                                 use_valid;
  logic                                 use_step;
  logic [ LINE_IDX_W-1:0]               head_slot;
  logic                                 head_valid;
  logic                                 head_last;
  logic                                 retire;
  logic                                 w_legal;
  logic [   AXI_ID_W-1:0]               unused_w_id;
  logic [     BEAT_W-1:0]               w_beat;
  logic [     BEAT_W-1:0]               unused_w_next;
  logic [     STRB_W-1:0]               w_lanes;
  logic                                 unused_w_last;
  logic                                 w_end;
  logic                                 w_pending;
  logic                                 w_fire;
  logic                                 head_cmd_valid;
  logic [   AXI_ID_W-1:0]               head_cmd_id;
  logic                                 head_cmd_legal;
  logic                                 head_cmd_walked;
  logic                                 b_load;

  eh_io_cmd u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept         (accept),
      .a_id           (awid),
      .a_addr         (awaddr),
      .a_len          (awlen),
      .a_size         (awsize),
      .a_burst        (awburst),
      .a_valid        (awvalid),
      .a_ready        (awready),
      .a_held         (bvalid),
      .line_allow     (line_allow),
      .line_valid     (line_valid),
      .line_id        (line_id),
      .line_addr      (line_addr),
      .line_slot      (line_slot),
      .line_take      (line_take),
      .alloc_valid    (alloc_valid),
      .alloc_trk      (alloc_trk),
      .live           (live),
      .has_trk        (has_trk),
      .trk            (trk),
      .ids            (ids),
      .use_slot       (use_slot),
      .use_valid      (use_valid),
      .use_step       (use_step),
      .head_slot      (head_slot),
      .head_valid     (head_valid),
      .head_last      (head_last),
      .retire         (retire),
      .beat_valid     (w_pending),
      .beat_legal     (w_legal),
      .beat_id        (unused_w_id),
      .beat_idx       (w_beat),
      .beat_next_idx  (unused_w_next),
      .beat_lanes     (w_lanes),
      .beat_last      (unused_w_last),
      .beat_end       (w_end),
      .beat_step      (w_fire),
      .head_cmd_valid (head_cmd_valid),
      .head_cmd_id    (head_cmd_id),
      .head_cmd_legal (head_cmd_legal),
      .head_cmd_walked(head_cmd_walked),
      .cmd_release    (b_load)
  );

  // LINE FLAGS
  logic [LINE_DEPTH-1:0] ordered_q;
  logic [LINE_DEPTH-1:0] done_q;
  logic [LINE_DEPTH-1:0] err_q;
  logic [LINE_DEPTH-1:0] full_q;
  logic [LINE_DEPTH-1:0] owner_q;

  // Done and the error are taken only once, because a tracker that has answered may already serve
  // another agent while the line waits for its turn to retire.
  for (genvar e = 0; e < LINE_DEPTH; e++) begin : g_flags
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ordered_q[e] <= 1'b0;
        done_q[e]    <= 1'b0;
        err_q[e]     <= 1'b0;
        full_q[e]    <= 1'b0;
        owner_q[e]   <= 1'b0;
      end else if (line_take && line_slot == LINE_IDX_W'(e)) begin
        ordered_q[e] <= 1'b0;
        done_q[e]    <= 1'b0;
        err_q[e]     <= 1'b0;
        full_q[e]    <= line_full;
        owner_q[e]   <= 1'b0;
      end else if (has_trk[e] && !done_q[e]) begin
        if (ordered[trk[e]]) begin
          ordered_q[e] <= 1'b1;
        end
        if (owner_data[trk[e]]) begin
          owner_q[e] <= 1'b1;
        end
        if (wr_resp[trk[e]]) begin
          done_q[e] <= 1'b1;
          err_q[e]  <= wr_err[trk[e]];
        end
      end
    end
  end

  // STAGING
  // A line is requested only once all its data is held here, so a tracker never waits on the W
  // channel, and a partial line knows its byte mask before the lookup chooses its snoop.
  logic [DATA_W-1:0] stage_data_q[STAGE_DEPTH][BEATS];
  logic [STRB_W-1:0] stage_mask_q[STAGE_DEPTH][BEATS];
  logic [STAGE_PTR_W-1:0] fill_q;
  logic [STAGE_PTR_W-1:0] issue_q;
  logic [STAGE_PTR_W-1:0] copy_q;
  logic [STAGE_IDX_W-1:0] fill_idx;
  logic [STAGE_IDX_W-1:0] issue_idx;
  logic [STAGE_IDX_W-1:0] copy_idx;
  logic                   stage_room;
  logic [STRB_W-1:0]      w_bytes;
  logic                   copy_done;

  assign fill_idx   = fill_q[STAGE_IDX_W-1:0];
  assign issue_idx  = issue_q[STAGE_IDX_W-1:0];
  assign copy_idx   = copy_q[STAGE_IDX_W-1:0];
  assign stage_room = (fill_q - copy_q) != STAGE_PTR_W'(STAGE_DEPTH);

  // Strobes outside the beat's byte lanes are ignored.
  assign w_bytes = wstrb & w_lanes;
  assign wready  = accept && w_pending && (!w_legal || stage_room);
  assign w_fire  = wvalid && wready;

  always_ff @(posedge clk) begin
    if (w_fire && w_legal) begin
      for (int l = 0; l < STRB_W; l++) begin
        if (w_bytes[l]) begin
          stage_data_q[fill_idx][w_beat][8*l+:8] <= wdata[8*l+:8];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < STAGE_DEPTH; s++) begin
        for (int b = 0; b < BEATS; b++) begin
          stage_mask_q[s][b] <= '0;
        end
      end
    end else begin
      if (w_fire && w_legal) begin
        stage_mask_q[fill_idx][w_beat] <= stage_mask_q[fill_idx][w_beat] | w_bytes;
      end
      if (copy_done) begin
        for (int b = 0; b < BEATS; b++) begin
          stage_mask_q[copy_idx][b] <= '0;
        end
      end
    end
  end

  logic [STAGE_PTR_W-1:0] fill_next;
  logic [STAGE_PTR_W-1:0] issue_next;
  logic                   filled_q;  // a staged line waits for its request

  assign fill_next  = fill_q + STAGE_PTR_W'(w_fire && w_legal && w_end);
  assign issue_next = issue_q + STAGE_PTR_W'(line_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_q   <= '0;
      issue_q  <= '0;
      copy_q   <= '0;
      filled_q <= 1'b0;
    end else begin
      fill_q   <= fill_next;
      issue_q  <= issue_next;
      filled_q <= fill_next != issue_next;
      if (copy_done) begin
        copy_q <= copy_q + 1'b1;
      end
    end
  end

  // LINE REQUESTS
  // A write waits until every earlier write line of its ID has been ordered by the home.
  logic id_busy;

  always_comb begin
    id_busy = 1'b0;
    for (int e = 0; e < LINE_DEPTH; e++) begin
      if (live[e] && !ordered_q[e] && ids[e] == line_id) begin
        id_busy = 1'b1;
      end
    end
  end

  assign line_allow = filled_q && !id_busy;
  assign line_full  = &{stage_mask_q[issue_idx][0], stage_mask_q[issue_idx][1], stage_mask_q[issue_idx][2],
                        stage_mask_q[issue_idx][3]};

  // SLOT WRITES
  // A whole line goes to the slot as soon as it has its tracker. A partial line waits until its snoops
  // are answered, because a dirty owner's line lands in the same slot. Its beats are then merged over
  // the owner's data by a read of the slot beat.
  logic [BEAT_W-1:0]    copy_beat_q;
  logic                 copy_go;
  logic                 merge;
  logic                 merged_q;
  logic [DATA_W-1:0]    merged_data_q;
  logic                 merged_poison_q;
  logic                 read_busy_q;
  logic [LB_RD_LAT-1:0] read_pipe_q;
  logic [STRB_W-1:0]    copy_mask;
  logic [DATA_W-1:0]    copy_data;
  logic [DATA_W-1:0]    copy_bytes;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              poison;
    logic              last;
  } offer_t;

  offer_t     offer_in;
  offer_t     offer_head;
  logic       offer_load;
  logic       unused_offer_empty;
  logic       offer_full;
  logic [1:0] unused_offer_count;

  assign copy_mask = stage_mask_q[copy_idx][copy_beat_q];
  assign copy_data = stage_data_q[copy_idx][copy_beat_q];
  // Bytes the write did not strobe are sent as zero, so no stale staging byte reaches the slot's check bits.
  for (genvar l = 0; l < STRB_W; l++) begin : g_bytes
    assign copy_bytes[8*l+:8] = copy_mask[l] ? copy_data[8*l+:8] : 8'h00;
  end

  assign copy_go   = use_valid && (full_q[use_slot] || ordered_q[use_slot]);
  assign merge     = !full_q[use_slot] && owner_q[use_slot] && copy_mask != '1;

  // The merge read request leaves from flops, because the line buffer's read choice and its poison
  // flops follow it in the same cycle.
  logic              rd_valid_q;
  logic [ TRK_W-1:0] rd_trk_q;
  logic [BEAT_W-1:0] rd_beat_q;

  assign rd_valid = rd_valid_q;
  assign rd_trk   = rd_trk_q;
  assign rd_beat  = rd_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_trk_q   <= '0;
      rd_beat_q  <= '0;
    end else if (rd_valid_q) begin
      rd_valid_q <= !rd_grant;
    end else if (copy_go && merge && !merged_q && !read_busy_q) begin
      rd_valid_q <= 1'b1;
      rd_trk_q   <= trk[use_slot];
      rd_beat_q  <= copy_beat_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy_q <= 1'b0;
      read_pipe_q <= '0;
      merged_q    <= 1'b0;
    end else begin
      read_pipe_q <= {read_pipe_q[LB_RD_LAT-2:0], rd_valid && rd_grant};
      if (rd_valid && rd_grant) begin
        read_busy_q <= 1'b1;
      end else if (read_pipe_q[LB_RD_LAT-1]) begin
        read_busy_q <= 1'b0;
      end
      if (read_pipe_q[LB_RD_LAT-1]) begin
        merged_q <= 1'b1;
      end else if (offer_load) begin
        merged_q <= 1'b0;
      end
    end
  end

  // a slot beat that does not come back in time stays poisoned rather than taking stale data
  always_ff @(posedge clk) begin
    if (read_pipe_q[LB_RD_LAT-1]) begin
      for (int l = 0; l < STRB_W; l++) begin
        merged_data_q[8*l+:8] <= copy_mask[l] ? copy_data[8*l+:8] : lb_rdata[8*l+:8];
      end
      merged_poison_q <= lb_rpoison || !lb_rvalid;
    end
  end

  // Slot beats leave from a two-entry offer queue, for the same reason as the merge read, and so
  // that the line buffer's grant does not reach the copy state.
  assign offer_load = !offer_full && copy_go && (!merge || merged_q);
  assign copy_done  = offer_load && copy_beat_q == LAST_BEAT;
  assign use_step   = copy_done;

  always_comb begin
    offer_in.data   = merge ? merged_data_q : copy_bytes;
    offer_in.strb   = copy_mask;
    offer_in.poison = merge && merged_poison_q;
    offer_in.last   = copy_beat_q == LAST_BEAT;
  end

  eh_fifo #(
      .WIDTH($bits(offer_t)),
      .DEPTH(2)
  ) u_offer (
      .clk  (clk),
      .rst_n(rst_n),
      .push (offer_load),
      .wdata(offer_in),
      .pop  (beat_valid && beat_ready),
      .rdata(offer_head),
      .empty(unused_offer_empty),
      .full (offer_full),
      .count(unused_offer_count)
  );

  // The request's valid, tracker and beat also wait in a head register, pushed and popped with the
  // queue, so the line buffer's write choice starts from flops and not from the queue's count and mux.
  logic [TRK_W+BEAT_W-1:0] key_head;
  logic                    key_empty;
  logic                    unused_key_full;
  logic [             1:0] unused_key_count;

  eh_fifo #(
      .WIDTH   (TRK_W + BEAT_W),
      .DEPTH   (2),
      .HEAD_REG(1'b1)
  ) u_offer_key (
      .clk  (clk),
      .rst_n(rst_n),
      .push (offer_load),
      .wdata({trk[use_slot], copy_beat_q}),
      .pop  (beat_valid && beat_ready),
      .rdata(key_head),
      .empty(key_empty),
      .full (unused_key_full),
      .count(unused_key_count)
  );

  assign beat_valid  = !key_empty;
  assign {beat_trk, beat_idx} = key_head;
  assign beat_data   = offer_head.data;
  assign beat_strb   = offer_head.strb;
  assign beat_poison = offer_head.poison;
  assign beat_last   = offer_head.last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_beat_q <= '0;
    end else if (offer_load) begin
      copy_beat_q <= copy_beat_q + 1'b1;
    end
  end

  // B RESPONSES
  // Responses leave in AW order for the whole port, which keeps them in order per ID.
  logic b_free;
  logic resp_err_q;
  logic resp_err;
  logic bvalid_q;
  logic [AXI_ID_W-1:0] bid_q;
  logic [AXI_RESP_W-1:0] bresp_q;

  assign b_free = !bvalid_q || bready;

  always_comb begin
    retire = 1'b0;
    b_load = 1'b0;
    if (head_cmd_valid) begin
      if (!head_cmd_legal) begin
        b_load = b_free && head_cmd_walked;
      end else if (head_valid && done_q[head_slot]) begin
        retire = !head_last || b_free;
        b_load = head_last && b_free;
      end
    end
  end

  assign line_retire = retire;
  assign resp_err    = !head_cmd_legal || resp_err_q || err_q[head_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_err_q <= 1'b0;
    end else if (b_load) begin
      resp_err_q <= 1'b0;
    end else if (retire) begin
      resp_err_q <= resp_err_q || err_q[head_slot];
    end
  end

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
      bid_q   <= head_cmd_id;
      bresp_q <= resp_err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign bvalid = bvalid_q;
  assign bid    = bid_q;
  assign bresp  = bresp_q;

endmodule
