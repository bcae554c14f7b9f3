// Formal harness of the memory merge with two slices and a memory that answers only open IDs.
module eh_mem_merge_props
  import eh_pkg::*;
#(
    parameter bit INVARIANTS = 1'b1  // invariants that make the induction close
) (
    input logic                                  clk,
    input logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_awid,
    input axi_ax_t [NUM_SLICES-1:0]               sl_aw,
    input logic    [NUM_SLICES-1:0]               sl_awvalid,
    input axi_w_t  [NUM_SLICES-1:0]               sl_w,
    input logic    [NUM_SLICES-1:0]               sl_wuser,
    input logic    [NUM_SLICES-1:0]               sl_wvalid,
    input logic    [NUM_SLICES-1:0]               sl_bready,
    input logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_arid,
    input axi_ax_t [NUM_SLICES-1:0]               sl_ar,
    input logic    [NUM_SLICES-1:0]               sl_arvalid,
    input logic    [NUM_SLICES-1:0]               sl_rready,
    input logic                                   mem_awready,
    input logic                                   mem_wready,
    input logic    [TOP_MEM_ID_W-1:0]             mem_bid,
    input logic    [     XRESP_W-1:0]             mem_bresp,
    input logic                                   mem_bvalid,
    input logic                                   mem_arready,
    input logic    [TOP_MEM_ID_W-1:0]             mem_rid,
    input axi_r_t                                 mem_r,
    input logic                                   mem_ruser,
    input logic                                   mem_rvalid
);

  localparam int unsigned ORDER_DEPTH = 8;  // writes the harness follows ahead of their W bursts
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam int unsigned NUM_MEM_IDS = 1 << TOP_MEM_ID_W;

  // ---------------------------------------------------------------------------
  // RESET
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic rst_n;
  logic past_valid_q;  // out of reset for more than one cycle

  always_ff @(posedge clk) begin
    init_q       <= 1'b0;
    past_valid_q <= rst_n;
  end

  assign rst_n = !init_q;

  // ---------------------------------------------------------------------------
  // DEVICE
  // ---------------------------------------------------------------------------
  logic    [NUM_SLICES-1:0]                 sl_awready;
  logic    [NUM_SLICES-1:0]                 sl_wready;
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0]   sl_bid;
  logic    [NUM_SLICES-1:0][ XRESP_W-1:0]   sl_bresp;
  logic    [NUM_SLICES-1:0]                 sl_bvalid;
  logic    [NUM_SLICES-1:0]                 sl_arready;
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0]   sl_rid;
  axi_r_t  [NUM_SLICES-1:0]                 sl_r;
  logic    [NUM_SLICES-1:0]                 sl_ruser;
  logic    [NUM_SLICES-1:0]                 sl_rvalid;
  logic    [TOP_MEM_ID_W-1:0]               mem_awid;
  axi_ax_t                                  mem_aw;
  logic                                     mem_awvalid;
  axi_w_t                                   mem_w;
  logic                                     mem_wuser;
  logic                                     mem_wvalid;
  logic                                     mem_bready;
  logic    [TOP_MEM_ID_W-1:0]               mem_arid;
  axi_ax_t                                  mem_ar;
  logic                                     mem_arvalid;
  logic                                     mem_rready;

  eh_mem_merge u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .sl_awid    (sl_awid),
      .sl_aw      (sl_aw),
      .sl_awvalid (sl_awvalid),
      .sl_awready (sl_awready),
      .sl_w       (sl_w),
      .sl_wuser   (sl_wuser),
      .sl_wvalid  (sl_wvalid),
      .sl_wready  (sl_wready),
      .sl_bid     (sl_bid),
      .sl_bresp   (sl_bresp),
      .sl_bvalid  (sl_bvalid),
      .sl_bready  (sl_bready),
      .sl_arid    (sl_arid),
      .sl_ar      (sl_ar),
      .sl_arvalid (sl_arvalid),
      .sl_arready (sl_arready),
      .sl_rid     (sl_rid),
      .sl_r       (sl_r),
      .sl_ruser   (sl_ruser),
      .sl_rvalid  (sl_rvalid),
      .sl_rready  (sl_rready),
      .mem_awid   (mem_awid),
      .mem_aw     (mem_aw),
      .mem_awvalid(mem_awvalid),
      .mem_awready(mem_awready),
      .mem_w      (mem_w),
      .mem_wuser  (mem_wuser),
      .mem_wvalid (mem_wvalid),
      .mem_wready (mem_wready),
      .mem_bid    (mem_bid),
      .mem_bresp  (mem_bresp),
      .mem_bvalid (mem_bvalid),
      .mem_bready (mem_bready),
      .mem_arid   (mem_arid),
      .mem_ar     (mem_ar),
      .mem_arvalid(mem_arvalid),
      .mem_arready(mem_arready),
      .mem_rid    (mem_rid),
      .mem_r      (mem_r),
      .mem_ruser  (mem_ruser),
      .mem_rvalid (mem_rvalid),
      .mem_rready (mem_rready)
  );

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic                  mem_ar_fire;
  logic                  mem_aw_fire;
  logic                  mem_w_fire;
  logic                  mem_r_fire;
  logic                  mem_b_fire;
  logic [   SLICE_W-1:0] ar_slice;
  logic [   SLICE_W-1:0] aw_slice;
  logic [   SLICE_W-1:0] r_slice;
  logic [   SLICE_W-1:0] b_slice;
  logic [NUM_SLICES-1:0] sl_ar_fire;
  logic [NUM_SLICES-1:0] sl_aw_fire;
  logic [NUM_SLICES-1:0] sl_w_fire;
  logic [NUM_SLICES-1:0] sl_r_fire;
  logic [NUM_SLICES-1:0] sl_b_fire;

  assign mem_ar_fire = mem_arvalid && mem_arready;
  assign mem_aw_fire = mem_awvalid && mem_awready;
  assign mem_w_fire  = mem_wvalid && mem_wready;
  assign mem_r_fire  = mem_rvalid && mem_rready;
  assign mem_b_fire  = mem_bvalid && mem_bready;
  assign ar_slice    = mem_arid[TOP_MEM_ID_W-1-:SLICE_W];
  assign aw_slice    = mem_awid[TOP_MEM_ID_W-1-:SLICE_W];
  assign r_slice     = mem_rid[TOP_MEM_ID_W-1-:SLICE_W];
  assign b_slice     = mem_bid[TOP_MEM_ID_W-1-:SLICE_W];
  assign sl_ar_fire  = sl_arvalid & sl_arready;
  assign sl_aw_fire  = sl_awvalid & sl_awready;
  assign sl_w_fire   = sl_wvalid & sl_wready;
  assign sl_r_fire   = sl_rvalid & sl_rready;
  assign sl_b_fire   = sl_bvalid & sl_bready;

  // ---------------------------------------------------------------------------
  // OPEN READS AND WRITES
  // ---------------------------------------------------------------------------
  // Each slice's tracker has at most one read and one write open, seen from the slice. The memory
  // answers only IDs it has taken and not yet closed.
  logic [NUM_SLICES-1:0][NUM_TRK-1:0] read_open_q;
  logic [NUM_SLICES-1:0][NUM_TRK-1:0] write_open_q;
  logic [NUM_MEM_IDS-1:0]             mem_read_open_q;
  logic [NUM_MEM_IDS-1:0]             mem_write_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_open_q      <= '0;
      write_open_q     <= '0;
      mem_read_open_q  <= '0;
      mem_write_open_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sl_ar_fire[s]) read_open_q[s][sl_arid[s]] <= 1'b1;
        if (sl_r_fire[s] && sl_r[s].last) read_open_q[s][sl_rid[s]] <= 1'b0;
        if (sl_aw_fire[s]) write_open_q[s][sl_awid[s]] <= 1'b1;
        if (sl_b_fire[s]) write_open_q[s][sl_bid[s]] <= 1'b0;
      end
      if (mem_ar_fire) mem_read_open_q[mem_arid] <= 1'b1;
      if (mem_r_fire && mem_r.last) mem_read_open_q[mem_rid] <= 1'b0;
      if (mem_aw_fire) mem_write_open_q[mem_awid] <= 1'b1;
      if (mem_b_fire) mem_write_open_q[mem_bid] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // WAITING HANDSHAKES
  // ---------------------------------------------------------------------------
  logic    [NUM_SLICES-1:0]               sl_ar_wait_q;
  logic    [NUM_SLICES-1:0]               sl_aw_wait_q;
  logic    [NUM_SLICES-1:0]               sl_w_wait_q;
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_arid_q;
  axi_ax_t [NUM_SLICES-1:0]               sl_ar_q;
  logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_awid_q;
  axi_ax_t [NUM_SLICES-1:0]               sl_aw_q;
  axi_w_t  [NUM_SLICES-1:0]               sl_w_q;
  logic    [NUM_SLICES-1:0]               sl_wuser_q;
  logic                                   ar_wait_q;
  logic                                   aw_wait_q;
  logic                                   w_wait_q;
  logic    [TOP_MEM_ID_W-1:0]             arid_q;
  axi_ax_t                                ar_q;
  logic    [TOP_MEM_ID_W-1:0]             awid_q;
  axi_ax_t                                aw_q;
  axi_w_t                                 w_q;
  logic                                   wuser_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sl_ar_wait_q <= '0;
      sl_aw_wait_q <= '0;
      sl_w_wait_q  <= '0;
      ar_wait_q    <= 1'b0;
      aw_wait_q    <= 1'b0;
      w_wait_q     <= 1'b0;
    end else begin
      sl_ar_wait_q <= sl_arvalid & ~sl_arready;
      sl_aw_wait_q <= sl_awvalid & ~sl_awready;
      sl_w_wait_q  <= sl_wvalid & ~sl_wready;
      ar_wait_q    <= mem_arvalid && !mem_arready;
      aw_wait_q    <= mem_awvalid && !mem_awready;
      w_wait_q     <= mem_wvalid && !mem_wready;
    end
    sl_arid_q  <= sl_arid;
    sl_ar_q    <= sl_ar;
    sl_awid_q  <= sl_awid;
    sl_aw_q    <= sl_aw;
    sl_w_q     <= sl_w;
    sl_wuser_q <= sl_wuser;
    arid_q     <= mem_arid;
    ar_q       <= mem_ar;
    awid_q     <= mem_awid;
    aw_q       <= mem_aw;
    w_q        <= mem_w;
    wuser_q    <= mem_wuser;
  end

  // ---------------------------------------------------------------------------
  // SLICES AND MEMORY
  // ---------------------------------------------------------------------------
  // A slice keeps a shown request until it is taken and takes R and B from the second cycle out of reset.
  logic [NUM_SLICES-1:0] slice_legal;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign slice_legal[s] =
        (!sl_ar_wait_q[s] || (sl_arvalid[s] && sl_arid[s] == sl_arid_q[s] && sl_ar[s] == sl_ar_q[s])) &&
        (!sl_aw_wait_q[s] || (sl_awvalid[s] && sl_awid[s] == sl_awid_q[s] && sl_aw[s] == sl_aw_q[s])) &&
        (!sl_w_wait_q[s] || (sl_wvalid[s] && sl_w[s] == sl_w_q[s] && sl_wuser[s] == sl_wuser_q[s])) &&
        (!sl_arvalid[s] || !read_open_q[s][sl_arid[s]]) &&
        (!sl_awvalid[s] || !write_open_q[s][sl_awid[s]]) &&
        (!past_valid_q || (sl_rready[s] && sl_bready[s]));
  end

  always_comb begin
    if (rst_n) begin
      assume (slice_legal == '1);
      assume (!mem_rvalid || mem_read_open_q[mem_rid]);
      assume (!mem_bvalid || mem_write_open_q[mem_bid]);
    end
  end

  // ---------------------------------------------------------------------------
  // W ORDER
  // ---------------------------------------------------------------------------
  // The slice of every AW in the order it is shown at the memory. A shown AW stays until taken, so this
  // is also the handshake order, and a W burst may start while its AW waits.
  logic [ORDER_DEPTH-1:0][SLICE_W-1:0] order_q;
  logic [ORDER_COUNT_W-1:0]            order_count_q;
  logic                                aw_shown;
  logic                                order_pop;
  logic [SLICE_W-1:0]                  w_slice;

  assign aw_shown  = mem_awvalid && !aw_wait_q;
  assign order_pop = mem_w_fire && mem_w.last && order_count_q != '0;
  assign w_slice   = order_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      for (int i = 0; i < ORDER_DEPTH; i++) begin
        if (order_pop) order_q[i] <= (i == ORDER_DEPTH - 1) ? '0 : order_q[i+1];
      end
      if (aw_shown) order_q[int'(order_count_q)-int'(order_pop)] <= aw_slice;
      order_count_q <= order_count_q + ORDER_COUNT_W'(aw_shown) - ORDER_COUNT_W'(order_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // TURNS
  // ---------------------------------------------------------------------------
  // A slice is passed over when the other slice is taken while it waits.
  logic [NUM_SLICES-1:0] ar_passed_q;
  logic [NUM_SLICES-1:0] aw_passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_passed_q <= '0;
      aw_passed_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (sl_ar_fire[s]) ar_passed_q[s] <= 1'b0;
        else if (mem_ar_fire && sl_arvalid[s]) ar_passed_q[s] <= 1'b1;
        if (sl_aw_fire[s]) aw_passed_q[s] <= 1'b0;
        else if (mem_aw_fire && sl_awvalid[s]) aw_passed_q[s] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic                  ar_routed;
  logic                  aw_routed;
  logic                  w_routed;
  logic                  r_routed;
  logic                  b_routed;
  logic                  ar_fields;
  logic                  aw_fields;
  logic                  w_fields;
  logic [NUM_SLICES-1:0] r_fields;
  logic [NUM_SLICES-1:0] b_fields;
  logic [NUM_SLICES-1:0] r_to_issuer;
  logic [NUM_SLICES-1:0] b_to_issuer;
  logic                  ar_held;
  logic                  aw_held;
  logic                  w_held;
  logic                  ready_high;
  logic                  ar_turns;
  logic                  aw_turns;

  // every handshake on one side is exactly one on the other, at the slice of the top ID bit
  assign ar_routed = sl_ar_fire == (mem_ar_fire ? NUM_SLICES'(1) << ar_slice : '0);
  assign aw_routed = sl_aw_fire == (mem_aw_fire ? NUM_SLICES'(1) << aw_slice : '0);
  assign r_routed  = sl_r_fire == (mem_r_fire ? NUM_SLICES'(1) << r_slice : '0);
  assign b_routed  = sl_b_fire == (mem_b_fire ? NUM_SLICES'(1) << b_slice : '0);

  // a W beat comes from the slice of the oldest AW whose burst is not complete
  assign w_routed = mem_w_fire ? (order_count_q != '0 && sl_w_fire == NUM_SLICES'(1) << w_slice)
                               : (sl_w_fire == '0);

  assign ar_fields = !mem_arvalid || (sl_arvalid[ar_slice] && sl_arid[ar_slice] == mem_arid[MEM_ID_W-1:0] &&
                                      sl_ar[ar_slice] == mem_ar);
  assign aw_fields = !mem_awvalid || (sl_awvalid[aw_slice] && sl_awid[aw_slice] == mem_awid[MEM_ID_W-1:0] &&
                                      sl_aw[aw_slice] == mem_aw);
  assign w_fields = !mem_w_fire || (sl_w[w_slice] == mem_w && sl_wuser[w_slice] == mem_wuser);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_return
    assign r_fields[s] = !sl_rvalid[s] ||
                         (sl_rid[s] == mem_rid[MEM_ID_W-1:0] && sl_r[s] == mem_r && sl_ruser[s] == mem_ruser);
    assign b_fields[s] = !sl_bvalid[s] || (sl_bid[s] == mem_bid[MEM_ID_W-1:0] && sl_bresp[s] == mem_bresp);
    assign r_to_issuer[s] = !sl_rvalid[s] || read_open_q[s][sl_rid[s]];
    assign b_to_issuer[s] = !sl_bvalid[s] || write_open_q[s][sl_bid[s]];
  end

  assign ar_held = !ar_wait_q || (mem_arvalid && mem_arid == arid_q && mem_ar == ar_q);
  assign aw_held = !aw_wait_q || (mem_awvalid && mem_awid == awid_q && mem_aw == aw_q);
  assign w_held = !w_wait_q || (mem_wvalid && mem_w == w_q && mem_wuser == wuser_q);
  assign ready_high = !past_valid_q || (mem_rready && mem_bready);
  assign ar_turns = !mem_ar_fire || !ar_passed_q[NUM_SLICES-1-ar_slice];
  assign aw_turns = !mem_aw_fire || !aw_passed_q[NUM_SLICES-1-aw_slice];

  always_comb begin
    if (rst_n) begin
      p_ar_routed : assert (ar_routed);
      p_aw_routed : assert (aw_routed);
      p_w_routed : assert (w_routed);
      p_r_routed : assert (r_routed);
      p_b_routed : assert (b_routed);
      p_ar_fields : assert (ar_fields);
      p_aw_fields : assert (aw_fields);
      p_w_fields : assert (w_fields);
      p_r_fields : assert (r_fields == '1);
      p_b_fields : assert (b_fields == '1);
      p_r_to_issuer : assert (r_to_issuer == '1);
      p_b_to_issuer : assert (b_to_issuer == '1);
      p_ar_held : assert (ar_held);
      p_aw_held : assert (aw_held);
      p_w_held : assert (w_held);
      p_ready_high : assert (ready_high);
      p_ar_turns : assert (ar_turns);
      p_aw_turns : assert (aw_turns);
      p_order_fits : assert (!aw_shown || order_count_q != ORDER_COUNT_W'(ORDER_DEPTH) || order_pop);
    end
  end

  // reachable traffic, so that the assumptions leave something to prove
  always_comb begin
    if (rst_n) begin
      c_w_behind : cover (mem_w_fire && mem_w.last && w_slice == 1'b1 && order_count_q > 2);
      c_ar_both : cover (mem_ar_fire && sl_arvalid == '1 && ar_slice == 1'b1);
      c_aw_passed : cover (mem_aw_fire && aw_passed_q[aw_slice]);
      c_r_last : cover (sl_r_fire[1] && sl_r[1].last && read_open_q[0] != '0);
      c_b_both : cover (sl_b_fire[0] && write_open_q[1] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  // The harness's AW order matches the merge's queue, its waits match the merge's held grants, and
  // every ID open at the memory is open at its slice.
  localparam int unsigned PTR_W = $clog2(ORDER_DEPTH);

  logic [NUM_SLICES-1:0][NUM_TRK-1:0] mem_read_by;
  logic [NUM_SLICES-1:0][NUM_TRK-1:0] mem_write_by;
  logic [ORDER_DEPTH-1:0]             order_same;
  logic [PTR_W-1:0]                   read_ptr;

  logic [NUM_SLICES-1:0] ar_favored;  // the slice the arbiter grants when both ask
  logic [NUM_SLICES-1:0] aw_favored;

  assign read_ptr = u_dut.u_w_order.rd_ptr;
  assign ar_favored = (u_dut.u_ar_arb.after_last == 2'b10) ? 2'b10 : 2'b01;
  assign aw_favored = (u_dut.u_aw_arb.after_last == 2'b10) ? 2'b10 : 2'b01;

  for (genvar i = 0; i < ORDER_DEPTH; i++) begin : g_order
    assign order_same[i] = i >= int'(order_count_q) ||
                           u_dut.u_w_order.mem[PTR_W'(read_ptr+PTR_W'(i))] == order_q[i];
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_by
    assign mem_read_by[s]  = mem_read_open_q[s*NUM_TRK+:NUM_TRK];
    assign mem_write_by[s] = mem_write_open_q[s*NUM_TRK+:NUM_TRK];
  end

  always_comb begin
    if (rst_n && INVARIANTS) begin
      i_order_count : assert (u_dut.u_w_order.count == order_count_q && order_count_q <= ORDER_DEPTH);
      i_order_ptr : assert (u_dut.u_w_order.wr_ptr == PTR_W'(read_ptr + PTR_W'(order_count_q)));
      i_order_same : assert (order_same == '1);
      i_ar_grant : assert (u_dut.ar_held_q == (ar_wait_q ? NUM_SLICES'(1) << arid_q[TOP_MEM_ID_W-1] : '0));
      i_aw_grant : assert (u_dut.aw_held_q == (aw_wait_q ? NUM_SLICES'(1) << awid_q[TOP_MEM_ID_W-1] : '0));
      i_ar_wait : assert (!ar_wait_q || (sl_ar_wait_q[arid_q[TOP_MEM_ID_W-1]] &&
                                         sl_arid_q[arid_q[TOP_MEM_ID_W-1]] == arid_q[MEM_ID_W-1:0] &&
                                         sl_ar_q[arid_q[TOP_MEM_ID_W-1]] == ar_q));
      i_aw_wait : assert (!aw_wait_q || (sl_aw_wait_q[awid_q[TOP_MEM_ID_W-1]] &&
                                         sl_awid_q[awid_q[TOP_MEM_ID_W-1]] == awid_q[MEM_ID_W-1:0] &&
                                         sl_aw_q[awid_q[TOP_MEM_ID_W-1]] == aw_q));
      i_w_wait : assert (!w_wait_q || (order_count_q != '0 && sl_w_wait_q[w_slice] && sl_w_q[w_slice] == w_q &&
                                       sl_wuser_q[w_slice] == wuser_q));
      i_read_open : assert ((mem_read_by & ~read_open_q) == '0);
      i_write_open : assert ((mem_write_by & ~write_open_q) == '0);
      i_ar_passed : assert ((ar_passed_q & ~(ar_favored & sl_ar_wait_q)) == '0 &&
                            (!ar_wait_q || (ar_passed_q & ~(NUM_SLICES'(1) << arid_q[TOP_MEM_ID_W-1])) == '0));
      i_aw_passed : assert ((aw_passed_q & ~(aw_favored & sl_aw_wait_q)) == '0 &&
                            (!aw_wait_q || (aw_passed_q & ~(NUM_SLICES'(1) << awid_q[TOP_MEM_ID_W-1])) == '0));
    end
  end

endmodule
