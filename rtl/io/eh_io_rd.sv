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

  // a beat on its way to the R buffer, with or without a line buffer read
  typedef struct packed {
    logic                valid;
    logic                from_lb;
    logic                reuse;    // the slot beat of the beat before, read once for both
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

  localparam int unsigned LINE_IDX_W = LINE_PTR_W - 1;
  localparam int unsigned RBUF_CNT_W = $clog2(RBUF_DEPTH + 1);

  logic [ LINE_IDX_W-1:0]               unused_line_slot;
  logic [ LINE_DEPTH-1:0]               unused_live;
  logic [ LINE_DEPTH-1:0]               has_trk;
  logic [ LINE_DEPTH-1:0][   TRK_W-1:0] trk;
  logic [ LINE_DEPTH-1:0][AXI_ID_W-1:0] unused_ids;
  logic [ LINE_IDX_W-1:0]               use_slot;
  logic                                 use_valid;
  logic [ LINE_IDX_W-1:0]               unused_head_slot;
  logic                                 unused_head_valid;
  logic                                 unused_head_last;
  logic                                 beat_pending;
  logic                                 beat_legal;
  logic [   AXI_ID_W-1:0]               beat_id;
  logic [     BEAT_W-1:0]               beat_idx;
  logic [     BEAT_W-1:0]               beat_next_idx;
  logic [     STRB_W-1:0]               unused_lanes;
  logic                                 beat_last;
  logic                                 beat_end;
  logic                                 beat_go;
  logic                                 unused_head_cmd_valid;
  logic [   AXI_ID_W-1:0]               unused_head_cmd_id;
  logic                                 unused_head_cmd_legal;
  logic                                 unused_head_cmd_walked;
  logic                                 r_fire;
  rbeat_t                               rbuf_out;

  eh_io_cmd u_cmd (
      .clk            (clk),
      .rst_n          (rst_n),
      .accept         (accept),
      .a_id           (arid),
      .a_addr         (araddr),
      .a_len          (arlen),
      .a_size         (arsize),
      .a_burst        (arburst),
      .a_valid        (arvalid),
      .a_ready        (arready),
      .a_held         (1'b0),
      .line_allow     (1'b1),
      .line_valid     (line_valid),
      .line_id        (line_id),
      .line_addr      (line_addr),
      .line_slot      (unused_line_slot),
      .line_take      (line_take),
      .alloc_valid    (alloc_valid),
      .alloc_trk      (alloc_trk),
      .live           (unused_live),
      .has_trk        (has_trk),
      .trk            (trk),
      .ids            (unused_ids),
      .use_slot       (use_slot),
      .use_valid      (use_valid),
      .use_step       (beat_go && beat_legal && beat_end),
      .head_slot      (unused_head_slot),
      .head_valid     (unused_head_valid),
      .head_last      (unused_head_last),
      .retire         (line_retire),
      .beat_valid     (beat_pending),
      .beat_legal     (beat_legal),
      .beat_id        (beat_id),
      .beat_idx       (beat_idx),
      .beat_next_idx  (beat_next_idx),
      .beat_lanes     (unused_lanes),
      .beat_last      (beat_last),
      .beat_end       (beat_end),
      .beat_step      (beat_go),
      .head_cmd_valid (unused_head_cmd_valid),
      .head_cmd_id    (unused_head_cmd_id),
      .head_cmd_legal (unused_head_cmd_legal),
      .head_cmd_walked(unused_head_cmd_walked),
      .cmd_release    (r_fire && rbuf_out.last)
  );

  // DATA READY
  // Each line entry registers its tracker's data-ready flag, so the engine's flags do not reach the
  // line buffer request in the same cycle. A flag is one cycle late and only counts while the entry
  // holds a tracker, which it did in the cycle before as well.
  logic [LINE_DEPTH-1:0] ready_q;

  for (genvar e = 0; e < LINE_DEPTH; e++) begin : g_ready
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ready_q[e] <= 1'b0;
      end else begin
        ready_q[e] <= has_trk[e] && rdata_ready[trk[e]];
      end
    end
  end

  // BEAT ISSUE
  // Beats wait in a two-entry offer queue, and the line buffer is asked from its head, because the
  // buffer's read choice and poison flops follow the request in the same cycle and its grant must not
  // reach the beat walk. A beat is queued only while the R buffer has room for it and every beat ahead
  // of it, so the line buffer read never has to wait for RREADY. SLVERR beats take the same path to
  // keep R in order.
  // The head is a register in front of the FIFO, and a beat is queued only while the FIFO is empty, so
  // the queue still holds two. The request then starts at a flop rather than at the queue's read mux,
  // because the shared read arbitration and the router's DAT head behind it leave no room for the mux.
  // A beat still reaches the head in the cycle after it is queued.
  localparam int unsigned OFFER_DEPTH = 2;

  rtag_t                  tag_q    [LB_RD_LAT];
  rtag_t                  tag_in;
  rtag_t                  tag_out;
  rtag_t                  offer_in;
  rtag_t                  offer_head;
  logic [BEAT_W-1:0]      offer_beat;
  logic                   offer_empty;
  logic                   unused_offer_full;
  logic [1:0]             offer_count;
  logic                   offer_pop;
  logic [RBUF_CNT_W-1:0]  in_flight;
  logic [RBUF_CNT_W-1:0]  rbuf_count;
  logic                   credit;

  always_comb begin
    in_flight = RBUF_CNT_W'(offer_count) + RBUF_CNT_W'(!offer_empty);
    for (int s = 0; s < LB_RD_LAT; s++) begin
      in_flight = in_flight + RBUF_CNT_W'(tag_q[s].valid);
    end
  end

  // Narrow beats that stay in one slot beat take its data from the first one, so the shared line
  // buffer port is read once per slot beat.
  logic reuse_q;

  assign credit  = (rbuf_count + in_flight) < RBUF_CNT_W'(RBUF_DEPTH) + RBUF_CNT_W'(r_fire);
  assign beat_go = (offer_count == '0) && beat_pending && credit
                   && (!beat_legal || reuse_q || (use_valid && ready_q[use_slot]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reuse_q <= 1'b0;
    end else if (beat_go) begin
      reuse_q <= beat_legal && !beat_end && beat_next_idx == beat_idx;
    end
  end

  always_comb begin
    offer_in          = '0;
    offer_in.valid    = 1'b1;
    offer_in.from_lb  = beat_legal && !reuse_q;
    offer_in.reuse    = beat_legal && reuse_q;
    offer_in.id       = beat_id;
    offer_in.last     = beat_last;
    offer_in.line_end = beat_legal && beat_end;
    offer_in.trk      = trk[use_slot];
  end

  eh_fifo #(
      .WIDTH   ($bits(rtag_t) + BEAT_W),
      .DEPTH   (OFFER_DEPTH),
      .HEAD_REG(1'b1)
  ) u_offer (
      .clk  (clk),
      .rst_n(rst_n),
      .push (beat_go),
      .wdata({offer_in, beat_idx}),
      .pop  (offer_pop),
      .rdata({offer_head, offer_beat}),
      .empty(offer_empty),
      .full (unused_offer_full),
      .count(offer_count)
  );

  assign offer_pop = !offer_empty && (!offer_head.from_lb || lb_grant);
  assign lb_valid  = !offer_empty && offer_head.from_lb;
  assign lb_trk    = offer_head.trk;
  assign lb_beat   = offer_beat;

  always_comb begin
    tag_in       = offer_head;
    tag_in.valid = offer_pop;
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
  // Narrow and unaligned beats need no lane shift: AXI carries each byte on the lane of its address,
  // which is where the slot beat holds it.
  rbeat_t rbuf_in;
  rbeat_t rbuf_head;
  logic   rbuf_empty;
  logic   unused_rbuf_full;

  logic [DATA_W-1:0] kept_data_q;
  logic              kept_err_q;
  logic              lb_err;

  assign tag_out = tag_q[LB_RD_LAT-1];
  // A line buffer beat that does not come back in time is answered as poisoned rather than with stale data.
  assign lb_err  = !lb_rvalid || lb_rpoison;

  always_ff @(posedge clk) begin
    if (tag_out.valid && tag_out.from_lb) begin
      kept_data_q <= lb_rdata;
      kept_err_q  <= lb_err;
    end
  end

  always_comb begin
    rbuf_in          = '0;
    rbuf_in.id       = tag_out.id;
    rbuf_in.last     = tag_out.last;
    rbuf_in.line_end = tag_out.line_end;
    rbuf_in.trk      = tag_out.trk;
    if (tag_out.from_lb) begin
      rbuf_in.err  = lb_err;
      rbuf_in.data = lb_rdata;
    end else if (tag_out.reuse) begin
      rbuf_in.err  = kept_err_q;
      rbuf_in.data = kept_data_q;
    end else begin
      rbuf_in.err = 1'b1;
    end
  end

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
  logic [NUM_TRK-1:0] taken_q;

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

endmodule
