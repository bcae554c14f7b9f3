// Formal harness of the I/O split with an AXI4 master on two IDs and two slices.
module eh_io_split_props
  import eh_pkg::*;
#(
    parameter bit INVARIANTS = 1'b1  // invariants that make the induction close
) (
    input logic                                  clk,
    input logic                                  init_rise,
    input logic    [           1:0][AXI_ID_W-1:0] id_start,
    input logic    [           4:0]              watch,             // start following the next AW, W, AR, R, B
    input logic    [AXI_ID_W-1:0]                io_awid,
    input axi_ax_t                               io_aw,
    input logic                                  io_awvalid,
    input axi_w_t                                io_w,
    input logic                                  io_wvalid,
    input logic                                  io_bready,
    input logic    [AXI_ID_W-1:0]                io_arid,
    input axi_ax_t                               io_ar,
    input logic                                  io_arvalid,
    input logic                                  io_rready,
    input logic    [NUM_SLICES-1:0]              sl_awready,
    input logic    [NUM_SLICES-1:0]              sl_wready,
    input logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_bid,
    input logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp,
    input logic    [NUM_SLICES-1:0]              sl_bvalid,
    input logic    [NUM_SLICES-1:0]              sl_arready,
    input logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_rid,
    input axi_r_t  [NUM_SLICES-1:0]              sl_r,
    input logic    [NUM_SLICES-1:0]              sl_rvalid
);

  localparam int unsigned AW_WATCH = 0;
  localparam int unsigned W_WATCH = 1;
  localparam int unsigned AR_WATCH = 2;
  localparam int unsigned R_WATCH = 3;
  localparam int unsigned B_WATCH = 4;
  localparam int unsigned NUM_IDS = 2;
  localparam int unsigned FLIGHT_W = 3;  // items inside the split, at most two a channel
  localparam int unsigned OPEN_W = 4;
  localparam int unsigned ORDER_DEPTH = 8;  // AW bursts whose W beats have not all reached a slice
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_ax_t             ax;
  } addr_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_r_t              r;
  } read_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [XRESP_W-1:0]  resp;
  } resp_t;

  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [AXLEN_W-1:0] len;
  } burst_t;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n = !init_q;

  // The master uses two IDs, each a free constant. The split handles every ID alike, and two are enough
  // for one ID's bursts to wait behind another's at a stage head.
  logic                             init_done_q;
  logic [NUM_IDS-1:0][AXI_ID_W-1:0] id_of;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      id_of       <= id_start;
    end else begin
      init_done_q <= init_done_q || init_rise;
    end
  end

  // ---------------------------------------------------------------------------
  // DEVICE
  // ---------------------------------------------------------------------------
  logic                                  io_awready;
  logic                                  io_wready;
  logic    [AXI_ID_W-1:0]                io_bid;
  logic    [ XRESP_W-1:0]                io_bresp;
  logic                                  io_bvalid;
  logic                                  io_arready;
  logic    [AXI_ID_W-1:0]                io_rid;
  axi_r_t                                io_r;
  logic                                  io_rvalid;
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_awid;
  axi_ax_t [NUM_SLICES-1:0]              sl_aw;
  logic    [NUM_SLICES-1:0]              sl_awvalid;
  axi_w_t  [NUM_SLICES-1:0]              sl_w;
  logic    [NUM_SLICES-1:0]              sl_wvalid;
  logic    [NUM_SLICES-1:0]              sl_bready;
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_arid;
  axi_ax_t [NUM_SLICES-1:0]              sl_ar;
  logic    [NUM_SLICES-1:0]              sl_arvalid;
  logic    [NUM_SLICES-1:0]              sl_rready;

  eh_io_split u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done_q),
      .io_awid   (io_awid),
      .io_aw     (io_aw),
      .io_awvalid(io_awvalid),
      .io_awready(io_awready),
      .io_w      (io_w),
      .io_wvalid (io_wvalid),
      .io_wready (io_wready),
      .io_bid    (io_bid),
      .io_bresp  (io_bresp),
      .io_bvalid (io_bvalid),
      .io_bready (io_bready),
      .io_arid   (io_arid),
      .io_ar     (io_ar),
      .io_arvalid(io_arvalid),
      .io_arready(io_arready),
      .io_rid    (io_rid),
      .io_r      (io_r),
      .io_rvalid (io_rvalid),
      .io_rready (io_rready),
      .sl_awid   (sl_awid),
      .sl_aw     (sl_aw),
      .sl_awvalid(sl_awvalid),
      .sl_awready(sl_awready),
      .sl_w      (sl_w),
      .sl_wvalid (sl_wvalid),
      .sl_wready (sl_wready),
      .sl_bid    (sl_bid),
      .sl_bresp  (sl_bresp),
      .sl_bvalid (sl_bvalid),
      .sl_bready (sl_bready),
      .sl_arid   (sl_arid),
      .sl_ar     (sl_ar),
      .sl_arvalid(sl_arvalid),
      .sl_arready(sl_arready),
      .sl_rid    (sl_rid),
      .sl_r      (sl_r),
      .sl_rvalid (sl_rvalid),
      .sl_rready (sl_rready)
  );

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic                  io_aw_fire;
  logic                  io_w_fire;
  logic                  io_ar_fire;
  logic                  io_r_fire;
  logic                  io_b_fire;
  logic [NUM_SLICES-1:0] sl_aw_fire;
  logic [NUM_SLICES-1:0] sl_w_fire;
  logic [NUM_SLICES-1:0] sl_ar_fire;
  logic [NUM_SLICES-1:0] sl_r_fire;
  logic [NUM_SLICES-1:0] sl_b_fire;
  logic [   SLICE_W-1:0] aw_from;  // the slice of a slice-side handshake, when there is one
  logic [   SLICE_W-1:0] w_to;
  logic [   SLICE_W-1:0] ar_from;
  logic [   SLICE_W-1:0] r_from;
  logic [   SLICE_W-1:0] b_from;

  assign io_aw_fire = io_awvalid && io_awready;
  assign io_w_fire  = io_wvalid && io_wready;
  assign io_ar_fire = io_arvalid && io_arready;
  assign io_r_fire  = io_rvalid && io_rready;
  assign io_b_fire  = io_bvalid && io_bready;
  assign sl_aw_fire = sl_awvalid & sl_awready;
  assign sl_w_fire  = sl_wvalid & sl_wready;
  assign sl_ar_fire = sl_arvalid & sl_arready;
  assign sl_r_fire  = sl_rvalid & sl_rready;
  assign sl_b_fire  = sl_bvalid & sl_bready;
  assign aw_from    = sl_aw_fire[1];
  assign w_to       = sl_w_fire[1];
  assign ar_from    = sl_ar_fire[1];
  assign r_from     = sl_r_fire[1];
  assign b_from     = sl_b_fire[1];

  // ---------------------------------------------------------------------------
  // MASTER AND SLICES
  // ---------------------------------------------------------------------------
  // Every sender keeps a shown item until it is taken. A slice sends each R burst whole, as the port of a
  // one-slice build does, and answers only bursts open at it, from the address handshake there to its
  // RLAST or B there.
  logic                                  aw_wait_q;
  logic                                  w_wait_q;
  logic                                  ar_wait_q;
  logic    [AXI_ID_W-1:0]                awid_q;
  axi_ax_t                               aw_q;
  axi_w_t                                w_q;
  logic    [AXI_ID_W-1:0]                arid_q;
  axi_ax_t                               ar_q;
  logic    [NUM_SLICES-1:0]              sl_r_wait_q;
  logic    [NUM_SLICES-1:0]              sl_b_wait_q;
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_rid_q;
  axi_r_t  [NUM_SLICES-1:0]              sl_r_q;
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_bid_q;
  logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp_q;
  logic    [NUM_SLICES-1:0]              take_open_q;  // a burst taken from the slice has not had its RLAST taken
  logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] take_id_q;
  logic    [NUM_SLICES-1:0][NUM_IDS-1:0][OPEN_W-1:0] sl_reads_q;  // bursts open at each slice, per ID
  logic    [NUM_SLICES-1:0][NUM_IDS-1:0][OPEN_W-1:0] sl_writes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q   <= 1'b0;
      w_wait_q    <= 1'b0;
      ar_wait_q   <= 1'b0;
      sl_r_wait_q <= '0;
      sl_b_wait_q <= '0;
      take_open_q <= '0;
      sl_reads_q  <= '0;
      sl_writes_q <= '0;
    end else begin
      aw_wait_q   <= io_awvalid && !io_awready;
      w_wait_q    <= io_wvalid && !io_wready;
      ar_wait_q   <= io_arvalid && !io_arready;
      sl_r_wait_q <= sl_rvalid & ~sl_rready;
      sl_b_wait_q <= sl_bvalid & ~sl_bready;
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sl_r_fire[s]) take_open_q[s] <= !sl_r[s].last;
        for (int k = 0; k < NUM_IDS; k++) begin
          sl_reads_q[s][k] <= sl_reads_q[s][k] + OPEN_W'(sl_ar_fire[s] && sl_arid[s] == id_of[k]) -
                              OPEN_W'(sl_r_fire[s] && sl_r[s].last && sl_rid[s] == id_of[k]);
          sl_writes_q[s][k] <= sl_writes_q[s][k] + OPEN_W'(sl_aw_fire[s] && sl_awid[s] == id_of[k]) -
                               OPEN_W'(sl_b_fire[s] && sl_bid[s] == id_of[k]);
        end
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sl_r_fire[s]) take_id_q[s] <= sl_rid[s];
    end
    awid_q     <= io_awid;
    aw_q       <= io_aw;
    w_q        <= io_w;
    arid_q     <= io_arid;
    ar_q       <= io_ar;
    sl_rid_q   <= sl_rid;
    sl_r_q     <= sl_r;
    sl_bid_q   <= sl_bid;
    sl_bresp_q <= sl_bresp;
  end

  logic                  master_legal;
  logic [NUM_SLICES-1:0] slice_legal;

  assign master_legal = id_of[0] != id_of[1] &&
                        (io_awid == id_of[0] || io_awid == id_of[1]) &&
                        (io_arid == id_of[0] || io_arid == id_of[1]) &&
                        (!aw_wait_q || (io_awvalid && io_awid == awid_q && io_aw == aw_q)) &&
                        (!w_wait_q || (io_wvalid && io_w == w_q)) &&
                        (!ar_wait_q || (io_arvalid && io_arid == arid_q && io_ar == ar_q));

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign slice_legal[s] =
        (!sl_r_wait_q[s] || (sl_rvalid[s] && sl_rid[s] == sl_rid_q[s] && sl_r[s] == sl_r_q[s])) &&
        (!sl_b_wait_q[s] || (sl_bvalid[s] && sl_bid[s] == sl_bid_q[s] && sl_bresp[s] == sl_bresp_q[s])) &&
        (!sl_rvalid[s] || !take_open_q[s] || sl_rid[s] == take_id_q[s]) &&
        (!sl_rvalid[s] || (sl_rid[s] == id_of[0] && sl_reads_q[s][0] != '0) ||
                          (sl_rid[s] == id_of[1] && sl_reads_q[s][1] != '0)) &&
        (!sl_bvalid[s] || (sl_bid[s] == id_of[0] && sl_writes_q[s][0] != '0) ||
                          (sl_bid[s] == id_of[1] && sl_writes_q[s][1] != '0));
  end

  always_comb begin
    if (rst_n) begin
      assume (master_legal);
      assume (slice_legal == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHED ITEMS
  // ---------------------------------------------------------------------------
  // Each channel follows one item chosen freely as it enters the split, counting the items ahead of it,
  // and compares it with the item that leaves when none is left ahead. This checks every position of
  // the stream, so an item lost, repeated, reordered or changed fails.
`define EH_WATCH(name, kind, start, in_fire, in_item, out_fire, out_item) \
  logic [FLIGHT_W-1:0] name``_flight_q; \
  logic                name``_on_q; \
  logic [FLIGHT_W-1:0] name``_ahead_q; \
  kind                 name``_item_q; \
  logic                name``_begin; \
  logic                name``_active; \
  logic [FLIGHT_W-1:0] name``_ahead; \
  kind                 name``_item; \
  logic                name``_due; \
  logic                name``_kept; \
  logic                name``_real; \
  assign name``_begin  = start && in_fire && !name``_on_q; \
  assign name``_active = name``_on_q || name``_begin; \
  assign name``_ahead  = name``_on_q ? name``_ahead_q : name``_flight_q; \
  assign name``_item   = name``_on_q ? name``_item_q : in_item; \
  assign name``_due    = name``_active && out_fire && name``_ahead == '0; \
  assign name``_kept   = !name``_due || out_item == name``_item; \
  assign name``_real   = !out_fire || name``_flight_q != '0 || in_fire; \
  always_ff @(posedge clk) begin \
    if (!rst_n) begin \
      name``_flight_q <= '0; \
      name``_on_q     <= 1'b0; \
    end else begin \
      name``_flight_q <= name``_flight_q + FLIGHT_W'(in_fire) - FLIGHT_W'(out_fire); \
      name``_on_q     <= name``_active && !name``_due; \
      name``_ahead_q  <= name``_ahead - FLIGHT_W'(name``_active && out_fire); \
      if (name``_begin) name``_item_q <= in_item; \
    end \
  end

  `EH_WATCH(aw, addr_t, watch[AW_WATCH], io_aw_fire, addr_t'({io_awid, io_aw}), sl_aw_fire != '0,
            addr_t'({sl_awid[aw_from], sl_aw[aw_from]}))
  `EH_WATCH(w, axi_w_t, watch[W_WATCH], io_w_fire, io_w, sl_w_fire != '0, sl_w[w_to])
  `EH_WATCH(ar, addr_t, watch[AR_WATCH], io_ar_fire, addr_t'({io_arid, io_ar}), sl_ar_fire != '0,
            addr_t'({sl_arid[ar_from], sl_ar[ar_from]}))
  `EH_WATCH(r, read_t, watch[R_WATCH], sl_r_fire != '0, read_t'({sl_rid[r_from], sl_r[r_from]}), io_r_fire,
            read_t'({io_rid, io_r}))
  `EH_WATCH(b, resp_t, watch[B_WATCH], sl_b_fire != '0, resp_t'({sl_bid[b_from], sl_bresp[b_from]}),
            io_b_fire, resp_t'({io_bid, io_bresp}))

  // ---------------------------------------------------------------------------
  // W ORDER
  // ---------------------------------------------------------------------------
  // The slice and length of every AW taken at the port, in order, until its last W beat reaches a
  // slice. The first order_sent_q of them have gone to their slices.
  burst_t [ORDER_DEPTH-1:0] order_q;
  logic   [ORDER_COUNT_W-1:0] order_count_q;
  logic   [ORDER_COUNT_W-1:0] order_sent_q;
  logic   [AXLEN_W-1:0]     beat_q;
  logic                     w_sent;
  logic                     order_pop;

  assign w_sent    = sl_w_fire != '0;
  assign order_pop = w_sent && order_count_q != '0 && beat_q == order_q[0].len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
      order_sent_q  <= '0;
      beat_q        <= '0;
    end else begin
      for (int i = 0; i < ORDER_DEPTH; i++) begin
        if (order_pop) order_q[i] <= (i == ORDER_DEPTH - 1) ? '0 : order_q[i+1];
      end
      if (io_aw_fire) begin
        order_q[int'(order_count_q)-int'(order_pop)] <= '{slice: slice_of(io_aw.addr), len: io_aw.len};
      end
      order_count_q <= order_count_q + ORDER_COUNT_W'(io_aw_fire) - ORDER_COUNT_W'(order_pop);
      order_sent_q  <= order_sent_q + ORDER_COUNT_W'(sl_aw_fire != '0) - ORDER_COUNT_W'(order_pop);
      if (order_pop) beat_q <= '0;
      else if (w_sent) beat_q <= beat_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // OPEN BURSTS PER ID
  // ---------------------------------------------------------------------------
  // A burst is open from its address handshake at a slice to its RLAST or B at the port. The slice of
  // the latest burst of each ID is kept, and all open bursts of the ID must be there.
  logic [NUM_IDS-1:0][ OPEN_W-1:0] reads_q;
  logic [NUM_IDS-1:0][ OPEN_W-1:0] writes_q;
  logic [NUM_IDS-1:0][SLICE_W-1:0] read_slice_q;
  logic [NUM_IDS-1:0][SLICE_W-1:0] write_slice_q;
  logic [NUM_IDS-1:0]              read_opened;
  logic [NUM_IDS-1:0]              write_opened;
  logic [NUM_IDS-1:0]              read_closed;
  logic [NUM_IDS-1:0]              write_closed;

  for (genvar k = 0; k < NUM_IDS; k++) begin : g_id
    assign read_opened[k]  = sl_ar_fire != '0 && sl_arid[ar_from] == id_of[k];
    assign write_opened[k] = sl_aw_fire != '0 && sl_awid[aw_from] == id_of[k];
    assign read_closed[k]  = io_r_fire && io_r.last && io_rid == id_of[k];
    assign write_closed[k] = io_b_fire && io_bid == id_of[k];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_q[k]       <= '0;
        writes_q[k]      <= '0;
        read_slice_q[k]  <= '0;
        write_slice_q[k] <= '0;
      end else begin
        reads_q[k]  <= reads_q[k] + OPEN_W'(read_opened[k]) - OPEN_W'(read_closed[k]);
        writes_q[k] <= writes_q[k] + OPEN_W'(write_opened[k]) - OPEN_W'(write_closed[k]);
        if (read_opened[k]) read_slice_q[k] <= ar_from;
        if (write_opened[k]) write_slice_q[k] <= aw_from;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // R BURSTS AND HELD OUTPUTS
  // ---------------------------------------------------------------------------
  logic                  port_open_q;  // an R burst has started at the port and not ended
  logic [AXI_ID_W-1:0]   port_rid_q;
  logic                  io_r_wait_q;
  logic                  io_b_wait_q;
  read_t                 io_read_q;
  resp_t                 io_resp_q;
  logic [NUM_SLICES-1:0] sl_ar_wait_q;
  logic [NUM_SLICES-1:0] sl_aw_wait_q;
  logic [NUM_SLICES-1:0] sl_w_wait_q;
  addr_t [NUM_SLICES-1:0] sl_ar_item_q;
  addr_t [NUM_SLICES-1:0] sl_aw_item_q;
  axi_w_t [NUM_SLICES-1:0] sl_w_item_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_open_q  <= 1'b0;
      io_r_wait_q  <= 1'b0;
      io_b_wait_q  <= 1'b0;
      sl_ar_wait_q <= '0;
      sl_aw_wait_q <= '0;
      sl_w_wait_q  <= '0;
    end else begin
      if (io_r_fire) port_open_q <= !io_r.last;
      io_r_wait_q  <= io_rvalid && !io_rready;
      io_b_wait_q  <= io_bvalid && !io_bready;
      sl_ar_wait_q <= sl_arvalid & ~sl_arready;
      sl_aw_wait_q <= sl_awvalid & ~sl_awready;
      sl_w_wait_q  <= sl_wvalid & ~sl_wready;
    end
    if (io_r_fire) port_rid_q <= io_rid;
    io_read_q <= '{id: io_rid, r: io_r};
    io_resp_q <= '{id: io_bid, resp: io_bresp};
    for (int s = 0; s < NUM_SLICES; s++) begin
      sl_ar_item_q[s] <= '{id: sl_arid[s], ax: sl_ar[s]};
      sl_aw_item_q[s] <= '{id: sl_awid[s], ax: sl_aw[s]};
      sl_w_item_q[s]  <= sl_w[s];
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic                  ready_after_init;
  logic                  one_each;  // at most one slice-side handshake a channel and cycle
  logic                  w_to_burst;
  logic                  w_after_aw;
  logic [NUM_IDS-1:0]    ar_id_order;
  logic [NUM_IDS-1:0]    aw_id_order;
  logic                  r_take_whole;
  logic                  r_through;  // a slice hands over an R beat only as it leaves the port
  logic                  r_port_whole;
  logic                  io_held;
  logic [NUM_SLICES-1:0] ar_to_hash;
  logic [NUM_SLICES-1:0] aw_to_hash;
  logic [NUM_SLICES-1:0] sl_held;
  logic                  ar_lone;
  logic                  aw_lone;

  assign ready_after_init = !(io_awready || io_wready || io_arready) || (rst_n && init_done_q);
  assign one_each = sl_aw_fire != '1 && sl_w_fire != '1 && sl_ar_fire != '1 && sl_r_fire != '1 &&
                    sl_b_fire != '1;

  // a W beat goes to the slice of the oldest burst still owed beats, once that burst's AW has gone there
  assign w_to_burst = !w_sent || (order_count_q != '0 && w_to == order_q[0].slice);
  assign w_after_aw = !w_sent || order_sent_q != '0 || sl_aw_fire != '0;

  // a burst closing at the port in the same cycle counts as closed
  for (genvar k = 0; k < NUM_IDS; k++) begin : g_order
    assign ar_id_order[k] = !read_opened[k] || read_slice_q[k] == ar_from ||
                            reads_q[k] == OPEN_W'(read_closed[k]);
    assign aw_id_order[k] = !write_opened[k] || write_slice_q[k] == aw_from ||
                            writes_q[k] == OPEN_W'(write_closed[k]);
  end

  assign r_take_whole = (sl_r_fire & ~take_open_q & {take_open_q[0], take_open_q[1]}) == '0;
  assign r_through = (sl_r_fire != '0) == io_r_fire;
  assign r_port_whole = !io_rvalid || !port_open_q || io_rid == port_rid_q;
  assign io_held = (!io_r_wait_q || (io_rvalid && read_t'({io_rid, io_r}) == io_read_q)) &&
                   (!io_b_wait_q || (io_bvalid && resp_t'({io_bid, io_bresp}) == io_resp_q));

  // A burst taken while none of its direction is in the split goes to its slice in the same cycle, when
  // that slice is ready and its ID may open a burst there. The split keeps at most 7 bursts open per ID
  // and direction, and an AW also needs room in the W order queue of 4.
  logic               ar_second;  // the burst's ID is id_of[1]
  logic               aw_second;
  logic [SLICE_W-1:0] ar_slice;
  logic [SLICE_W-1:0] aw_slice;

  assign ar_second = io_arid == id_of[1];
  assign aw_second = io_awid == id_of[1];
  assign ar_slice  = slice_of(io_ar.addr);
  assign aw_slice  = slice_of(io_aw.addr);
  assign ar_lone = !(io_ar_fire && ar_flight_q == '0 && sl_arready[ar_slice] && reads_q[ar_second] != 4'd7 &&
                     (reads_q[ar_second] == '0 || read_slice_q[ar_second] == ar_slice)) ||
                   sl_ar_fire[ar_slice];
  assign aw_lone = !(io_aw_fire && aw_flight_q == '0 && sl_awready[aw_slice] && writes_q[aw_second] != 4'd7 &&
                     (writes_q[aw_second] == '0 || write_slice_q[aw_second] == aw_slice) && order_sent_q < 4) ||
                   sl_aw_fire[aw_slice];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rule
    assign ar_to_hash[s] = !sl_arvalid[s] || slice_of(sl_ar[s].addr) == SLICE_W'(s);
    assign aw_to_hash[s] = !sl_awvalid[s] || slice_of(sl_aw[s].addr) == SLICE_W'(s);
    assign sl_held[s] =
        (!sl_ar_wait_q[s] || (sl_arvalid[s] && addr_t'({sl_arid[s], sl_ar[s]}) == sl_ar_item_q[s])) &&
        (!sl_aw_wait_q[s] || (sl_awvalid[s] && addr_t'({sl_awid[s], sl_aw[s]}) == sl_aw_item_q[s])) &&
        (!sl_w_wait_q[s] || (sl_wvalid[s] && sl_w[s] == sl_w_item_q[s]));
  end

  always_comb begin
    p_ready_after_init : assert (ready_after_init);
    if (rst_n) begin
      p_one_each : assert (one_each);
      p_ar_to_hash : assert (ar_to_hash == '1);
      p_aw_to_hash : assert (aw_to_hash == '1);
      p_aw_kept : assert (aw_kept && aw_real);
      p_ar_kept : assert (ar_kept && ar_real);
      p_w_kept : assert (w_kept && w_real);
      p_r_kept : assert (r_kept && r_real);
      p_b_kept : assert (b_kept && b_real);
      p_w_to_burst : assert (w_to_burst);
      p_w_after_aw : assert (w_after_aw);
      p_ar_id_order : assert (ar_id_order == '1);
      p_aw_id_order : assert (aw_id_order == '1);
      p_r_take_whole : assert (r_take_whole);
      p_r_through : assert (r_through);
      p_r_port_whole : assert (r_port_whole);
      p_io_held : assert (io_held);
      p_sl_held : assert (sl_held == '1);
      p_ar_lone : assert (ar_lone);
      p_aw_lone : assert (aw_lone);
      p_order_fits : assert (!io_aw_fire || order_count_q != ORDER_COUNT_W'(ORDER_DEPTH) || order_pop);
      p_w_owed_fits : assert (u_dut.u_w_owed.count <= 4'(order_count_q) && !u_dut.w_owed_full);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_id_both : cover (read_opened[0] && ar_from == 1'b1 && read_slice_q[0] == 1'b0);
      c_w_second : cover (order_pop && order_q[0].slice == 1'b1 && order_q[0].len == 8'd1 && order_count_q > 1);
      c_r_wait : cover (sl_rvalid == '1 && take_open_q[0] && io_r_fire && r_due);
      c_b_both : cover (sl_b_fire[1] && sl_bvalid[0] && b_due);
      c_ar_lone : cover (io_ar_fire && sl_ar_fire != '0 && ar_flight_q == '0 && ar_due);
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  // The harness's counts match the split's stages, the watched items sit where their count says, the
  // AW order is the W order queue followed by the AW stage, and each ID's open bursts are at its slice
  // or are Bs in the B stage.
  localparam int unsigned STAGE_DEPTH = 2;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [SLICE_W-1:0]  slice;
    axi_ax_t             ax;
  } stage_addr_t;

  stage_addr_t [STAGE_DEPTH-1:0] aw_entry;  // head first
  stage_addr_t [STAGE_DEPTH-1:0] ar_entry;
  axi_w_t      [STAGE_DEPTH-1:0] w_entry;
  resp_t       [STAGE_DEPTH-1:0] b_entry;
  burst_t      [            3:0] order_entry;
  logic        [STAGE_DEPTH-1:0] aw_here;
  logic        [STAGE_DEPTH-1:0] ar_here;
  logic        [STAGE_DEPTH-1:0] b_here;
  logic        [            1:0] order_sent;

  assign order_sent = order_sent_q[1:0];

  for (genvar k = 0; k < STAGE_DEPTH; k++) begin : g_entry
    assign aw_entry[k] = u_dut.u_aw_stage.mem[u_dut.u_aw_stage.rd_ptr^1'(k)];
    assign ar_entry[k] = u_dut.u_ar_stage.mem[u_dut.u_ar_stage.rd_ptr^1'(k)];
    assign w_entry[k]  = u_dut.u_w_stage.mem[u_dut.u_w_stage.rd_ptr^1'(k)];
    assign b_entry[k]  = u_dut.u_b_stage.mem[u_dut.u_b_stage.rd_ptr^1'(k)];
    assign aw_here[k]  = k < int'(aw_flight_q);
    assign ar_here[k]  = k < int'(ar_flight_q);
    assign b_here[k]   = k < int'(b_flight_q);
  end

  for (genvar i = 0; i < 4; i++) begin : g_order_entry
    assign order_entry[i] = u_dut.u_w_order.mem[u_dut.u_w_order.rd_ptr+2'(i)];
  end

  logic                                 stages_exact;
  logic                                 order_exact;
  logic                                 entries_legal;
  logic                                 watched_exact;
  logic [NUM_IDS-1:0]                   open_exact;
  logic                                 bursts_exact;
  logic                                 w_owed_exact;
  logic [NUM_IDS-1:0][            1:0] resps_held;
  logic [  SLICE_W-1:0]                 r_open_from;
  logic [  SLICE_W-1:0]                 r_held_from;

  // The W owed queue holds the lengths of the AWs of order_q from owed_first on. Every beat taken at the port
  // for the AWs before owed_first and for its head has reached a slice or waits in the W stage.
  logic [ORDER_COUNT_W-1:0] owed_first;
  logic [              9:0] beats_taken;

  always_comb begin
    owed_first   = order_count_q - ORDER_COUNT_W'(u_dut.u_w_owed.count);
    w_owed_exact = 4'(u_dut.u_w_owed.count) <= 4'(order_count_q) && owed_first <= 2 &&
                   u_dut.u_w_owed.wr_ptr == u_dut.u_w_owed.rd_ptr + 3'(u_dut.u_w_owed.count) &&
                   (u_dut.u_w_owed.count == '0 ? u_dut.port_beat_q == '0 :
                                                 u_dut.port_beat_q <= order_q[owed_first].len);
    for (int i = 0; i < 6; i++) begin
      if (i < int'(u_dut.u_w_owed.count) && int'(owed_first) + i < ORDER_DEPTH &&
          u_dut.u_w_owed.mem[u_dut.u_w_owed.rd_ptr+3'(i)] != order_q[int'(owed_first)+i].len) begin
        w_owed_exact = 1'b0;
      end
    end
    beats_taken = 10'(u_dut.port_beat_q);
    if (owed_first >= 1) beats_taken = beats_taken + 10'(order_q[0].len) + 10'd1;
    if (owed_first >= 2) beats_taken = beats_taken + 10'(order_q[1].len) + 10'd1;
    w_owed_exact = w_owed_exact && beats_taken == 10'(beat_q) + 10'(w_flight_q);
  end

  assign stages_exact =
      u_dut.u_aw_stage.count == 2'(aw_flight_q) && aw_flight_q <= STAGE_DEPTH &&
      u_dut.u_aw_stage.wr_ptr == (u_dut.u_aw_stage.rd_ptr ^ aw_flight_q[0]) &&
      u_dut.u_ar_stage.count == 2'(ar_flight_q) && ar_flight_q <= STAGE_DEPTH &&
      u_dut.u_ar_stage.wr_ptr == (u_dut.u_ar_stage.rd_ptr ^ ar_flight_q[0]) &&
      u_dut.u_w_stage.count == 2'(w_flight_q) && w_flight_q <= STAGE_DEPTH &&
      u_dut.u_w_stage.wr_ptr == (u_dut.u_w_stage.rd_ptr ^ w_flight_q[0]) &&
      r_flight_q == '0 &&
      u_dut.u_b_stage.count == 2'(b_flight_q) && b_flight_q <= STAGE_DEPTH &&
      u_dut.u_b_stage.wr_ptr == (u_dut.u_b_stage.rd_ptr ^ b_flight_q[0]);

  always_comb begin
    order_exact = u_dut.u_w_order.count == 3'(order_sent_q) && order_sent_q <= 4 &&
                  u_dut.u_w_order.wr_ptr == u_dut.u_w_order.rd_ptr + order_sent &&
                  order_count_q == order_sent_q + ORDER_COUNT_W'(aw_flight_q) &&
                  u_dut.w_beat_q == beat_q && (order_sent_q == '0 ? beat_q == '0 : beat_q <= order_q[0].len);
    for (int i = 0; i < 4; i++) begin
      if (i < int'(order_sent_q) && order_entry[i] != order_q[i]) order_exact = 1'b0;
    end
    for (int k = 0; k < STAGE_DEPTH; k++) begin
      if (aw_here[k] && order_q[int'(order_sent_q)+k] != burst_t'({aw_entry[k].slice, aw_entry[k].ax.len})) begin
        order_exact = 1'b0;
      end
    end

    entries_legal = 1'b1;
    for (int k = 0; k < STAGE_DEPTH; k++) begin
      if (aw_here[k] && (aw_entry[k].slice != slice_of(aw_entry[k].ax.addr) ||
                         (aw_entry[k].id != id_of[0] && aw_entry[k].id != id_of[1]))) begin
        entries_legal = 1'b0;
      end
      if (ar_here[k] && (ar_entry[k].slice != slice_of(ar_entry[k].ax.addr) ||
                         (ar_entry[k].id != id_of[0] && ar_entry[k].id != id_of[1]))) begin
        entries_legal = 1'b0;
      end
      if (b_here[k] && b_entry[k].id != id_of[0] && b_entry[k].id != id_of[1]) entries_legal = 1'b0;
    end

    watched_exact =
        (!aw_on_q || (aw_ahead_q < aw_flight_q &&
                      addr_t'({aw_entry[aw_ahead_q[0]].id, aw_entry[aw_ahead_q[0]].ax}) == aw_item_q)) &&
        (!ar_on_q || (ar_ahead_q < ar_flight_q &&
                      addr_t'({ar_entry[ar_ahead_q[0]].id, ar_entry[ar_ahead_q[0]].ax}) == ar_item_q)) &&
        (!w_on_q || (w_ahead_q < w_flight_q && w_entry[w_ahead_q[0]] == w_item_q)) &&
        !r_on_q &&
        (!b_on_q || (b_ahead_q < b_flight_q && b_entry[b_ahead_q[0]] == b_item_q));

    for (int k = 0; k < NUM_IDS; k++) begin
      resps_held[k] = '0;
      for (int j = 0; j < STAGE_DEPTH; j++) begin
        resps_held[k] = resps_held[k] + 2'(b_here[j] && b_entry[j].id == id_of[k]);
      end
      open_exact[k] =
          3'(reads_q[k]) == u_dut.open_count_q[1][id_of[k]] && reads_q[k] <= 7 &&
          (reads_q[k] == '0 || u_dut.open_slice_q[1][id_of[k]] == read_slice_q[k]) &&
          sl_reads_q[read_slice_q[k]][k] == reads_q[k] &&
          sl_reads_q[!read_slice_q[k]][k] == '0 &&
          3'(writes_q[k]) == u_dut.open_count_q[0][id_of[k]] && writes_q[k] <= 7 &&
          (writes_q[k] == '0 || u_dut.open_slice_q[0][id_of[k]] == write_slice_q[k]) &&
          sl_writes_q[write_slice_q[k]][k] <= writes_q[k] &&
          sl_writes_q[write_slice_q[k]][k] + OPEN_W'(resps_held[k]) == writes_q[k] &&
          sl_writes_q[!write_slice_q[k]][k] == '0;
    end

    // the burst taken from a slice is the one open at the port, and a beat shown while RREADY was low keeps
    // its slice
    r_open_from = take_open_q[1];
    r_held_from = u_dut.r_hold_q[1];
    bursts_exact = take_open_q != '1 && u_dut.r_hold_q != '1 &&
                   (!take_open_q[r_open_from] || take_id_q[r_open_from] == id_of[0] ||
                    take_id_q[r_open_from] == id_of[1]) &&
                   (take_open_q == '0 ? !port_open_q :
                                        (port_open_q && port_rid_q == take_id_q[r_open_from])) &&
                   (take_open_q == '0 ? (u_dut.r_hold_q == '0 || io_r_wait_q) :
                                        u_dut.r_hold_q == take_open_q) &&
                   (!io_r_wait_q || (u_dut.r_hold_q != '0 && sl_r_wait_q[r_held_from] &&
                                     io_read_q == read_t'({sl_rid_q[r_held_from], sl_r_q[r_held_from]})));
  end

  always_comb begin
    if (rst_n && INVARIANTS) begin
      i_stages_exact : assert (stages_exact);
      i_order_exact : assert (order_exact);
      i_entries_legal : assert (entries_legal);
      i_watched_exact : assert (watched_exact);
      i_open_exact : assert (open_exact == '1);
      i_bursts_exact : assert (bursts_exact);
      i_w_owed_exact : assert (w_owed_exact);
    end
  end

endmodule
