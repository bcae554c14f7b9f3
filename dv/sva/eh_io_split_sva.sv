// Routing, per-ID order and handshake checks on one I/O port split.
module eh_io_split_sva
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic    [AXI_ID_W-1:0] io_awid,
    input axi_ax_t                io_aw,
    input logic                   io_awvalid,
    input logic                   io_awready,
    input axi_w_t                 io_w,
    input logic                   io_wvalid,
    input logic                   io_wready,
    input logic    [AXI_ID_W-1:0] io_bid,
    input logic    [ XRESP_W-1:0] io_bresp,
    input logic                   io_bvalid,
    input logic                   io_bready,
    input logic    [AXI_ID_W-1:0] io_arid,
    input axi_ax_t                io_ar,
    input logic                   io_arvalid,
    input logic                   io_arready,
    input logic    [AXI_ID_W-1:0] io_rid,
    input axi_r_t                 io_r,
    input logic                   io_rvalid,
    input logic                   io_rready,

    input logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_awid,
    input axi_ax_t [NUM_SLICES-1:0]               sl_aw,
    input logic    [NUM_SLICES-1:0]               sl_awvalid,
    input logic    [NUM_SLICES-1:0]               sl_awready,
    input axi_w_t  [NUM_SLICES-1:0]               sl_w,
    input logic    [NUM_SLICES-1:0]               sl_wvalid,
    input logic    [NUM_SLICES-1:0]               sl_wready,
    input logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_bid,
    input logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp,
    input logic    [NUM_SLICES-1:0]               sl_bvalid,
    input logic    [NUM_SLICES-1:0]               sl_bready,
    input logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_arid,
    input axi_ax_t [NUM_SLICES-1:0]               sl_ar,
    input logic    [NUM_SLICES-1:0]               sl_arvalid,
    input logic    [NUM_SLICES-1:0]               sl_arready,
    input logic    [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_rid,
    input axi_r_t  [NUM_SLICES-1:0]               sl_r,
    input logic    [NUM_SLICES-1:0]               sl_rvalid,
    input logic    [NUM_SLICES-1:0]               sl_rready
);

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;
  localparam int unsigned OPEN_W = 5;  // bursts open per slice and ID
  localparam int unsigned BEATS_W = 16;  // W beats owed, AWLEN + 1 a burst

  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic io_aw_fire;
  logic io_w_fire;
  logic io_b_fire;
  logic io_ar_fire;
  logic io_r_fire;

  assign io_aw_fire = io_awvalid && io_awready;
  assign io_w_fire  = io_wvalid && io_wready;
  assign io_b_fire  = io_bvalid && io_bready;
  assign io_ar_fire = io_arvalid && io_arready;
  assign io_r_fire  = io_rvalid && io_rready;

  logic [NUM_SLICES-1:0] sl_aw_fire;
  logic [NUM_SLICES-1:0] sl_w_fire;
  logic [NUM_SLICES-1:0] sl_b_fire;
  logic [NUM_SLICES-1:0] sl_ar_fire;
  logic [NUM_SLICES-1:0] sl_r_last;

  assign sl_aw_fire = sl_awvalid & sl_awready;
  assign sl_w_fire  = sl_wvalid & sl_wready;
  assign sl_b_fire  = sl_bvalid & sl_bready;
  assign sl_ar_fire = sl_arvalid & sl_arready;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_last
    assign sl_r_last[s] = sl_rvalid[s] && sl_rready[s] && sl_r[s].last;
  end

  // The first cycle of a reset may still show the state before it.
  logic in_reset_q;

  always_ff @(posedge clk) in_reset_q <= !rst_n;

  // ---------------------------------------------------------------------------
  // BURSTS OPEN PER ID
  // ---------------------------------------------------------------------------
  // A burst is open from its address handshake at a slice to its RLAST or B at the port. The slice of
  // the latest burst of each ID is kept, and every open burst of the ID must be there.
  logic [SLICE_W-1:0] aw_from;  // the slice of a slice-side handshake, when there is one
  logic [SLICE_W-1:0] w_to;
  logic [SLICE_W-1:0] ar_from;
  logic [SLICE_W-1:0] r_from;
  logic [SLICE_W-1:0] b_from;

  function automatic logic [SLICE_W-1:0] fired(input logic [NUM_SLICES-1:0] fire);
    fired = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (fire[s]) fired = SLICE_W'(s);
    end
  endfunction

  assign aw_from = fired(sl_aw_fire);
  assign w_to    = fired(sl_w_fire);
  assign ar_from = fired(sl_ar_fire);
  assign r_from  = fired(sl_rvalid & sl_rready);
  assign b_from  = fired(sl_b_fire);

  logic [NUM_IDS-1:0][OPEN_W+1:0]  reads_open;
  logic [NUM_IDS-1:0][OPEN_W+1:0]  writes_open;
  logic [NUM_IDS-1:0][SLICE_W-1:0] read_slice_q;
  logic [NUM_IDS-1:0][SLICE_W-1:0] write_slice_q;
  logic [NUM_IDS-1:0]              read_opened;
  logic [NUM_IDS-1:0]              write_opened;
  logic [NUM_IDS-1:0]              read_closed;
  logic [NUM_IDS-1:0]              write_closed;
  logic [NUM_SLICES-1:0][BEATS_W-1:0] sl_w_owed;

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    assign read_opened[id]  = sl_ar_fire != '0 && sl_arid[ar_from] == AXI_ID_W'(id);
    assign write_opened[id] = sl_aw_fire != '0 && sl_awid[aw_from] == AXI_ID_W'(id);
    assign read_closed[id]  = io_r_fire && io_r.last && io_rid == AXI_ID_W'(id);
    assign write_closed[id] = io_b_fire && io_bid == AXI_ID_W'(id);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        reads_open[id]    <= '0;
        writes_open[id]   <= '0;
        read_slice_q[id]  <= '0;
        write_slice_q[id] <= '0;
      end else begin
        reads_open[id]  <= reads_open[id] + (OPEN_W + 2)'(read_opened[id]) - (OPEN_W + 2)'(read_closed[id]);
        writes_open[id] <= writes_open[id] + (OPEN_W + 2)'(write_opened[id]) - (OPEN_W + 2)'(write_closed[id]);
        if (read_opened[id]) read_slice_q[id] <= ar_from;
        if (write_opened[id]) write_slice_q[id] <= aw_from;
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_owed
    always_ff @(posedge clk) begin
      if (!rst_n) sl_w_owed[s] <= '0;
      else sl_w_owed[s] <= sl_w_owed[s] + (sl_aw_fire[s] ? BEATS_W'(sl_aw[s].len) + 1'b1 : '0) - BEATS_W'(sl_w_fire[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // PORT SIDE STATE
  // ---------------------------------------------------------------------------
  logic [NUM_IDS-1:0][OPEN_W+1:0] io_reads_open;
  logic [NUM_IDS-1:0][OPEN_W+1:0] io_writes_open;
  logic [BEATS_W-1:0]             io_w_owed;
  logic                           r_open_q;  // an R burst has started at the port and not ended
  logic [AXI_ID_W-1:0]            r_id_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      io_reads_open  <= '0;
      io_writes_open <= '0;
      io_w_owed      <= '0;
      r_open_q       <= 1'b0;
      r_id_q         <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        io_reads_open[id] <= io_reads_open[id] + (OPEN_W + 2)'(io_ar_fire && io_arid == AXI_ID_W'(id)) -
            (OPEN_W + 2)'(io_r_fire && io_r.last && io_rid == AXI_ID_W'(id));
        io_writes_open[id] <= io_writes_open[id] + (OPEN_W + 2)'(io_aw_fire && io_awid == AXI_ID_W'(id)) -
            (OPEN_W + 2)'(io_b_fire && io_bid == AXI_ID_W'(id));
      end
      io_w_owed <= io_w_owed + (io_aw_fire ? BEATS_W'(io_aw.len) + 1'b1 : '0) - BEATS_W'(io_w_fire);
      if (io_r_fire) begin
        r_open_q <= !io_r.last;
        r_id_q   <= io_rid;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TURNS OF THE R AND B MERGES
  // ---------------------------------------------------------------------------
  // A slice is passed over when a whole R burst or a B of the other slice is taken while it waits.
  // Passed over twice in a row breaks the turns.
  logic [NUM_SLICES-1:0] sl_r_fire;
  logic [NUM_SLICES-1:0] sl_r_first;  // first beat of a burst taken from the slice
  logic [NUM_SLICES-1:0] sl_r_open_q;
  logic [NUM_SLICES-1:0] r_waited_q;  // waiting since the other slice's burst began
  logic [NUM_SLICES-1:0] r_passed_q;
  logic [NUM_SLICES-1:0] b_passed_q;

  assign sl_r_fire  = sl_rvalid & sl_rready;
  assign sl_r_first = sl_r_fire & ~sl_r_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sl_r_open_q <= '0;
      r_waited_q  <= '0;
      r_passed_q  <= '0;
      b_passed_q  <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sl_r_fire[s]) sl_r_open_q[s] <= !sl_r[s].last;
        if (sl_r_first[NUM_SLICES-1-s]) r_waited_q[s] <= sl_rvalid[s] && !sl_r_fire[s];
        else if (!sl_rvalid[s]) r_waited_q[s] <= 1'b0;
        if (sl_r_first[s]) r_passed_q[s] <= 1'b0;
        else if (sl_r_last[NUM_SLICES-1-s] && r_waited_q[s] && sl_rvalid[s]) r_passed_q[s] <= 1'b1;
        if (sl_b_fire[s]) b_passed_q[s] <= 1'b0;
        else if (sl_b_fire[NUM_SLICES-1-s] && sl_bvalid[s]) b_passed_q[s] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // HELD REQUESTS
  // ---------------------------------------------------------------------------
  logic [NUM_SLICES-1:0]               sl_ar_wait_q;
  logic [NUM_SLICES-1:0]               sl_aw_wait_q;
  logic [NUM_SLICES-1:0]               sl_w_wait_q;
  logic [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_arid_q;
  axi_ax_t [NUM_SLICES-1:0]            sl_ar_q;
  logic [NUM_SLICES-1:0][AXI_ID_W-1:0] sl_awid_q;
  axi_ax_t [NUM_SLICES-1:0]            sl_aw_q;
  axi_w_t [NUM_SLICES-1:0]             sl_w_q;
  logic                                io_r_wait_q;
  logic                                io_b_wait_q;
  logic [AXI_ID_W-1:0]                 io_rid_q;
  axi_r_t                              io_r_q;
  logic [AXI_ID_W-1:0]                 io_bid_q;
  logic [XRESP_W-1:0]                  io_bresp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sl_ar_wait_q <= '0;
      sl_aw_wait_q <= '0;
      sl_w_wait_q  <= '0;
      io_r_wait_q  <= 1'b0;
      io_b_wait_q  <= 1'b0;
    end else begin
      sl_ar_wait_q <= sl_arvalid & ~sl_arready;
      sl_aw_wait_q <= sl_awvalid & ~sl_awready;
      sl_w_wait_q  <= sl_wvalid & ~sl_wready;
      io_r_wait_q  <= io_rvalid && !io_rready;
      io_b_wait_q  <= io_bvalid && !io_bready;
    end
    sl_arid_q  <= sl_arid;
    sl_ar_q    <= sl_ar;
    sl_awid_q  <= sl_awid;
    sl_aw_q    <= sl_aw;
    sl_w_q     <= sl_w;
    io_rid_q   <= io_rid;
    io_r_q     <= io_r;
    io_bid_q   <= io_bid;
    io_bresp_q <= io_bresp;
  end

  // ---------------------------------------------------------------------------
  // BEATS INSIDE THE SPLIT
  // ---------------------------------------------------------------------------
  // Every item taken at one end is queued until it leaves the other end, where it must be the oldest one
  // queued, unchanged. Don't-care fields may be X on both ends, so the items are compared with ===.
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_ax_t             ax;
  } address_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    axi_r_t              r;
  } read_beat_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [XRESP_W-1:0]  resp;
  } write_resp_t;

`define EH_IO_SPLIT_FOLLOW(name, kind, in_fire, in_item, out_fire, out_item) \
  kind         name``_queue[$]; \
  kind         name``_head_q; \
  int unsigned name``_held_q; \
  logic        name``_kept; \
  assign name``_kept = !(out_fire) || (name``_held_q != 0 ? (out_item) === name``_head_q : \
                                       (in_fire) && (out_item) === (in_item)); \
  always @(posedge clk) begin \
    if (!rst_n) begin \
      name``_queue.delete(); \
    end else begin \
      if (in_fire) name``_queue.push_back(in_item); \
      if ((out_fire) && name``_queue.size() != 0) void'(name``_queue.pop_front()); \
    end \
    name``_held_q <= name``_queue.size(); \
    if (name``_queue.size() != 0) name``_head_q <= name``_queue[0]; \
  end

  `EH_IO_SPLIT_FOLLOW(aw, address_t, io_aw_fire, address_t'({io_awid, io_aw}), sl_aw_fire != '0,
                      address_t'({sl_awid[aw_from], sl_aw[aw_from]}))
  `EH_IO_SPLIT_FOLLOW(w, axi_w_t, io_w_fire, io_w, sl_w_fire != '0, sl_w[w_to])
  `EH_IO_SPLIT_FOLLOW(ar, address_t, io_ar_fire, address_t'({io_arid, io_ar}), sl_ar_fire != '0,
                      address_t'({sl_arid[ar_from], sl_ar[ar_from]}))
  `EH_IO_SPLIT_FOLLOW(r, read_beat_t, (sl_rvalid & sl_rready) != '0, read_beat_t'({sl_rid[r_from], sl_r[r_from]}),
                      io_r_fire, read_beat_t'({io_rid, io_r}))
  `EH_IO_SPLIT_FOLLOW(b, write_resp_t, sl_b_fire != '0, write_resp_t'({sl_bid[b_from], sl_bresp[b_from]}),
                      io_b_fire, write_resp_t'({io_bid, io_bresp}))

`undef EH_IO_SPLIT_FOLLOW

  // ---------------------------------------------------------------------------
  // W ORDER
  // ---------------------------------------------------------------------------
  // The slice and length of every AW taken at the port, in order, until its last W beat reaches a slice
  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [AXLEN_W-1:0] len;
  } burst_t;

  burst_t             w_order[$];
  logic [SLICE_W-1:0] w_slice_q;  // slice of the oldest burst still owed beats
  int unsigned        w_bursts_q;
  logic [AXLEN_W-1:0] w_beat_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_order.delete();
      w_beat_q <= '0;
    end else begin
      if (sl_w_fire != '0 && w_order.size() != 0 && w_beat_q == w_order[0].len) begin
        void'(w_order.pop_front());
        w_beat_q <= '0;
      end else if (sl_w_fire != '0) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
      if (io_aw_fire) w_order.push_back('{slice: slice_of(io_aw.addr), len: io_aw.len});
    end
    w_bursts_q <= w_order.size();
    if (w_order.size() != 0) w_slice_q <= w_order[0].slice;
  end

  // ---------------------------------------------------------------------------
  // RULES, ONE EXPRESSION EACH
  // ---------------------------------------------------------------------------
  logic no_x;
  logic ready_after_init;
  logic ready_in_reset;
  logic w_after_aw;
  logic r_whole;
  logic r_through;  // a slice hands over an R beat only as it leaves the port
  logic r_for_open_read;
  logic b_for_open_write;
  logic r_held;
  logic b_held;
  logic one_each;  // at most one slice-side handshake a channel and cycle
  logic w_to_burst;
  logic r_take_whole;

  logic [NUM_SLICES-1:0] ar_to_hash;
  logic [NUM_SLICES-1:0] aw_to_hash;
  logic [NUM_SLICES-1:0] ar_waits_other;  // no ID open at both slices
  logic [NUM_SLICES-1:0] aw_waits_other;
  logic [NUM_SLICES-1:0] sl_w_after_aw;
  logic [NUM_SLICES-1:0] sl_held;
  logic [NUM_SLICES-1:0] r_turns;
  logic [NUM_SLICES-1:0] b_turns;

  assign no_x = !$isunknown(
      {io_awready, io_wready, io_arready, io_bvalid, io_rvalid, sl_awvalid, sl_wvalid, sl_arvalid,
       sl_bready, sl_rready}
  );

  assign ready_after_init = init_done || !(io_awready || io_wready || io_arready);
  assign ready_in_reset = rst_n || in_reset_q !== 1'b1 || !(io_awready || io_wready || io_arready);

  assign w_after_aw = !io_wready || io_w_owed != '0;  // WREADY only while a taken AW owes beats
  assign r_whole = !io_rvalid || !r_open_q || io_rid == r_id_q;
  assign r_through = ((sl_rvalid & sl_rready) != '0) == io_r_fire;
  assign r_for_open_read = !io_rvalid || io_reads_open[io_rid] != '0;
  assign b_for_open_write = !io_bvalid || io_writes_open[io_bid] != '0;
  assign r_held = !io_r_wait_q || (io_rvalid && io_rid == io_rid_q && io_r == io_r_q);
  assign b_held = !io_b_wait_q || (io_bvalid && io_bid == io_bid_q && io_bresp == io_bresp_q);

  assign one_each = $onehot0(sl_aw_fire) && $onehot0(sl_w_fire) && $onehot0(sl_ar_fire) &&
                    $onehot0(sl_rvalid & sl_rready) && $onehot0(sl_b_fire);

  // a W beat goes to the slice of the oldest burst still owed beats
  assign w_to_burst = sl_w_fire == '0 || (w_bursts_q != 0 && w_to == w_slice_q);

  // no burst starts at one slice while a burst of the other slice is being taken
  always_comb begin
    r_take_whole = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sl_r_first[s] && (sl_r_open_q & ~(NUM_SLICES'(1) << s)) != '0) r_take_whole = 1'b0;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rule
    localparam int unsigned OTHER = NUM_SLICES - 1 - s;

    assign ar_to_hash[s] = !sl_arvalid[s] || slice_of(sl_ar[s].addr) == SLICE_W'(s);
    assign aw_to_hash[s] = !sl_awvalid[s] || slice_of(sl_aw[s].addr) == SLICE_W'(s);

    // a burst closing at the port in the same cycle counts as closed
    assign ar_waits_other[s] = !sl_ar_fire[s] || read_slice_q[sl_arid[s]] == SLICE_W'(s) ||
        reads_open[sl_arid[s]] == (OPEN_W + 2)'(read_closed[sl_arid[s]]);
    assign aw_waits_other[s] = !sl_aw_fire[s] || write_slice_q[sl_awid[s]] == SLICE_W'(s) ||
        writes_open[sl_awid[s]] == (OPEN_W + 2)'(write_closed[sl_awid[s]]);

    assign sl_w_after_aw[s] = !sl_w_fire[s] || sl_w_owed[s] != '0 || sl_aw_fire[s];

    assign r_turns[s] = !sl_r_first[OTHER] || !r_passed_q[s];
    assign b_turns[s] = !sl_b_fire[OTHER] || !b_passed_q[s];

    assign sl_held[s] = (!sl_ar_wait_q[s] || (sl_arvalid[s] && sl_arid[s] == sl_arid_q[s] &&
                                              sl_ar[s] == sl_ar_q[s])) &&
                        (!sl_aw_wait_q[s] || (sl_awvalid[s] && sl_awid[s] == sl_awid_q[s] &&
                                              sl_aw[s] == sl_aw_q[s])) &&
                        (!sl_w_wait_q[s] || (sl_wvalid[s] && sl_w[s] == sl_w_q[s]));
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) no_x)
  else failed("a_no_x");
  a_ready_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) ready_after_init)
  else failed("a_ready_after_init");
  a_ready_in_reset :
  assert property (@(posedge clk) ready_in_reset)
  else failed("a_ready_in_reset");
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) w_after_aw)
  else failed("a_w_after_aw");
  a_r_whole :
  assert property (@(posedge clk) disable iff (!rst_n) r_whole)
  else failed("a_r_whole");
  a_r_through :
  assert property (@(posedge clk) disable iff (!rst_n) r_through)
  else failed("a_r_through");
  a_r_for_open_read :
  assert property (@(posedge clk) disable iff (!rst_n) r_for_open_read)
  else failed("a_r_for_open_read");
  a_b_for_open_write :
  assert property (@(posedge clk) disable iff (!rst_n) b_for_open_write)
  else failed("a_b_for_open_write");
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) r_held)
  else failed("a_r_held");
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) b_held)
  else failed("a_b_held");
  a_ar_to_hash :
  assert property (@(posedge clk) disable iff (!rst_n) &ar_to_hash)
  else failed("a_ar_to_hash");
  a_aw_to_hash :
  assert property (@(posedge clk) disable iff (!rst_n) &aw_to_hash)
  else failed("a_aw_to_hash");
  a_ar_waits_other :
  assert property (@(posedge clk) disable iff (!rst_n) &ar_waits_other)
  else failed("a_ar_waits_other");
  a_aw_waits_other :
  assert property (@(posedge clk) disable iff (!rst_n) &aw_waits_other)
  else failed("a_aw_waits_other");
  a_sl_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) &sl_w_after_aw)
  else failed("a_sl_w_after_aw");
  a_sl_held :
  assert property (@(posedge clk) disable iff (!rst_n) &sl_held)
  else failed("a_sl_held");
  a_r_turns :
  assert property (@(posedge clk) disable iff (!rst_n) &r_turns)
  else failed("a_r_turns");
  a_b_turns :
  assert property (@(posedge clk) disable iff (!rst_n) &b_turns)
  else failed("a_b_turns");
  a_one_each :
  assert property (@(posedge clk) disable iff (!rst_n) one_each)
  else failed("a_one_each");
  a_aw_kept :
  assert property (@(posedge clk) disable iff (!rst_n) aw_kept)
  else failed("a_aw_kept");
  a_w_kept :
  assert property (@(posedge clk) disable iff (!rst_n) w_kept)
  else failed("a_w_kept");
  a_ar_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ar_kept)
  else failed("a_ar_kept");
  a_r_kept :
  assert property (@(posedge clk) disable iff (!rst_n) r_kept)
  else failed("a_r_kept");
  a_b_kept :
  assert property (@(posedge clk) disable iff (!rst_n) b_kept)
  else failed("a_b_kept");
  a_w_to_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_to_burst)
  else failed("a_w_to_burst");
  a_r_take_whole :
  assert property (@(posedge clk) disable iff (!rst_n) r_take_whole)
  else failed("a_r_take_whole");

  // ---------------------------------------------------------------------------
  // LONE BURSTS
  // ---------------------------------------------------------------------------
  // A burst taken while none of its direction is in the split goes to its slice in the same cycle, when
  // that slice is ready and its ID may open a burst there. The split keeps at most 7 bursts open per ID
  // and direction, and an AW also needs room in the W order queue of 4.
  localparam int unsigned SPLIT_OPEN_MAX = 7;
  localparam int unsigned W_ORDER_DEPTH = 4;

  logic [SLICE_W-1:0] io_ar_slice;
  logic [SLICE_W-1:0] io_aw_slice;
  logic               ar_lone;
  logic               aw_lone;

  assign io_ar_slice = slice_of(io_ar.addr);
  assign io_aw_slice = slice_of(io_aw.addr);

  assign ar_lone = !(io_ar_fire && ar_held_q == 0 && sl_arready[io_ar_slice] &&
                     reads_open[io_arid] < (OPEN_W + 2)'(SPLIT_OPEN_MAX) &&
                     (reads_open[io_arid] == '0 || read_slice_q[io_arid] == io_ar_slice)) ||
                   sl_ar_fire[io_ar_slice];
  assign aw_lone = !(io_aw_fire && aw_held_q == 0 && sl_awready[io_aw_slice] && w_bursts_q < W_ORDER_DEPTH &&
                     writes_open[io_awid] < (OPEN_W + 2)'(SPLIT_OPEN_MAX) &&
                     (writes_open[io_awid] == '0 || write_slice_q[io_awid] == io_aw_slice)) ||
                   sl_aw_fire[io_aw_slice];

  a_ar_lone :
  assert property (@(posedge clk) disable iff (!rst_n) ar_lone)
  else failed("a_ar_lone");
  a_aw_lone :
  assert property (@(posedge clk) disable iff (!rst_n) aw_lone)
  else failed("a_aw_lone");

  c_ar_lone :
  cover property (@(posedge clk) disable iff (!rst_n) io_ar_fire && ar_held_q == 0 && sl_ar_fire != '0);
  c_ar_lone_waits :
  cover property (@(posedge clk) disable iff (!rst_n) io_ar_fire && ar_held_q == 0 && sl_ar_fire == '0);

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  // A merge order is counted when a burst or B of one slice is taken while the other slice waits, and
  // the other slice's goes next. A burst taken at the port while the latest burst of its ID is for the
  // other slice and still open at the port must wait in the split until that burst closes.
  logic [SLICE_W-1:0] r_prev_q;  // slice of the last R burst begun
  logic               r_contest_q;  // the other slice waited as it began
  logic [SLICE_W-1:0] b_prev_q;
  logic               b_contest_q;
  logic [NUM_IDS-1:0][SLICE_W-1:0] io_read_slice_q;  // slice of the latest burst taken at the port
  logic [NUM_IDS-1:0][SLICE_W-1:0] io_write_slice_q;
  logic               aw_id_wait;
  logic               ar_id_wait;

  always_ff @(posedge clk) begin
    if (io_ar_fire) io_read_slice_q[io_arid] <= slice_of(io_ar.addr);
    if (io_aw_fire) io_write_slice_q[io_awid] <= slice_of(io_aw.addr);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_contest_q <= 1'b0;
      b_contest_q <= 1'b0;
    end else begin
      if (sl_r_first != '0) begin
        r_prev_q    <= r_from;
        r_contest_q <= sl_rvalid[NUM_SLICES-1-int'(r_from)];
      end
      if (sl_b_fire != '0) begin
        b_prev_q    <= b_from;
        b_contest_q <= sl_bvalid[NUM_SLICES-1-int'(b_from)];
      end
    end
  end

  assign aw_id_wait = io_aw_fire && io_writes_open[io_awid] > (OPEN_W + 2)'(write_closed[io_awid]) &&
                      io_write_slice_q[io_awid] != slice_of(io_aw.addr);
  assign ar_id_wait = io_ar_fire && io_reads_open[io_arid] > (OPEN_W + 2)'(read_closed[io_arid]) &&
                      io_read_slice_q[io_arid] != slice_of(io_ar.addr);

  c_r_merge_0_then_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  sl_r_first[1] && r_prev_q == SLICE_W'(0) && r_contest_q);
  c_r_merge_1_then_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  sl_r_first[0] && r_prev_q == SLICE_W'(1) && r_contest_q);
  c_b_merge_0_then_1 :
  cover property (@(posedge clk) disable iff (!rst_n) sl_b_fire[1] && b_prev_q == SLICE_W'(0) && b_contest_q);
  c_b_merge_1_then_0 :
  cover property (@(posedge clk) disable iff (!rst_n) sl_b_fire[0] && b_prev_q == SLICE_W'(1) && b_contest_q);
  c_aw_id_wait :
  cover property (@(posedge clk) disable iff (!rst_n) aw_id_wait);
  c_ar_id_wait :
  cover property (@(posedge clk) disable iff (!rst_n) ar_id_wait);

`ifdef FORMAL
  // the same rules as immediate assertions for a proof harness
  always_ff @(posedge clk) begin
    p_ready_in_reset : assert (ready_in_reset);
    if (rst_n) begin
      p_no_x : assert (no_x);
      p_ready_after_init : assert (ready_after_init);
      p_w_after_aw : assert (w_after_aw);
      p_r_whole : assert (r_whole);
      p_r_through : assert (r_through);
      p_r_for_open_read : assert (r_for_open_read);
      p_b_for_open_write : assert (b_for_open_write);
      p_r_held : assert (r_held);
      p_b_held : assert (b_held);
      p_ar_to_hash : assert (&ar_to_hash);
      p_aw_to_hash : assert (&aw_to_hash);
      p_ar_waits_other : assert (&ar_waits_other);
      p_aw_waits_other : assert (&aw_waits_other);
      p_sl_w_after_aw : assert (&sl_w_after_aw);
      p_sl_held : assert (&sl_held);
      p_r_turns : assert (&r_turns);
      p_b_turns : assert (&b_turns);
      p_ar_lone : assert (ar_lone);
      p_aw_lone : assert (aw_lone);
    end
  end
`endif

endmodule
