// Formal harness of one cluster's link split with a credited cluster, two credited slices and fences.
module eh_link_split_props
  import eh_pkg::*;
#(
    parameter int unsigned MIN_CLOSED = 4,  // fewest cycles a fence lasts before the joint re-admission
    parameter logic [1:0]  FLITS      = 2'b11,  // follow single flits upstream, downstream
    parameter bit          INVARIANTS = 1'b1  // invariants that make the induction close
) (
    input logic                                  clk,
    input logic                                  init_rise,
    input logic         [NUM_SLICES-1:0]         fence_rise,
    input logic                                  readmit,
    input logic         [             5:0]       watch,         // start following the next flit
    input logic         [             5:0]       watch_slice,   // of this slice, on each channel
    input logic         [             2:0][3:0]  cluster_room,  // SNP, RSP down, DAT down buffers
    input logic                                  cl_req_valid,
    input req_flit_t                             cl_req_flit,
    input logic                                  cl_snp_credit,
    input logic                                  cl_rspu_valid,
    input rsp_up_flit_t                          cl_rspu_flit,
    input logic                                  cl_rspu_slice,
    input logic                                  cl_rspd_credit,
    input logic                                  cl_datu_valid,
    input dat_up_flit_t                          cl_datu_flit,
    input logic                                  cl_datu_slice,
    input logic                                  cl_datd_credit,
    input logic         [NUM_SLICES-1:0]         sl_req_credit,
    input logic         [NUM_SLICES-1:0]         sl_snp_valid,
    input snp_flit_t    [NUM_SLICES-1:0]         sl_snp_flit,
    input logic         [NUM_SLICES-1:0]         sl_rspu_credit,
    input logic         [NUM_SLICES-1:0]         sl_rspd_valid,
    input rsp_dn_flit_t [NUM_SLICES-1:0]         sl_rspd_flit,
    input logic         [NUM_SLICES-1:0]         sl_datu_credit,
    input logic         [NUM_SLICES-1:0]         sl_datd_valid,
    input dat_dn_flit_t [NUM_SLICES-1:0]         sl_datd_flit
);

  localparam int unsigned REQ = 0;
  localparam int unsigned RSPU = 1;
  localparam int unsigned DATU = 2;
  localparam int unsigned SNP = 3;
  localparam int unsigned RSPD = 4;
  localparam int unsigned DATD = 5;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned SPLIT_DOWN_BUFFERS = 4;  // the split's buffer per slice and downstream channel
  localparam int unsigned CLOSED_W = $clog2(MIN_CLOSED + 1);

  // ---------------------------------------------------------------------------
  // RESET, INITIALIZATION AND FENCES
  // ---------------------------------------------------------------------------
  // A slice fences on its own, and both slices re-admit together after the sweeps, which take far
  // longer than MIN_CLOSED cycles.
  logic                  init_q = 1'b1;
  logic                  rst_n;
  logic                  init_done_q;
  logic [NUM_SLICES-1:0] fenced_q;
  logic                  closed;
  logic [CLOSED_W-1:0]   closed_for_q;
  logic                  reopened_q;  // re-admitted at least once since reset
  logic [2:0][3:0]       room_q;  // the cluster's downstream buffers, a free constant from 1 to 15

  always_ff @(posedge clk) init_q <= 1'b0;
  assign rst_n  = !init_q;
  assign closed = fenced_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_done_q  <= 1'b0;
      fenced_q     <= '0;
      closed_for_q <= '0;
      reopened_q   <= 1'b0;
      room_q       <= cluster_room;
    end else begin
      init_done_q <= init_done_q || init_rise;
      if (closed && readmit && closed_for_q == CLOSED_W'(MIN_CLOSED)) begin
        fenced_q   <= '0;
        reopened_q <= 1'b1;
      end else begin
        fenced_q <= fenced_q | fence_rise;
      end
      if (!closed) closed_for_q <= '0;
      else if (closed_for_q != CLOSED_W'(MIN_CLOSED)) closed_for_q <= closed_for_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // DEVICE
  // ---------------------------------------------------------------------------
  logic                                 cl_req_credit;
  logic                                 cl_snp_valid;
  snp_flit_t                            cl_snp_flit;
  logic                                 cl_snp_slice;
  logic                                 cl_rspu_credit;
  logic                                 cl_rspd_valid;
  rsp_dn_flit_t                         cl_rspd_flit;
  logic                                 cl_rspd_slice;
  logic                                 cl_datu_credit;
  logic                                 cl_datd_valid;
  dat_dn_flit_t                         cl_datd_flit;
  logic                                 cl_datd_slice;
  logic         [NUM_SLICES-1:0]        sl_req_valid;
  req_flit_t    [NUM_SLICES-1:0]        sl_req_flit;
  logic         [NUM_SLICES-1:0]        sl_snp_credit;
  logic         [NUM_SLICES-1:0]        sl_rspu_valid;
  rsp_up_flit_t [NUM_SLICES-1:0]        sl_rspu_flit;
  logic         [NUM_SLICES-1:0]        sl_rspd_credit;
  logic         [NUM_SLICES-1:0]        sl_datu_valid;
  dat_up_flit_t [NUM_SLICES-1:0]        sl_datu_flit;
  logic         [NUM_SLICES-1:0]        sl_datd_credit;
  logic                                 cl_req_send;  // gated by the cluster's credits
  logic                                 cl_rspu_send;
  logic                                 cl_datu_send;
  logic                                 cl_snp_give;
  logic                                 cl_rspd_give;
  logic                                 cl_datd_give;
  logic         [NUM_SLICES-1:0]        sl_req_give;
  logic         [NUM_SLICES-1:0]        sl_rspu_give;
  logic         [NUM_SLICES-1:0]        sl_datu_give;
  logic         [NUM_SLICES-1:0]        sl_snp_send;
  logic         [NUM_SLICES-1:0]        sl_rspd_send;
  logic         [NUM_SLICES-1:0]        sl_datd_send;

  eh_link_split u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done_q),
      .fenced        (fenced_q),
      .cl_req_valid  (cl_req_send),
      .cl_req_flit   (cl_req_flit),
      .cl_req_credit (cl_req_credit),
      .cl_snp_valid  (cl_snp_valid),
      .cl_snp_flit   (cl_snp_flit),
      .cl_snp_slice  (cl_snp_slice),
      .cl_snp_credit (cl_snp_give),
      .cl_rspu_valid (cl_rspu_send),
      .cl_rspu_flit  (cl_rspu_flit),
      .cl_rspu_slice (cl_rspu_slice),
      .cl_rspu_credit(cl_rspu_credit),
      .cl_rspd_valid (cl_rspd_valid),
      .cl_rspd_flit  (cl_rspd_flit),
      .cl_rspd_slice (cl_rspd_slice),
      .cl_rspd_credit(cl_rspd_give),
      .cl_datu_valid (cl_datu_send),
      .cl_datu_flit  (cl_datu_flit),
      .cl_datu_slice (cl_datu_slice),
      .cl_datu_credit(cl_datu_credit),
      .cl_datd_valid (cl_datd_valid),
      .cl_datd_flit  (cl_datd_flit),
      .cl_datd_slice (cl_datd_slice),
      .cl_datd_credit(cl_datd_give),
      .sl_req_valid  (sl_req_valid),
      .sl_req_flit   (sl_req_flit),
      .sl_req_credit (sl_req_give),
      .sl_snp_valid  (sl_snp_send),
      .sl_snp_flit   (sl_snp_flit),
      .sl_snp_credit (sl_snp_credit),
      .sl_rspu_valid (sl_rspu_valid),
      .sl_rspu_flit  (sl_rspu_flit),
      .sl_rspu_credit(sl_rspu_give),
      .sl_rspd_valid (sl_rspd_send),
      .sl_rspd_flit  (sl_rspd_flit),
      .sl_rspd_credit(sl_rspd_credit),
      .sl_datu_valid (sl_datu_valid),
      .sl_datu_flit  (sl_datu_flit),
      .sl_datu_credit(sl_datu_give),
      .sl_datd_valid (sl_datd_send),
      .sl_datd_flit  (sl_datd_flit),
      .sl_datd_credit(sl_datd_credit)
  );

  // ---------------------------------------------------------------------------
  // CLUSTER
  // ---------------------------------------------------------------------------
  // The cluster sends RSP up and DAT up only with a credit and holds at most its own buffers' worth of
  // downstream credits at the split. It may send a REQ at any time, and one without a credit must be
  // dropped. Its counts restart at the re-admission, and it then returns its
  // downstream credits only once it has seen its first upstream credit. While the link is closed it may
  // send and pulse anything, which the split must ignore.
  logic [COUNT_W-1:0] cl_req_held_q;  // upstream credits held by the cluster
  logic [COUNT_W-1:0] cl_rspu_held_q;
  logic [COUNT_W-1:0] cl_datu_held_q;
  logic [COUNT_W-1:0] cl_snp_lent_q;  // downstream credits the split holds
  logic [COUNT_W-1:0] cl_rspd_lent_q;
  logic [COUNT_W-1:0] cl_datd_lent_q;
  logic               cl_heard_q;
  logic               cl_req_counted;  // a REQ on a credit the cluster holds
  logic               cl_req_rogue;

  assign cl_req_send    = cl_req_valid;
  assign cl_req_counted = cl_req_valid && !closed && cl_req_held_q != '0;
  assign cl_req_rogue   = cl_req_valid && !closed && cl_req_held_q == '0;
  assign cl_rspu_send = cl_rspu_valid && (closed || cl_rspu_held_q != '0);
  assign cl_datu_send = cl_datu_valid && (closed || cl_datu_held_q != '0);
  assign cl_snp_give  = cl_snp_credit && (closed || ((cl_heard_q || !reopened_q) && cl_snp_lent_q < room_q[0]));
  assign cl_rspd_give = cl_rspd_credit && (closed || ((cl_heard_q || !reopened_q) && cl_rspd_lent_q < room_q[1]));
  assign cl_datd_give = cl_datd_credit && (closed || ((cl_heard_q || !reopened_q) && cl_datd_lent_q < room_q[2]));

  always_ff @(posedge clk) begin
    if (!rst_n || closed) begin
      cl_req_held_q  <= '0;
      cl_rspu_held_q <= '0;
      cl_datu_held_q <= '0;
      cl_snp_lent_q  <= '0;
      cl_rspd_lent_q <= '0;
      cl_datd_lent_q <= '0;
      cl_heard_q     <= 1'b0;
    end else begin
      cl_req_held_q  <= cl_req_held_q + COUNT_W'(cl_req_credit) - COUNT_W'(cl_req_counted);
      cl_rspu_held_q <= cl_rspu_held_q + COUNT_W'(cl_rspu_credit) - COUNT_W'(cl_rspu_send);
      cl_datu_held_q <= cl_datu_held_q + COUNT_W'(cl_datu_credit) - COUNT_W'(cl_datu_send);
      cl_snp_lent_q  <= cl_snp_lent_q + COUNT_W'(cl_snp_give) - COUNT_W'(cl_snp_valid);
      cl_rspd_lent_q <= cl_rspd_lent_q + COUNT_W'(cl_rspd_give) - COUNT_W'(cl_rspd_valid);
      cl_datd_lent_q <= cl_datd_lent_q + COUNT_W'(cl_datd_give) - COUNT_W'(cl_datd_valid);
      cl_heard_q     <= cl_heard_q || cl_req_credit || cl_rspu_credit || cl_datu_credit;
    end
  end

  // ---------------------------------------------------------------------------
  // SLICES
  // ---------------------------------------------------------------------------
  // Each slice has the one-slice buffers upstream and sends downstream only with a credit of the
  // split. It sends each DAT down message whole, and its counts restart at the re-admission. The peer
  // slice may still send in the first fenced cycles, and the split must discard that.
  logic [NUM_SLICES-1:0][COUNT_W-1:0] sl_req_lent_q;  // upstream credits the split holds
  logic [NUM_SLICES-1:0][COUNT_W-1:0] sl_rspu_lent_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] sl_datu_lent_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] sl_snp_held_q;  // downstream credits held by the slice
  logic [NUM_SLICES-1:0][COUNT_W-1:0] sl_rspd_held_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] sl_datd_held_q;
  logic [NUM_SLICES-1:0]              sl_msg_q;  // a DAT down message of the slice is part sent
  logic [NUM_SLICES-1:0][BEAT_W-1:0]  sl_beat_q;
  logic [NUM_SLICES-1:0]              sl_msg_legal;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign sl_req_give[s]  = sl_req_credit[s] && (closed || sl_req_lent_q[s] < REQ_CREDITS);
    assign sl_rspu_give[s] = sl_rspu_credit[s] && (closed || sl_rspu_lent_q[s] < RSP_UP_CREDITS);
    assign sl_datu_give[s] = sl_datu_credit[s] && (closed || sl_datu_lent_q[s] < DAT_UP_CREDITS);
    assign sl_snp_send[s]  = sl_snp_valid[s] && (closed || sl_snp_held_q[s] != '0);
    assign sl_rspd_send[s] = sl_rspd_valid[s] && (closed || sl_rspd_held_q[s] != '0);
    assign sl_datd_send[s] = sl_datd_valid[s] && (closed || sl_datd_held_q[s] != '0);

    // a message starts at beat 0, CompData goes on in beat order and AtomicData is one beat
    assign sl_msg_legal[s] = !sl_datd_valid[s] ||
        (sl_msg_q[s] ? (sl_datd_flit[s].opcode == DATD_COMP_DATA && sl_datd_flit[s].beat == sl_beat_q[s] + 1'b1)
                     : sl_datd_flit[s].beat == '0);

    always_ff @(posedge clk) begin
      if (!rst_n || closed) begin
        sl_req_lent_q[s]  <= '0;
        sl_rspu_lent_q[s] <= '0;
        sl_datu_lent_q[s] <= '0;
        sl_snp_held_q[s]  <= '0;
        sl_rspd_held_q[s] <= '0;
        sl_datd_held_q[s] <= '0;
        sl_msg_q[s]       <= 1'b0;
        sl_beat_q[s]      <= '0;
      end else begin
        sl_req_lent_q[s]  <= sl_req_lent_q[s] + COUNT_W'(sl_req_give[s]) - COUNT_W'(sl_req_valid[s]);
        sl_rspu_lent_q[s] <= sl_rspu_lent_q[s] + COUNT_W'(sl_rspu_give[s]) - COUNT_W'(sl_rspu_valid[s]);
        sl_datu_lent_q[s] <= sl_datu_lent_q[s] + COUNT_W'(sl_datu_give[s]) - COUNT_W'(sl_datu_valid[s]);
        sl_snp_held_q[s]  <= sl_snp_held_q[s] + COUNT_W'(sl_snp_credit[s]) - COUNT_W'(sl_snp_send[s]);
        sl_rspd_held_q[s] <= sl_rspd_held_q[s] + COUNT_W'(sl_rspd_credit[s]) - COUNT_W'(sl_rspd_send[s]);
        sl_datd_held_q[s] <= sl_datd_held_q[s] + COUNT_W'(sl_datd_credit[s]) - COUNT_W'(sl_datd_send[s]);
        if (sl_datd_send[s]) begin
          sl_msg_q[s]  <= sl_datd_flit[s].opcode == DATD_COMP_DATA && sl_datd_flit[s].beat != BEAT_W'(BEATS - 1);
          sl_beat_q[s] <= sl_datd_flit[s].beat;
        end
      end
    end
  end

  // The split never looks at data, so the low byte of a beat stands for all of it and the rest is
  // held at zero to keep the solver's work small.
  localparam int unsigned DATA_KEPT = 8;

  always_comb begin
    if (rst_n) begin
      assume (cl_datu_flit.data[DATA_W-1:DATA_KEPT] == '0);
      assume (sl_datd_flit[0].data[DATA_W-1:DATA_KEPT] == '0 && sl_datd_flit[1].data[DATA_W-1:DATA_KEPT] == '0);
      assume (room_q[0] != '0 && room_q[1] != '0 && room_q[2] != '0);
      assume (closed || sl_msg_legal == '1);
    end
  end

  // ---------------------------------------------------------------------------
  // WATCHED FLITS
  // ---------------------------------------------------------------------------
  // Each channel follows one flit, chosen freely as it enters the split on the open link, and counts the
  // flits of the same slice ahead of it. When none is left ahead, the next flit of that slice to leave
  // must be it, so a flit lost, repeated, reordered within its slice, changed or sent to the wrong slice
  // fails. Closing the link discards everything in flight.
`define EH_WATCH(name, kind, start, pick, in_fire, in_item, out_fire, out_item) \
  logic [NUM_SLICES-1:0][COUNT_W-1:0] name``_flight_q; \
  logic                               name``_on_q; \
  logic [SLICE_W-1:0]                 name``_slice_q; \
  logic [COUNT_W-1:0]                 name``_ahead_q; \
  kind                                name``_item_q; \
  logic                               name``_begin; \
  logic                               name``_active; \
  logic [SLICE_W-1:0]                 name``_slice; \
  logic [COUNT_W-1:0]                 name``_ahead; \
  kind                                name``_item; \
  logic                               name``_due; \
  logic                               name``_kept; \
  logic [NUM_SLICES-1:0]              name``_real; \
  assign name``_begin  = start && in_fire[pick] && !name``_on_q && !closed; \
  assign name``_active = name``_on_q || name``_begin; \
  assign name``_slice  = name``_on_q ? name``_slice_q : pick; \
  assign name``_ahead  = name``_on_q ? name``_ahead_q : name``_flight_q[pick]; \
  assign name``_item   = name``_on_q ? name``_item_q : in_item[pick]; \
  assign name``_due    = name``_active && out_fire[name``_slice] && name``_ahead == '0; \
  assign name``_kept   = !name``_due || out_item[name``_slice] == name``_item; \
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_``name``_real \
    assign name``_real[s] = !out_fire[s] || name``_flight_q[s] != '0 || in_fire[s]; \
  end \
  always_ff @(posedge clk) begin \
    if (!rst_n || closed) begin \
      name``_flight_q <= '0; \
      name``_on_q     <= 1'b0; \
    end else begin \
      for (int s = 0; s < NUM_SLICES; s++) begin \
        name``_flight_q[s] <= name``_flight_q[s] + COUNT_W'(in_fire[s]) - COUNT_W'(out_fire[s]); \
      end \
      name``_on_q    <= name``_active && !name``_due; \
      name``_ahead_q <= name``_ahead - COUNT_W'(name``_active && out_fire[name``_slice]); \
      name``_slice_q <= name``_slice; \
      if (name``_begin) name``_item_q <= in_item[pick]; \
    end \
  end

  // upstream flits enter per slice of their address or htid bit, downstream flits leave per slice bit
  logic         [NUM_SLICES-1:0] req_in;
  logic         [NUM_SLICES-1:0] rspu_in;
  logic         [NUM_SLICES-1:0] datu_in;
  logic         [NUM_SLICES-1:0] snp_in;
  logic         [NUM_SLICES-1:0] rspd_in;
  logic         [NUM_SLICES-1:0] datd_in;
  logic         [NUM_SLICES-1:0] snp_out;
  logic         [NUM_SLICES-1:0] rspd_out;
  logic         [NUM_SLICES-1:0] datd_out;
  req_flit_t    [NUM_SLICES-1:0] req_flit;
  rsp_up_flit_t [NUM_SLICES-1:0] rspu_flit;
  dat_up_flit_t [NUM_SLICES-1:0] datu_flit;
  snp_flit_t    [NUM_SLICES-1:0] snp_flit;
  rsp_dn_flit_t [NUM_SLICES-1:0] rspd_flit;
  dat_dn_flit_t [NUM_SLICES-1:0] datd_flit;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_stream
    assign req_in[s]    = cl_req_counted && slice_of(cl_req_flit.addr) == SLICE_W'(s);
    assign rspu_in[s]   = cl_rspu_send && !closed && cl_rspu_slice == SLICE_W'(s);
    assign datu_in[s]   = cl_datu_send && !closed && cl_datu_slice == SLICE_W'(s);
    assign snp_in[s]    = sl_snp_send[s] && !closed;
    assign rspd_in[s]   = sl_rspd_send[s] && !closed;
    assign datd_in[s]   = sl_datd_send[s] && !closed;
    assign snp_out[s]   = cl_snp_valid && cl_snp_slice == SLICE_W'(s);
    assign rspd_out[s]  = cl_rspd_valid && cl_rspd_slice == SLICE_W'(s);
    assign datd_out[s]  = cl_datd_valid && cl_datd_slice == SLICE_W'(s);
    assign req_flit[s]  = cl_req_flit;
    assign rspu_flit[s] = cl_rspu_flit;
    assign datu_flit[s] = cl_datu_flit;
    assign snp_flit[s]  = cl_snp_flit;
    assign rspd_flit[s] = cl_rspd_flit;
    assign datd_flit[s] = cl_datd_flit;
  end

  `EH_WATCH(req, req_flit_t, watch[REQ], watch_slice[REQ], req_in, req_flit, sl_req_valid, sl_req_flit)
  `EH_WATCH(rspu, rsp_up_flit_t, watch[RSPU], watch_slice[RSPU], rspu_in, rspu_flit, sl_rspu_valid,
            sl_rspu_flit)
  `EH_WATCH(datu, dat_up_flit_t, watch[DATU], watch_slice[DATU], datu_in, datu_flit, sl_datu_valid,
            sl_datu_flit)
  `EH_WATCH(snp, snp_flit_t, watch[SNP], watch_slice[SNP], snp_in, sl_snp_flit, snp_out, snp_flit)
  `EH_WATCH(rspd, rsp_dn_flit_t, watch[RSPD], watch_slice[RSPD], rspd_in, sl_rspd_flit, rspd_out, rspd_flit)
  `EH_WATCH(datd, dat_dn_flit_t, watch[DATD], watch_slice[DATD], datd_in, sl_datd_flit, datd_out, datd_flit)

  // ---------------------------------------------------------------------------
  // CREDITS
  // ---------------------------------------------------------------------------
  // Upstream, the credits out at the cluster and the flits held for the slices never exceed the
  // one-slice buffers. Downstream, the credits out at a slice and the flits held from it never exceed
  // the split's buffer for that slice.
  logic [COUNT_W-1:0]                 req_out_q;  // credits given to the cluster less flits sent on
  logic [COUNT_W-1:0]                 rspu_out_q;
  logic [COUNT_W-1:0]                 datu_out_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] snp_out_q;  // credits given to the slice less its flits sent on
  logic [NUM_SLICES-1:0][COUNT_W-1:0] rspd_out_q;
  logic [NUM_SLICES-1:0][COUNT_W-1:0] datd_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n || closed) begin
      req_out_q  <= '0;
      rspu_out_q <= '0;
      datu_out_q <= '0;
      snp_out_q  <= '0;
      rspd_out_q <= '0;
      datd_out_q <= '0;
    end else begin
      req_out_q  <= req_out_q + COUNT_W'(cl_req_credit) - COUNT_W'($countones(sl_req_valid));
      rspu_out_q <= rspu_out_q + COUNT_W'(cl_rspu_credit) - COUNT_W'($countones(sl_rspu_valid));
      datu_out_q <= datu_out_q + COUNT_W'(cl_datu_credit) - COUNT_W'($countones(sl_datu_valid));
      for (int s = 0; s < NUM_SLICES; s++) begin
        snp_out_q[s]  <= snp_out_q[s] + COUNT_W'(sl_snp_credit[s]) - COUNT_W'(snp_out[s]);
        rspd_out_q[s] <= rspd_out_q[s] + COUNT_W'(sl_rspd_credit[s]) - COUNT_W'(rspd_out[s]);
        datd_out_q[s] <= datd_out_q[s] + COUNT_W'(sl_datd_credit[s]) - COUNT_W'(datd_out[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DAT DOWN MESSAGES
  // ---------------------------------------------------------------------------
  logic               datd_msg_q;  // a message is part sent to the cluster
  logic [SLICE_W-1:0] datd_msg_slice_q;

  always_ff @(posedge clk) begin
    if (!rst_n || closed) begin
      datd_msg_q <= 1'b0;
    end else if (cl_datd_valid) begin
      datd_msg_q       <= cl_datd_flit.opcode == DATD_COMP_DATA && cl_datd_flit.beat != BEAT_W'(BEATS - 1);
      datd_msg_slice_q <= cl_datd_slice;
    end
  end

  // ---------------------------------------------------------------------------
  // PROPERTIES
  // ---------------------------------------------------------------------------
  logic                  quiet_closed;
  logic                  credit_after_init;
  logic                  req_to_hash;
  logic                  slice_credited;
  logic                  cluster_credited;
  logic                  cluster_buffers;
  logic                  split_buffers;
  logic                  up_kept;
  logic                  down_kept;
  logic                  real_only;
  logic                  datd_whole;
  logic                  req_bypass;  // a credited REQ with nothing of its slice ahead leaves at once
  logic                  slice_credits_bounded;

  assign quiet_closed = !closed || (sl_req_valid == '0 && sl_rspu_valid == '0 && sl_datu_valid == '0 &&
                                    !cl_snp_valid && !cl_rspd_valid && !cl_datd_valid &&
                                    !cl_req_credit && !cl_rspu_credit && !cl_datu_credit);
  assign credit_after_init = init_done_q || !(cl_req_credit || cl_rspu_credit || cl_datu_credit);
  assign req_to_hash = (!sl_req_valid[0] || slice_of(sl_req_flit[0].addr) == 1'b0) &&
                       (!sl_req_valid[1] || slice_of(sl_req_flit[1].addr) == 1'b1);

  always_comb begin
    slice_credited = 1'b1;
    split_buffers  = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if ((sl_req_valid[s] && sl_req_lent_q[s] == '0) || (sl_rspu_valid[s] && sl_rspu_lent_q[s] == '0) ||
          (sl_datu_valid[s] && sl_datu_lent_q[s] == '0)) begin
        slice_credited = 1'b0;
      end
      if (snp_out_q[s] > SPLIT_DOWN_BUFFERS || rspd_out_q[s] > SPLIT_DOWN_BUFFERS ||
          datd_out_q[s] > SPLIT_DOWN_BUFFERS) begin
        split_buffers = 1'b0;
      end
    end
  end

  assign cluster_credited = (!cl_snp_valid || cl_snp_lent_q != '0) && (!cl_rspd_valid || cl_rspd_lent_q != '0) &&
                            (!cl_datd_valid || cl_datd_lent_q != '0);
  assign cluster_buffers = req_out_q <= REQ_CREDITS && rspu_out_q <= RSP_UP_CREDITS &&
                           datu_out_q <= DAT_UP_CREDITS;
  assign up_kept = req_kept && rspu_kept && datu_kept;
  assign down_kept = snp_kept && rspd_kept && datd_kept;
  assign real_only = req_real == '1 && rspu_real == '1 && datu_real == '1 && snp_real == '1 &&
                     rspd_real == '1 && datd_real == '1;
  assign datd_whole = !cl_datd_valid || !datd_msg_q || cl_datd_slice == datd_msg_slice_q;

  always_comb begin
    req_bypass            = 1'b1;
    slice_credits_bounded = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (!closed && u_dut.req_held_q[s] != '0 && (req_flight_q[s] != '0 || req_in[s]) && !sl_req_valid[s]) begin
        req_bypass = 1'b0;
      end
      if (int'(u_dut.req_held_q[s]) > REQ_CREDITS || int'(u_dut.rspu_held_q[s]) > RSP_UP_CREDITS ||
          int'(u_dut.datu_held_q[s]) > DAT_UP_CREDITS) begin
        slice_credits_bounded = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      p_quiet_closed : assert (quiet_closed);
      p_credit_after_init : assert (credit_after_init);
      p_req_to_hash : assert (req_to_hash);
      p_slice_credited : assert (slice_credited);
      p_cluster_credited : assert (cluster_credited);
      p_cluster_buffers : assert (cluster_buffers);
      p_split_buffers : assert (split_buffers);
      p_real_only : assert (real_only);
      p_req_bypass : assert (req_bypass);
      p_slice_credits_bounded : assert (slice_credits_bounded);
      if (FLITS[0]) begin
        p_up_kept : assert (up_kept);
      end
      if (FLITS[1]) begin
        p_down_kept : assert (down_kept);
        p_datd_whole : assert (datd_whole);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_reopened_req : cover (reopened_q && sl_req_valid[1] && req_due);
      c_datd_both : cover (cl_datd_valid && datd_msg_q && sl_datd_valid == '1 && datd_due);
      c_snp_both : cover (snp_due && snp_flight_q[0] != '0 && snp_flight_q[1] != '0);
      c_req_bypass : cover (reopened_q && sl_req_valid[0] && req_flight_q[0] == '0 && req_due);
      c_req_behind : cover (req_in[1] && req_flight_q[1] != '0 && sl_req_valid[1]);
      c_req_rogue_early : cover (cl_req_rogue && !init_done_q && sl_req_valid == '0);
      c_req_rogue_after : cover (cl_req_rogue && init_done_q && req_flight_q[0] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // ---------------------------------------------------------------------------
  // Every upstream credit is held by the cluster, owed by the split or taken by a flit in a buffer, and
  // the same holds downstream for each slice. A closed link drains its FIFOs one flit a cycle and
  // restarts every count, so only the drain count is free while closed.
  localparam int unsigned DOWN_DEPTH = 4;

  logic [NUM_SLICES-1:0][2:0] snp_count;
  logic [NUM_SLICES-1:0][2:0] rspd_count;
  logic [NUM_SLICES-1:0][2:0] datd_count;
  logic [NUM_SLICES-1:0]      down_exact;
  logic [NUM_SLICES-1:0]      up_exact;
  logic                       cluster_exact;
  logic                       settled;  // open, or in the first closed cycle

  assign settled = closed_for_q == '0;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_count
    assign snp_count[s]  = u_dut.u_snp.g_fifo[s].u_fifo.count;
    assign rspd_count[s] = u_dut.u_rspd.g_fifo[s].u_fifo.count;
    assign datd_count[s] = u_dut.u_datd.g_fifo[s].u_fifo.count;

    assign up_exact[s] =
        int'(req_flight_q[s]) == $countones(u_dut.u_req.mine[s]) &&
        int'(rspu_flight_q[s]) == $countones(u_dut.u_rspu.mine[s]) &&
        int'(datu_flight_q[s]) == $countones(u_dut.u_datu.mine[s]) &&
        int'(u_dut.req_held_q[s]) == int'(sl_req_lent_q[s]) &&
        int'(u_dut.rspu_held_q[s]) == int'(sl_rspu_lent_q[s]) &&
        int'(u_dut.datu_held_q[s]) == int'(sl_datu_lent_q[s]);

    assign down_exact[s] =
        u_dut.u_snp.g_fifo[s].u_fifo.wr_ptr == u_dut.u_snp.g_fifo[s].u_fifo.rd_ptr + 2'(snp_count[s]) &&
        u_dut.u_rspd.g_fifo[s].u_fifo.wr_ptr == u_dut.u_rspd.g_fifo[s].u_fifo.rd_ptr + 2'(rspd_count[s]) &&
        u_dut.u_datd.g_fifo[s].u_fifo.wr_ptr == u_dut.u_datd.g_fifo[s].u_fifo.rd_ptr + 2'(datd_count[s]) &&
        (settled ?
         (int'(snp_count[s]) == int'(snp_flight_q[s]) && int'(rspd_count[s]) == int'(rspd_flight_q[s]) &&
          int'(datd_count[s]) == int'(datd_flight_q[s]) &&
          int'(u_dut.snp_owed_q[s]) + int'(snp_count[s]) + int'(sl_snp_held_q[s]) == DOWN_DEPTH &&
          int'(u_dut.rspd_owed_q[s]) + int'(rspd_count[s]) + int'(sl_rspd_held_q[s]) == DOWN_DEPTH &&
          int'(u_dut.datd_owed_q[s]) + int'(datd_count[s]) + int'(sl_datd_held_q[s]) == DOWN_DEPTH &&
          int'(snp_out_q[s]) == int'(sl_snp_held_q[s]) + int'(snp_count[s]) &&
          int'(rspd_out_q[s]) == int'(sl_rspd_held_q[s]) + int'(rspd_count[s]) &&
          int'(datd_out_q[s]) == int'(sl_datd_held_q[s]) + int'(datd_count[s])) :
         (int'(snp_count[s]) + int'(closed_for_q) <= DOWN_DEPTH &&
          int'(rspd_count[s]) + int'(closed_for_q) <= DOWN_DEPTH &&
          int'(datd_count[s]) + int'(closed_for_q) <= DOWN_DEPTH &&
          snp_flight_q[s] == '0 && rspd_flight_q[s] == '0 && datd_flight_q[s] == '0 &&
          int'(u_dut.snp_owed_q[s]) == DOWN_DEPTH && int'(u_dut.rspd_owed_q[s]) == DOWN_DEPTH &&
          int'(u_dut.datd_owed_q[s]) == DOWN_DEPTH && sl_snp_held_q[s] == '0 && sl_rspd_held_q[s] == '0 &&
          sl_datd_held_q[s] == '0 && snp_out_q[s] == '0 && rspd_out_q[s] == '0 && datd_out_q[s] == '0));
  end

  logic req_slices_exact;
  logic ages_exact;  // the age order of valid entries is transitive

  always_comb begin
    ages_exact = 1'b1;
    for (int i = 0; i < DAT_UP_CREDITS; i++) begin
      for (int j = 0; j < DAT_UP_CREDITS; j++) begin
        for (int k = 0; k < DAT_UP_CREDITS; k++) begin
          if (i < REQ_CREDITS && j < REQ_CREDITS && k < REQ_CREDITS) begin
            if (u_dut.u_req.valid_q[i] && u_dut.u_req.valid_q[j] && u_dut.u_req.valid_q[k] &&
                u_dut.u_req.older[i][j] && u_dut.u_req.older[j][k] && !u_dut.u_req.older[i][k]) begin
              ages_exact = 1'b0;
            end
          end
          if (i < RSP_UP_CREDITS && j < RSP_UP_CREDITS && k < RSP_UP_CREDITS) begin
            if (u_dut.u_rspu.valid_q[i] && u_dut.u_rspu.valid_q[j] && u_dut.u_rspu.valid_q[k] &&
                u_dut.u_rspu.older[i][j] && u_dut.u_rspu.older[j][k] && !u_dut.u_rspu.older[i][k]) begin
              ages_exact = 1'b0;
            end
          end
          if (u_dut.u_datu.valid_q[i] && u_dut.u_datu.valid_q[j] && u_dut.u_datu.valid_q[k] &&
              u_dut.u_datu.older[i][j] && u_dut.u_datu.older[j][k] && !u_dut.u_datu.older[i][k]) begin
            ages_exact = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    req_slices_exact = 1'b1;
    for (int e = 0; e < REQ_CREDITS; e++) begin
      req_flit_t entry;
      entry = u_dut.u_req.entry_q[e];
      if (u_dut.u_req.valid_q[e] && u_dut.u_req.slice_q[e] != slice_of(entry.addr)) begin
        req_slices_exact = 1'b0;
      end
    end
  end

  assign cluster_exact =
      req_slices_exact && u_dut.closed_q == (closed_for_q != '0) &&
      int'(u_dut.req_given_q) == int'(cl_req_held_q) &&
      int'(u_dut.req_owed_q) + $countones(u_dut.u_req.valid_q) + int'(cl_req_held_q) == REQ_CREDITS &&
      int'(u_dut.rspu_owed_q) + $countones(u_dut.u_rspu.valid_q) + int'(cl_rspu_held_q) +
          int'(u_dut.rspu_credit_q) == RSP_UP_CREDITS &&
      int'(u_dut.datu_owed_q) + $countones(u_dut.u_datu.valid_q) + int'(cl_datu_held_q) +
          int'(u_dut.datu_credit_q) == DAT_UP_CREDITS &&
      int'(req_out_q) == int'(cl_req_held_q) + $countones(u_dut.u_req.valid_q) &&
      int'(rspu_out_q) == int'(cl_rspu_held_q) + $countones(u_dut.u_rspu.valid_q) &&
      int'(datu_out_q) == int'(cl_datu_held_q) + $countones(u_dut.u_datu.valid_q) &&
      (!u_dut.rspu_credit_q || init_done_q) && (!u_dut.datu_credit_q || init_done_q) &&
      int'(u_dut.snp_room_q) == int'(cl_snp_lent_q) && int'(u_dut.rspd_room_q) == int'(cl_rspd_lent_q) &&
      int'(u_dut.datd_room_q) == int'(cl_datd_lent_q) && cl_snp_lent_q <= room_q[0] &&
      cl_rspd_lent_q <= room_q[1] && cl_datd_lent_q <= room_q[2] &&
      (settled || (u_dut.u_req.valid_q == '0 && u_dut.u_rspu.valid_q == '0 && u_dut.u_datu.valid_q == '0));

  // A watched upstream flit sits in a valid entry of its slice with as many entries of that slice ahead
  // of it as the harness counts, and a watched downstream flit sits that deep in its slice's FIFO.
  logic [REQ_CREDITS-1:0]    req_at;
  logic [RSP_UP_CREDITS-1:0] rspu_at;
  logic [DAT_UP_CREDITS-1:0] datu_at;
  logic                      up_watch_exact;
  logic                      down_watch_exact;
  logic                      datd_exact;

  function automatic int ahead_of(input logic [7:0] mine, input logic [7:0] ahead_col);
    return $countones(mine & ahead_col);
  endfunction

  always_comb begin
    for (int e = 0; e < DAT_UP_CREDITS; e++) begin
      logic [7:0] req_col;
      logic [7:0] rspu_col;
      logic [7:0] datu_col;
      req_col  = '0;
      rspu_col = '0;
      datu_col = '0;
      for (int i = 0; i < DAT_UP_CREDITS; i++) begin
        if (i < REQ_CREDITS && e < REQ_CREDITS) req_col[i] = u_dut.u_req.older[i][e];
        if (i < RSP_UP_CREDITS && e < RSP_UP_CREDITS) rspu_col[i] = u_dut.u_rspu.older[i][e];
        datu_col[i] = u_dut.u_datu.older[i][e];
      end
      if (e < REQ_CREDITS) begin
        req_at[e] = u_dut.u_req.valid_q[e] && u_dut.u_req.slice_q[e] == req_slice_q &&
                    u_dut.u_req.entry_q[e] == req_item_q &&
                    ahead_of(8'(u_dut.u_req.mine[req_slice_q]), req_col) == int'(req_ahead_q);
      end
      if (e < RSP_UP_CREDITS) begin
        rspu_at[e] = u_dut.u_rspu.valid_q[e] && u_dut.u_rspu.slice_q[e] == rspu_slice_q &&
                     u_dut.u_rspu.entry_q[e] == rspu_item_q &&
                     ahead_of(8'(u_dut.u_rspu.mine[rspu_slice_q]), rspu_col) == int'(rspu_ahead_q);
      end
      datu_at[e] = u_dut.u_datu.valid_q[e] && u_dut.u_datu.slice_q[e] == datu_slice_q &&
                   u_dut.u_datu.entry_q[e] == datu_item_q &&
                   ahead_of(8'(u_dut.u_datu.mine[datu_slice_q]), datu_col) == int'(datu_ahead_q);
    end
  end

  assign up_watch_exact = (!req_on_q || req_at != '0) && (!rspu_on_q || rspu_at != '0) &&
                          (!datu_on_q || datu_at != '0);

  snp_flit_t    snp_watched_entry;
  rsp_dn_flit_t rspd_watched_entry;
  dat_dn_flit_t datd_watched_entry;
  logic [2:0]   snp_watched_count;
  logic [2:0]   rspd_watched_count;
  logic [2:0]   datd_watched_count;

  always_comb begin
    if (snp_slice_q == 1'b0) begin
      snp_watched_entry = u_dut.u_snp.g_fifo[0].u_fifo.mem[u_dut.u_snp.g_fifo[0].u_fifo.rd_ptr+snp_ahead_q[1:0]];
      snp_watched_count = snp_count[0];
    end else begin
      snp_watched_entry = u_dut.u_snp.g_fifo[1].u_fifo.mem[u_dut.u_snp.g_fifo[1].u_fifo.rd_ptr+snp_ahead_q[1:0]];
      snp_watched_count = snp_count[1];
    end
    if (rspd_slice_q == 1'b0) begin
      rspd_watched_entry =
          u_dut.u_rspd.g_fifo[0].u_fifo.mem[u_dut.u_rspd.g_fifo[0].u_fifo.rd_ptr+rspd_ahead_q[1:0]];
      rspd_watched_count = rspd_count[0];
    end else begin
      rspd_watched_entry =
          u_dut.u_rspd.g_fifo[1].u_fifo.mem[u_dut.u_rspd.g_fifo[1].u_fifo.rd_ptr+rspd_ahead_q[1:0]];
      rspd_watched_count = rspd_count[1];
    end
    if (datd_slice_q == 1'b0) begin
      datd_watched_entry =
          u_dut.u_datd.g_fifo[0].u_fifo.mem[u_dut.u_datd.g_fifo[0].u_fifo.rd_ptr+datd_ahead_q[1:0]];
      datd_watched_count = datd_count[0];
    end else begin
      datd_watched_entry =
          u_dut.u_datd.g_fifo[1].u_fifo.mem[u_dut.u_datd.g_fifo[1].u_fifo.rd_ptr+datd_ahead_q[1:0]];
      datd_watched_count = datd_count[1];
    end
  end

  assign down_watch_exact =
      (!snp_on_q || (settled && int'(snp_ahead_q) < int'(snp_watched_count) && snp_watched_entry == snp_item_q)) &&
      (!rspd_on_q || (settled && int'(rspd_ahead_q) < int'(rspd_watched_count) &&
                      rspd_watched_entry == rspd_item_q)) &&
      (!datd_on_q || (settled && int'(datd_ahead_q) < int'(datd_watched_count) &&
                      datd_watched_entry == datd_item_q));

  assign datd_exact = datd_msg_q == u_dut.u_datd.g_whole.busy_q &&
                      (!datd_msg_q || datd_msg_slice_q == u_dut.u_datd.g_whole.owner_q);

  always_comb begin
    if (rst_n && INVARIANTS && FLITS[0]) begin
      i_up_watch_exact : assert (up_watch_exact);
    end
    if (rst_n && INVARIANTS && FLITS[1]) begin
      i_down_watch_exact : assert (down_watch_exact);
      i_datd_exact : assert (datd_exact);
    end
  end

  always_comb begin
    if (rst_n && INVARIANTS) begin
      i_up_exact : assert (up_exact == '1);
      i_down_exact : assert (down_exact == '1);
      i_cluster_exact : assert (cluster_exact);
      i_ages_exact : assert (ages_exact);
    end
  end

endmodule
