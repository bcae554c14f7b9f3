// Sends the bursts of one AXI4 I/O port to the slices of their start addresses.
module eh_io_split
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic init_done,  // every slice has initialized its filter

    // I/O PORT SIDE
    input  logic    [AXI_ID_W-1:0] io_awid,
    input  axi_ax_t                io_aw,
    input  logic                   io_awvalid,
    output logic                   io_awready,
    input  axi_w_t                 io_w,
    input  logic                   io_wvalid,
    output logic                   io_wready,
    output logic    [AXI_ID_W-1:0] io_bid,
    output logic    [ XRESP_W-1:0] io_bresp,
    output logic                   io_bvalid,
    input  logic                   io_bready,
    input  logic    [AXI_ID_W-1:0] io_arid,
    input  axi_ax_t                io_ar,
    input  logic                   io_arvalid,
    output logic                   io_arready,
    output logic    [AXI_ID_W-1:0] io_rid,
    output axi_r_t                 io_r,
    output logic                   io_rvalid,
    input  logic                   io_rready,

    // SLICE SIDE
    output logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_awid,
    output axi_ax_t [NUM_SLICES-1:0]               sl_aw,
    output logic    [NUM_SLICES-1:0]               sl_awvalid,
    input  logic    [NUM_SLICES-1:0]               sl_awready,
    output axi_w_t  [NUM_SLICES-1:0]               sl_w,
    output logic    [NUM_SLICES-1:0]               sl_wvalid,
    input  logic    [NUM_SLICES-1:0]               sl_wready,
    input  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_bid,
    input  logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp,
    input  logic    [NUM_SLICES-1:0]               sl_bvalid,
    output logic    [NUM_SLICES-1:0]               sl_bready,
    output logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_arid,
    output axi_ax_t [NUM_SLICES-1:0]               sl_ar,
    output logic    [NUM_SLICES-1:0]               sl_arvalid,
    input  logic    [NUM_SLICES-1:0]               sl_arready,
    input  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_rid,
    input  axi_r_t  [NUM_SLICES-1:0]               sl_r,
    input  logic    [NUM_SLICES-1:0]               sl_rvalid,
    output logic    [NUM_SLICES-1:0]               sl_rready
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned OPEN_W = 3;  // up to 6 open: 4 in a slice, 2 in the B stage
  localparam logic [OPEN_W-1:0] OPEN_MAX = '1;
  localparam int unsigned STAGE_DEPTH = 2;  // full rate with READY from flops
  localparam int unsigned STAGE_COUNT_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned W_ORDER_DEPTH = 4;
  localparam int unsigned W_ORDER_COUNT_W = $clog2(W_ORDER_DEPTH + 1);
  // At most the six AWs of the AW stage and the W order queue owe data. The W owed queue is sized to the
  // next power of two, so that its pointers only address entries it has.
  localparam int unsigned W_OWED_DEPTH = 8;
  localparam int unsigned W_OWED_COUNT_W = $clog2(W_OWED_DEPTH + 1);
  localparam int unsigned WR = 0;
  localparam int unsigned RD = 1;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [SLICE_W-1:0]  slice;
    axi_ax_t             ax;
  } addr_entry_t;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [AXLEN_W-1:0] len;
  } w_order_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [XRESP_W-1:0]  resp;
  } b_entry_t;

  // READY OUTPUTS
  // READY is gated by rst_n as well, because init_done and the stage counts are only cleared at the
  // end of the first reset cycle.
  logic aw_full;
  logic w_full;
  logic ar_full;
  logic aw_accept;
  logic w_accept;
  logic w_owed_full;
  logic w_owed_empty;
  logic ar_accept;

  assign aw_accept  = init_done && !aw_full && !w_owed_full;
  assign w_accept   = init_done && !w_full && !w_owed_empty;
  assign ar_accept  = init_done && !ar_full;
  assign io_awready = rst_n && aw_accept;
  assign io_wready  = rst_n && w_accept;
  assign io_arready = rst_n && ar_accept;

  // ADDRESS STAGES
  // A burst taken while its stage is empty is offered to its slice in the same cycle, and it is written
  // into the stage only if the slice does not take it. It is then offered again from the stage head,
  // since bursts of its ID can only have closed meanwhile. The slice's port registers the burst, so the
  // path from the pins ends there as it does in the one-slice builds.
  addr_entry_t                     aw_in;
  addr_entry_t                     aw_stage_head;
  addr_entry_t                     aw_head;  // stage head, or the port's AW past an empty stage
  logic                            aw_take;
  logic                            aw_empty;
  logic                            aw_pass;
  logic        [STAGE_COUNT_W-1:0] unused_aw_count;
  addr_entry_t                     ar_in;
  addr_entry_t                     ar_stage_head;
  addr_entry_t                     ar_head;
  logic                            ar_take;
  logic                            ar_empty;
  logic                            ar_pass;
  logic        [STAGE_COUNT_W-1:0] unused_ar_count;

  assign aw_in   = '{id: io_awid, slice: slice_of(io_aw.addr), ax: io_aw};
  assign ar_in   = '{id: io_arid, slice: slice_of(io_ar.addr), ax: io_ar};
  assign aw_take = io_awvalid && aw_accept;
  assign ar_take = io_arvalid && ar_accept;
  assign aw_head = aw_empty ? aw_in : aw_stage_head;
  assign ar_head = ar_empty ? ar_in : ar_stage_head;

  eh_fifo #(
      .WIDTH($bits(addr_entry_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_aw_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .push (aw_take && !(aw_empty && aw_pass)),
      .wdata(aw_in),
      .pop  (aw_pass && !aw_empty),
      .rdata(aw_stage_head),
      .empty(aw_empty),
      .full (aw_full),
      .count(unused_aw_count)
  );

  eh_fifo #(
      .WIDTH($bits(addr_entry_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_ar_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .push (ar_take && !(ar_empty && ar_pass)),
      .wdata(ar_in),
      .pop  (ar_pass && !ar_empty),
      .rdata(ar_stage_head),
      .empty(ar_empty),
      .full (ar_full),
      .count(unused_ar_count)
  );

  // OPEN BURSTS PER ID
  // A burst is open from leaving the split for a slice to its B or RLAST handshake at the port. An ID's
  // open bursts are all at one slice, so a burst for the other slice waits in its stage. Whether an ID
  // may go to a slice is decoded from the counts alone, so the port's ID and address only select it.
  logic [1:0]                                head_valid;
  logic [1:0][  AXI_ID_W-1:0]                head_id;
  logic [1:0][   SLICE_W-1:0]                head_slice;
  logic [1:0]                                head_clear;
  logic [1:0]                                opened;
  logic [1:0]                                closed;
  logic [1:0][  AXI_ID_W-1:0]                closed_id;
  logic [1:0][   NUM_IDS-1:0][ OPEN_W-1:0]   open_count_q;
  logic [1:0][   NUM_IDS-1:0][SLICE_W-1:0]   open_slice_q;
  logic [1:0][NUM_SLICES-1:0][NUM_IDS-1:0]   id_free;  // the ID may open a burst at the slice

  assign head_valid[WR] = !aw_empty || aw_take;
  assign head_id[WR]    = aw_head.id;
  assign head_slice[WR] = aw_head.slice;
  assign head_valid[RD] = !ar_empty || ar_take;
  assign head_id[RD]    = ar_head.id;
  assign head_slice[RD] = ar_head.slice;

  assign opened[WR]    = aw_pass;
  assign opened[RD]    = ar_pass;
  assign closed[WR]    = io_bvalid && io_bready;
  assign closed_id[WR] = io_bid;
  assign closed[RD]    = io_rvalid && io_rready && io_r.last;
  assign closed_id[RD] = io_rid;

  for (genvar d = 0; d < 2; d++) begin : g_dir
    assign head_clear[d] = head_valid[d] && id_free[d][head_slice[d]][head_id[d]];

    for (genvar i = 0; i < NUM_IDS; i++) begin : g_id
      logic id_opened;
      logic id_closed;

      for (genvar s = 0; s < NUM_SLICES; s++) begin : g_free
        assign id_free[d][s][i] = open_count_q[d][i] != OPEN_MAX
                                  && (open_count_q[d][i] == '0 || open_slice_q[d][i] == SLICE_W'(s));
      end

      assign id_opened = opened[d] && head_id[d] == AXI_ID_W'(i);
      assign id_closed = closed[d] && closed_id[d] == AXI_ID_W'(i);

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          open_count_q[d][i] <= '0;
          open_slice_q[d][i] <= '0;
        end else begin
          open_count_q[d][i] <= open_count_q[d][i] + OPEN_W'(id_opened) - OPEN_W'(id_closed);
          if (id_opened) begin
            open_slice_q[d][i] <= head_slice[d];
          end
        end
      end
    end
  end

  // AW AND AR TO THE SLICES
  // The W order queue takes the AW's slice in the cycle the AW leaves, so an AW also waits for room there.
  logic w_order_full;
  logic aw_go;
  logic ar_go;

  assign aw_go   = head_clear[WR] && !w_order_full;
  assign ar_go   = head_clear[RD];
  assign aw_pass = aw_go && sl_awready[aw_head.slice];
  assign ar_pass = ar_go && sl_arready[ar_head.slice];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_addr_out
    assign sl_awid[s]    = aw_head.id;
    assign sl_aw[s]      = aw_head.ax;
    assign sl_awvalid[s] = aw_go && aw_head.slice == SLICE_W'(s);
    assign sl_arid[s]    = ar_head.id;
    assign sl_ar[s]      = ar_head.ax;
    assign sl_arvalid[s] = ar_go && ar_head.slice == SLICE_W'(s);
  end

  // W OWED AT THE PORT
  // Write data is taken only after its burst's AW, as in the one-slice builds, so the port keeps the length of
  // every AW it has taken until that burst's beats are all in.
  logic [       AXLEN_W-1:0] w_owed_len;
  logic                      w_owed_pop;
  logic [       AXLEN_W-1:0] port_beat_q;
  logic [W_OWED_COUNT_W-1:0] unused_w_owed_count;

  eh_fifo #(
      .WIDTH(AXLEN_W),
      .DEPTH(W_OWED_DEPTH)
  ) u_w_owed (
      .clk  (clk),
      .rst_n(rst_n),
      .push (aw_take),
      .wdata(io_aw.len),
      .pop  (w_owed_pop),
      .rdata(w_owed_len),
      .empty(w_owed_empty),
      .full (w_owed_full),
      .count(unused_w_owed_count)
  );

  assign w_owed_pop = io_wvalid && w_accept && port_beat_q == w_owed_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_beat_q <= '0;
    end else if (w_owed_pop) begin
      port_beat_q <= '0;
    end else if (io_wvalid && w_accept) begin
      port_beat_q <= port_beat_q + 1'b1;
    end
  end

  // W STAGE
  axi_w_t                     w_head;
  logic                       w_empty;
  logic                       w_pass;
  logic   [STAGE_COUNT_W-1:0] unused_w_count;

  eh_fifo #(
      .WIDTH($bits(axi_w_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_w_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .push (io_wvalid && w_accept),
      .wdata(io_w),
      .pop  (w_pass),
      .rdata(w_head),
      .empty(w_empty),
      .full (w_full),
      .count(unused_w_count)
  );

  // W ORDER
  // A beat sent ahead of its AW waits in the W stage until the AW has left for its slice. Beats are
  // counted against AWLEN, as the bridge counts them, and WLAST is passed on unchecked.
  w_order_t                       w_order_in;
  w_order_t                       w_order_head;
  logic                           w_order_empty;
  logic                           w_order_pop;
  logic     [W_ORDER_COUNT_W-1:0] unused_w_order_count;
  logic     [        AXLEN_W-1:0] w_beat_q;
  logic                           w_go;

  assign w_order_in = '{slice: aw_head.slice, len: aw_head.ax.len};

  eh_fifo #(
      .WIDTH($bits(w_order_t)),
      .DEPTH(W_ORDER_DEPTH)
  ) u_w_order (
      .clk  (clk),
      .rst_n(rst_n),
      .push (aw_pass),
      .wdata(w_order_in),
      .pop  (w_order_pop),
      .rdata(w_order_head),
      .empty(w_order_empty),
      .full (w_order_full),
      .count(unused_w_order_count)
  );

  assign w_go        = !w_empty && !w_order_empty;
  assign w_pass      = w_go && sl_wready[w_order_head.slice];
  assign w_order_pop = w_pass && w_beat_q == w_order_head.len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_order_pop) begin
      w_beat_q <= '0;
    end else if (w_pass) begin
      w_beat_q <= w_beat_q + 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_w_out
    assign sl_w[s]      = w_head;
    assign sl_wvalid[s] = w_go && w_order_head.slice == SLICE_W'(s);
  end

  // B MERGE
  logic                         b_any;
  logic     [   NUM_SLICES-1:0] b_grant;
  logic     [      SLICE_W-1:0] b_from;
  logic                         b_take;
  logic                         b_full;
  logic                         b_empty;
  b_entry_t                     b_in;
  b_entry_t                     b_head;
  logic     [STAGE_COUNT_W-1:0] unused_b_count;

  eh_rr_arb #(
      .N(NUM_SLICES)
  ) u_b_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (sl_bvalid),
      .accept(b_take),
      .any   (b_any),
      .grant (b_grant),
      .index (b_from)
  );

  assign b_take    = b_any && !b_full;
  assign sl_bready = b_full ? '0 : b_grant;

  assign b_in = '{id: sl_bid[b_from], resp: sl_bresp[b_from]};

  eh_fifo #(
      .WIDTH($bits(b_entry_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_b_stage (
      .clk  (clk),
      .rst_n(rst_n),
      .push (b_take),
      .wdata(b_in),
      .pop  (io_bvalid && io_bready),
      .rdata(b_head),
      .empty(b_empty),
      .full (b_full),
      .count(unused_b_count)
  );

  assign io_bvalid = !b_empty;
  assign io_bid    = b_head.id;
  assign io_bresp  = b_head.resp;

  // R MERGE
  // Beats pass straight through, so a slice hands over a beat only in the cycle it leaves the port. A slice
  // frees an I/O read's tracker on that handshake, and a stage here would let the tracker be used again
  // while the line's beats still wait for RREADY.
  logic [NUM_SLICES-1:0] r_hold_q;  // slice of a shown beat or an unfinished burst
  logic [NUM_SLICES-1:0] r_request;
  logic                  r_any;
  logic [NUM_SLICES-1:0] r_grant;
  logic [   SLICE_W-1:0] r_from;
  logic                  r_take;

  assign r_request = (r_hold_q != '0) ? (sl_rvalid & r_hold_q) : sl_rvalid;

  eh_rr_arb #(
      .N(NUM_SLICES)
  ) u_r_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (r_request),
      .accept(r_take),
      .any   (r_any),
      .grant (r_grant),
      .index (r_from)
  );

  assign r_take    = r_any && io_rready;
  assign sl_rready = io_rready ? r_grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_hold_q <= '0;
    end else if (r_any) begin
      r_hold_q <= (io_rready && sl_r[r_from].last) ? '0 : r_grant;
    end
  end

  assign io_rvalid = r_any;
  assign io_rid    = sl_rid[r_from];
  assign io_r      = sl_r[r_from];

endmodule
