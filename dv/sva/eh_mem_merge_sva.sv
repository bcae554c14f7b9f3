// ID, routing, turn and handshake checks on the memory merge.
module eh_mem_merge_sva
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_awid,
    input axi_ax_t [NUM_SLICES-1:0]               sl_aw,
    input logic    [NUM_SLICES-1:0]               sl_awvalid,
    input logic    [NUM_SLICES-1:0]               sl_awready,
    input axi_w_t  [NUM_SLICES-1:0]               sl_w,
    input logic    [NUM_SLICES-1:0]               sl_wuser,
    input logic    [NUM_SLICES-1:0]               sl_wvalid,
    input logic    [NUM_SLICES-1:0]               sl_wready,
    input logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_bid,
    input logic    [NUM_SLICES-1:0][ XRESP_W-1:0] sl_bresp,
    input logic    [NUM_SLICES-1:0]               sl_bvalid,
    input logic    [NUM_SLICES-1:0]               sl_bready,
    input logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_arid,
    input axi_ax_t [NUM_SLICES-1:0]               sl_ar,
    input logic    [NUM_SLICES-1:0]               sl_arvalid,
    input logic    [NUM_SLICES-1:0]               sl_arready,
    input logic    [NUM_SLICES-1:0][MEM_ID_W-1:0] sl_rid,
    input axi_r_t  [NUM_SLICES-1:0]               sl_r,
    input logic    [NUM_SLICES-1:0]               sl_ruser,
    input logic    [NUM_SLICES-1:0]               sl_rvalid,
    input logic    [NUM_SLICES-1:0]               sl_rready,

    input logic    [TOP_MEM_ID_W-1:0] mem_awid,
    input axi_ax_t                    mem_aw,
    input logic                       mem_awvalid,
    input logic                       mem_awready,
    input axi_w_t                     mem_w,
    input logic                       mem_wuser,
    input logic                       mem_wvalid,
    input logic                       mem_wready,
    input logic    [TOP_MEM_ID_W-1:0] mem_bid,
    input logic    [     XRESP_W-1:0] mem_bresp,
    input logic                       mem_bvalid,
    input logic                       mem_bready,
    input logic    [TOP_MEM_ID_W-1:0] mem_arid,
    input axi_ax_t                    mem_ar,
    input logic                       mem_arvalid,
    input logic                       mem_arready,
    input logic    [TOP_MEM_ID_W-1:0] mem_rid,
    input axi_r_t                     mem_r,
    input logic                       mem_ruser,
    input logic                       mem_rvalid,
    input logic                       mem_rready
);

  localparam int unsigned FLIGHT_W = 4;

  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  // ---------------------------------------------------------------------------
  logic                    mem_aw_fire;
  logic                    mem_w_fire;
  logic                    mem_b_fire;
  logic                    mem_ar_fire;
  logic                    mem_r_fire;
  logic [   SLICE_W-1:0]   ar_slice;
  logic [   SLICE_W-1:0]   aw_slice;
  logic [   SLICE_W-1:0]   r_slice;
  logic [   SLICE_W-1:0]   b_slice;
  logic [  MEM_ID_W-1:0]   ar_trk;
  logic [  MEM_ID_W-1:0]   aw_trk;
  logic [NUM_SLICES-1:0]   sl_aw_fire;
  logic [NUM_SLICES-1:0]   sl_ar_fire;
  logic [NUM_SLICES-1:0]   sl_w_fire;
  logic [NUM_SLICES-1:0]   sl_r_fire;
  logic [NUM_SLICES-1:0]   sl_r_last;
  logic [NUM_SLICES-1:0]   sl_b_fire;
  logic [NUM_SLICES-1:0]   mem_aw_to;  // memory AW handshake of each slice
  logic [NUM_SLICES-1:0]   mem_ar_to;

  assign mem_aw_fire = mem_awvalid && mem_awready;
  assign mem_w_fire  = mem_wvalid && mem_wready;
  assign mem_b_fire  = mem_bvalid && mem_bready;
  assign mem_ar_fire = mem_arvalid && mem_arready;
  assign mem_r_fire  = mem_rvalid && mem_rready;
  assign ar_slice    = mem_arid[TOP_MEM_ID_W-1-:SLICE_W];
  assign aw_slice    = mem_awid[TOP_MEM_ID_W-1-:SLICE_W];
  assign r_slice     = mem_rid[TOP_MEM_ID_W-1-:SLICE_W];
  assign b_slice     = mem_bid[TOP_MEM_ID_W-1-:SLICE_W];
  assign ar_trk      = mem_arid[MEM_ID_W-1:0];
  assign aw_trk      = mem_awid[MEM_ID_W-1:0];
  assign sl_aw_fire  = sl_awvalid & sl_awready;
  assign sl_ar_fire  = sl_arvalid & sl_arready;
  assign sl_w_fire   = sl_wvalid & sl_wready;
  assign sl_r_fire   = sl_rvalid & sl_rready;
  assign sl_b_fire   = sl_bvalid & sl_bready;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_fire
    assign sl_r_last[s] = sl_rvalid[s] && sl_rready[s] && sl_r[s].last;
    assign mem_aw_to[s] = mem_aw_fire && aw_slice == SLICE_W'(s);
    assign mem_ar_to[s] = mem_ar_fire && ar_slice == SLICE_W'(s);
  end

  logic out_of_reset_q;  // RREADY and BREADY may be low in the first cycle out of reset

  always_ff @(posedge clk) out_of_reset_q <= rst_n;

  // ---------------------------------------------------------------------------
  // OPEN TRACKERS OF EACH SLICE
  // ---------------------------------------------------------------------------
  logic [NUM_SLICES-1:0][NUM_TRK-1:0]  read_open;  // AR at the memory, RLAST not yet at the slice
  logic [NUM_SLICES-1:0][NUM_TRK-1:0]  write_open;  // AW at the memory, B not yet at the slice
  logic [NUM_SLICES-1:0][FLIGHT_W-1:0] aw_flight;  // AW taken from the slice, not yet at the memory

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_open
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_open[s]  <= '0;
        write_open[s] <= '0;
        aw_flight[s]  <= '0;
      end else begin
        for (int t = 0; t < NUM_TRK; t++) begin
          if (mem_ar_to[s] && ar_trk == MEM_ID_W'(t)) read_open[s][t] <= 1'b1;
          else if (sl_r_last[s] && sl_rid[s] == MEM_ID_W'(t)) read_open[s][t] <= 1'b0;
          if (mem_aw_to[s] && aw_trk == MEM_ID_W'(t)) write_open[s][t] <= 1'b1;
          else if (sl_b_fire[s] && sl_bid[s] == MEM_ID_W'(t)) write_open[s][t] <= 1'b0;
        end
        aw_flight[s] <= aw_flight[s] + FLIGHT_W'(sl_aw_fire[s]) - FLIGHT_W'(mem_aw_to[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TURNS AND HELD REQUESTS
  // ---------------------------------------------------------------------------
  // A slice is passed over when the other one gets a handshake while it waits. Passed over twice in a
  // row breaks the turns.
  logic [NUM_SLICES-1:0] ar_passed_q;
  logic [NUM_SLICES-1:0] aw_passed_q;
  logic                  ar_wait_q;
  logic                  aw_wait_q;
  logic                  w_wait_q;
  logic [TOP_MEM_ID_W-1:0] arid_q;
  axi_ax_t               ar_q;
  logic [TOP_MEM_ID_W-1:0] awid_q;
  axi_ax_t               aw_q;
  axi_w_t                w_q;
  logic                  wuser_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_passed_q <= '0;
      aw_passed_q <= '0;
      ar_wait_q   <= 1'b0;
      aw_wait_q   <= 1'b0;
      w_wait_q    <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (mem_ar_to[s]) ar_passed_q[s] <= 1'b0;
        else if (mem_ar_fire && sl_arvalid[s]) ar_passed_q[s] <= 1'b1;
        if (mem_aw_to[s]) aw_passed_q[s] <= 1'b0;
        else if (mem_aw_fire && sl_awvalid[s] && aw_flight[s] == '0) aw_passed_q[s] <= 1'b1;
      end
      ar_wait_q <= mem_arvalid && !mem_arready;
      aw_wait_q <= mem_awvalid && !mem_awready;
      w_wait_q  <= mem_wvalid && !mem_wready;
    end
    arid_q  <= mem_arid;
    ar_q    <= mem_ar;
    awid_q  <= mem_awid;
    aw_q    <= mem_aw;
    w_q     <= mem_w;
    wuser_q <= mem_wuser;
  end

  // ---------------------------------------------------------------------------
  // W ORDER
  // ---------------------------------------------------------------------------
  // The slice of every AW in the order it is shown at the memory. A shown AW is held until taken, so this
  // is also the handshake order, and a W burst may start while its AW waits.
  logic [SLICE_W-1:0] w_order[$];
  logic [SLICE_W-1:0] w_slice_q;  // slice of the oldest write whose W burst is not complete
  int unsigned        w_bursts_q;
  logic               aw_shown;

  assign aw_shown = mem_awvalid && !aw_wait_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_order.delete();
    end else begin
      if (mem_w_fire && mem_w.last && w_order.size() != 0) void'(w_order.pop_front());
      if (aw_shown) w_order.push_back(aw_slice);
    end
    w_bursts_q <= w_order.size();
    if (w_order.size() != 0) w_slice_q <= w_order[0];
  end

  // ---------------------------------------------------------------------------
  // RULES, ONE EXPRESSION EACH
  // ---------------------------------------------------------------------------
  logic no_x;
  logic ready_high;
  logic ar_same_cycle;  // ARVALID passes straight through
  logic ar_from_slice;  // the memory AR is the chosen slice's AR, its ID under the slice index
  logic ar_handshake;  // the chosen slice sees the memory's ARREADY, the other none
  logic ar_turns;
  logic aw_from_slice;
  logic aw_turns;
  logic ar_held;
  logic aw_held;
  logic w_held;
  logic aw_routed;  // one handshake at the slice of the top ID bit for each at the memory
  logic aw_fields;
  logic w_routed;
  logic w_fields;
  logic r_routed;
  logic b_routed;

  logic [NUM_SLICES-1:0] r_for_open_read;
  logic [NUM_SLICES-1:0] b_for_open_write;
  logic [NUM_SLICES-1:0] r_fields;
  logic [NUM_SLICES-1:0] b_fields;

  assign no_x = !$isunknown(
      {mem_awvalid, mem_wvalid, mem_arvalid, mem_rready, mem_bready, sl_awready, sl_wready, sl_arready,
       sl_bvalid, sl_rvalid}
  );

  assign ready_high = out_of_reset_q !== 1'b1 || (mem_rready && mem_bready);

  assign ar_same_cycle = mem_arvalid == (sl_arvalid != '0);
  assign ar_from_slice = !mem_arvalid ||
      (sl_arvalid[ar_slice] && sl_arid[ar_slice] == ar_trk && sl_ar[ar_slice] == mem_ar);
  assign ar_handshake = sl_ar_fire == (NUM_SLICES'(mem_ar_fire) << ar_slice);
  assign ar_turns = !mem_ar_fire || !ar_passed_q[NUM_SLICES-1-ar_slice];

  // a write of a slice reaches the memory after its AW was taken from that slice, or while it is offered
  assign aw_from_slice = !mem_awvalid || aw_flight[aw_slice] != '0 || sl_awvalid[aw_slice];
  assign aw_turns = !mem_aw_fire || !aw_passed_q[NUM_SLICES-1-aw_slice];

  assign aw_routed = sl_aw_fire == (mem_aw_fire ? NUM_SLICES'(1) << aw_slice : '0);
  assign aw_fields = !mem_awvalid ||
      (sl_awvalid[aw_slice] && sl_awid[aw_slice] == aw_trk && sl_aw[aw_slice] == mem_aw);
  assign w_routed = mem_w_fire ? w_bursts_q != 0 && sl_w_fire == NUM_SLICES'(1) << w_slice_q : sl_w_fire == '0;
  assign w_fields = !mem_w_fire || (sl_w[w_slice_q] === mem_w && sl_wuser[w_slice_q] === mem_wuser);
  assign r_routed = sl_r_fire == (mem_r_fire ? NUM_SLICES'(1) << r_slice : '0);
  assign b_routed = sl_b_fire == (mem_b_fire ? NUM_SLICES'(1) << b_slice : '0);

  assign ar_held = !ar_wait_q || (mem_arvalid && mem_arid == arid_q && mem_ar == ar_q);
  assign aw_held = !aw_wait_q || (mem_awvalid && mem_awid == awid_q && mem_aw == aw_q);
  assign w_held = !w_wait_q || (mem_wvalid && mem_w == w_q && mem_wuser == wuser_q);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rule
    assign r_for_open_read[s] = !sl_rvalid[s] || read_open[s][sl_rid[s]];
    assign b_for_open_write[s] = !sl_bvalid[s] || write_open[s][sl_bid[s]];
    assign r_fields[s] = !sl_rvalid[s] ||
        (sl_rid[s] == mem_rid[MEM_ID_W-1:0] && sl_r[s] === mem_r && sl_ruser[s] === mem_ruser);
    assign b_fields[s] = !sl_bvalid[s] || (sl_bid[s] == mem_bid[MEM_ID_W-1:0] && sl_bresp[s] == mem_bresp);
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) no_x)
  else failed("a_no_x");
  a_ready_high :
  assert property (@(posedge clk) disable iff (!rst_n) ready_high)
  else failed("a_ready_high");
  a_ar_same_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ar_same_cycle)
  else failed("a_ar_same_cycle");
  a_ar_from_slice :
  assert property (@(posedge clk) disable iff (!rst_n) ar_from_slice)
  else failed("a_ar_from_slice");
  a_ar_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) ar_handshake)
  else failed("a_ar_handshake");
  a_ar_turns :
  assert property (@(posedge clk) disable iff (!rst_n) ar_turns)
  else failed("a_ar_turns");
  a_aw_from_slice :
  assert property (@(posedge clk) disable iff (!rst_n) aw_from_slice)
  else failed("a_aw_from_slice");
  a_aw_turns :
  assert property (@(posedge clk) disable iff (!rst_n) aw_turns)
  else failed("a_aw_turns");
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) ar_held)
  else failed("a_ar_held");
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) aw_held)
  else failed("a_aw_held");
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) w_held)
  else failed("a_w_held");
  a_r_for_open_read :
  assert property (@(posedge clk) disable iff (!rst_n) &r_for_open_read)
  else failed("a_r_for_open_read");
  a_b_for_open_write :
  assert property (@(posedge clk) disable iff (!rst_n) &b_for_open_write)
  else failed("a_b_for_open_write");
  a_aw_routed :
  assert property (@(posedge clk) disable iff (!rst_n) aw_routed)
  else failed("a_aw_routed");
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fields)
  else failed("a_aw_fields");
  a_w_routed :
  assert property (@(posedge clk) disable iff (!rst_n) w_routed)
  else failed("a_w_routed");
  a_w_fields :
  assert property (@(posedge clk) disable iff (!rst_n) w_fields)
  else failed("a_w_fields");
  a_r_routed :
  assert property (@(posedge clk) disable iff (!rst_n) r_routed)
  else failed("a_r_routed");
  a_r_fields :
  assert property (@(posedge clk) disable iff (!rst_n) &r_fields)
  else failed("a_r_fields");
  a_b_routed :
  assert property (@(posedge clk) disable iff (!rst_n) b_routed)
  else failed("a_b_routed");
  a_b_fields :
  assert property (@(posedge clk) disable iff (!rst_n) &b_fields)
  else failed("a_b_fields");

`ifdef FORMAL
  // the same rules as immediate assertions for a proof harness
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_no_x : assert (no_x);
      p_ready_high : assert (ready_high);
      p_ar_same_cycle : assert (ar_same_cycle);
      p_ar_from_slice : assert (ar_from_slice);
      p_ar_handshake : assert (ar_handshake);
      p_ar_turns : assert (ar_turns);
      p_aw_from_slice : assert (aw_from_slice);
      p_aw_turns : assert (aw_turns);
      p_ar_held : assert (ar_held);
      p_aw_held : assert (aw_held);
      p_w_held : assert (w_held);
      p_r_for_open_read : assert (&r_for_open_read);
      p_b_for_open_write : assert (&b_for_open_write);
    end
  end
`endif

endmodule
