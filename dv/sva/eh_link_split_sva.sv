// Credit, routing, order and isolation checks on one cluster link split.
module eh_link_split_sva
  import eh_pkg::*;
#(
    parameter int unsigned DOWN_BUFFERS = 4  // split FIFO entries for one slice and downstream channel
) (
    input logic clk,
    input logic rst_n,

    input logic                  init_done,
    input logic [NUM_SLICES-1:0] fenced,

    input logic         cl_req_valid,
    input req_flit_t    cl_req_flit,
    input logic         cl_req_credit,
    input logic         cl_snp_valid,
    input snp_flit_t    cl_snp_flit,
    input logic         cl_snp_slice,
    input logic         cl_snp_credit,
    input logic         cl_rspu_valid,
    input rsp_up_flit_t cl_rspu_flit,
    input logic         cl_rspu_slice,
    input logic         cl_rspu_credit,
    input logic         cl_rspd_valid,
    input rsp_dn_flit_t cl_rspd_flit,
    input logic         cl_rspd_slice,
    input logic         cl_rspd_credit,
    input logic         cl_datu_valid,
    input dat_up_flit_t cl_datu_flit,
    input logic         cl_datu_slice,
    input logic         cl_datu_credit,
    input logic         cl_datd_valid,
    input dat_dn_flit_t cl_datd_flit,
    input logic         cl_datd_slice,
    input logic         cl_datd_credit,

    input logic         [NUM_SLICES-1:0] sl_req_valid,
    input req_flit_t    [NUM_SLICES-1:0] sl_req_flit,
    input logic         [NUM_SLICES-1:0] sl_req_credit,
    input logic         [NUM_SLICES-1:0] sl_snp_valid,
    input snp_flit_t    [NUM_SLICES-1:0] sl_snp_flit,
    input logic         [NUM_SLICES-1:0] sl_snp_credit,
    input logic         [NUM_SLICES-1:0] sl_rspu_valid,
    input rsp_up_flit_t [NUM_SLICES-1:0] sl_rspu_flit,
    input logic         [NUM_SLICES-1:0] sl_rspu_credit,
    input logic         [NUM_SLICES-1:0] sl_rspd_valid,
    input rsp_dn_flit_t [NUM_SLICES-1:0] sl_rspd_flit,
    input logic         [NUM_SLICES-1:0] sl_rspd_credit,
    input logic         [NUM_SLICES-1:0] sl_datu_valid,
    input dat_up_flit_t [NUM_SLICES-1:0] sl_datu_flit,
    input logic         [NUM_SLICES-1:0] sl_datu_credit,
    input logic         [NUM_SLICES-1:0] sl_datd_valid,
    input dat_dn_flit_t [NUM_SLICES-1:0] sl_datd_flit,
    input logic         [NUM_SLICES-1:0] sl_datd_credit,

    // the split's own counts of the credits it holds toward each slice
    input logic [NUM_SLICES-1:0][$clog2(REQ_CREDITS+1)-1:0]    req_held_q,
    input logic [NUM_SLICES-1:0][$clog2(RSP_UP_CREDITS+1)-1:0] rspu_held_q,
    input logic [NUM_SLICES-1:0][$clog2(DAT_UP_CREDITS+1)-1:0] datu_held_q
);

  // Counts are 7 bits wide, so a count taken below zero wraps far above every bound below.
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned ORDER_DEPTH = 16;  // flits one path can hold, both ends together
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);

  typedef logic [COUNT_W-1:0] count_t;

  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  function automatic count_t step(input count_t count, input logic up, input logic down);
    return count + count_t'(up === 1'b1) - count_t'(down === 1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // ISOLATION
  // ---------------------------------------------------------------------------
  // Every count is held at its reset value while either slice fences the cluster. Pulses are counted
  // again from the first cycle with both fenced bits low, as from the first cycle out of reset.
  logic isolated;

  assign isolated = fenced != '0;

  logic restart;
  assign restart = !rst_n || isolated;

  // After a reopening the split credits a slice only once that slice has sent its first credit.
  logic                  reopened_q;
  logic [NUM_SLICES-1:0] slice_heard_q;
  logic [NUM_SLICES-1:0] slice_heard;

  assign slice_heard = slice_heard_q | sl_req_credit | sl_rspu_credit | sl_datu_credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reopened_q    <= 1'b0;
      slice_heard_q <= '0;
    end else if (isolated) begin
      reopened_q    <= 1'b1;
      slice_heard_q <= '0;
    end else begin
      slice_heard_q <= slice_heard;
    end
  end

  // ---------------------------------------------------------------------------
  // ROUTING OF EACH FLIT
  // ---------------------------------------------------------------------------
  count_t cl_req_held;  // REQ credits held by the cluster

  logic [NUM_SLICES-1:0] req_in;  // cluster REQ bound for each slice
  logic [NUM_SLICES-1:0] rspu_in;
  logic [NUM_SLICES-1:0] datu_in;
  logic [NUM_SLICES-1:0] snp_out;  // cluster flit taken from each slice
  logic [NUM_SLICES-1:0] rspd_out;
  logic [NUM_SLICES-1:0] datd_out;
  logic                  req_sent;  // REQ on a credit the cluster holds
  logic                  req_uncredited;  // REQ without one, to be dropped

  assign req_sent       = cl_req_valid && cl_req_held != '0;
  assign req_uncredited = cl_req_valid && cl_req_held == '0;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_route
    assign req_in[s]   = req_sent && slice_of(cl_req_flit.addr) == SLICE_W'(s);
    assign rspu_in[s]  = cl_rspu_valid && cl_rspu_slice == SLICE_W'(s);
    assign datu_in[s]  = cl_datu_valid && cl_datu_slice == SLICE_W'(s);
    assign snp_out[s]  = cl_snp_valid && cl_snp_slice == SLICE_W'(s);
    assign rspd_out[s] = cl_rspd_valid && cl_rspd_slice == SLICE_W'(s);
    assign datd_out[s] = cl_datd_valid && cl_datd_slice == SLICE_W'(s);
  end

  // ---------------------------------------------------------------------------
  // CREDITS ON THE CLUSTER SIDE
  // ---------------------------------------------------------------------------
  count_t cl_rspu_held;  // held by the cluster
  count_t cl_datu_held;
  count_t cl_snp_held;  // held by the split
  count_t cl_rspd_held;
  count_t cl_datd_held;

  always_ff @(posedge clk) begin
    if (restart) begin
      cl_req_held  <= '0;
      cl_rspu_held <= '0;
      cl_datu_held <= '0;
      cl_snp_held  <= '0;
      cl_rspd_held <= '0;
      cl_datd_held <= '0;
    end else begin
      cl_req_held  <= step(cl_req_held, cl_req_credit, req_sent);
      cl_rspu_held <= step(cl_rspu_held, cl_rspu_credit, cl_rspu_valid);
      cl_datu_held <= step(cl_datu_held, cl_datu_credit, cl_datu_valid);
      cl_snp_held  <= step(cl_snp_held, cl_snp_credit, cl_snp_valid);
      cl_rspd_held <= step(cl_rspd_held, cl_rspd_credit, cl_rspd_valid);
      cl_datd_held <= step(cl_datd_held, cl_datd_credit, cl_datd_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS AND FLITS IN FLIGHT ON THE SLICE SIDE
  // ---------------------------------------------------------------------------
  count_t [NUM_SLICES-1:0] up_req_held;  // held by the split toward the slice
  count_t [NUM_SLICES-1:0] up_rspu_held;
  count_t [NUM_SLICES-1:0] up_datu_held;
  count_t [NUM_SLICES-1:0] up_req_flight;  // taken from the cluster, not yet at the slice
  count_t [NUM_SLICES-1:0] up_rspu_flight;
  count_t [NUM_SLICES-1:0] up_datu_flight;
  count_t [NUM_SLICES-1:0] dn_snp_held;  // held by the slice
  count_t [NUM_SLICES-1:0] dn_rspd_held;
  count_t [NUM_SLICES-1:0] dn_datd_held;
  count_t [NUM_SLICES-1:0] dn_snp_flight;  // taken from the slice, not yet at the cluster
  count_t [NUM_SLICES-1:0] dn_rspd_flight;
  count_t [NUM_SLICES-1:0] dn_datd_flight;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_count
    always_ff @(posedge clk) begin
      if (restart) begin
        up_req_held[s]    <= '0;
        up_rspu_held[s]   <= '0;
        up_datu_held[s]   <= '0;
        up_req_flight[s]  <= '0;
        up_rspu_flight[s] <= '0;
        up_datu_flight[s] <= '0;
        dn_snp_held[s]    <= '0;
        dn_rspd_held[s]   <= '0;
        dn_datd_held[s]   <= '0;
        dn_snp_flight[s]  <= '0;
        dn_rspd_flight[s] <= '0;
        dn_datd_flight[s] <= '0;
      end else begin
        up_req_held[s]    <= step(up_req_held[s], sl_req_credit[s], sl_req_valid[s]);
        up_rspu_held[s]   <= step(up_rspu_held[s], sl_rspu_credit[s], sl_rspu_valid[s]);
        up_datu_held[s]   <= step(up_datu_held[s], sl_datu_credit[s], sl_datu_valid[s]);
        up_req_flight[s]  <= step(up_req_flight[s], req_in[s], sl_req_valid[s]);
        up_rspu_flight[s] <= step(up_rspu_flight[s], rspu_in[s], sl_rspu_valid[s]);
        up_datu_flight[s] <= step(up_datu_flight[s], datu_in[s], sl_datu_valid[s]);
        dn_snp_held[s]    <= step(dn_snp_held[s], sl_snp_credit[s], sl_snp_valid[s]);
        dn_rspd_held[s]   <= step(dn_rspd_held[s], sl_rspd_credit[s], sl_rspd_valid[s]);
        dn_datd_held[s]   <= step(dn_datd_held[s], sl_datd_credit[s], sl_datd_valid[s]);
        dn_snp_flight[s]  <= step(dn_snp_flight[s], sl_snp_valid[s], snp_out[s]);
        dn_rspd_flight[s] <= step(dn_rspd_flight[s], sl_rspd_valid[s], rspd_out[s]);
        dn_datd_flight[s] <= step(dn_datd_flight[s], sl_datd_valid[s], datd_out[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DAT DOWN MESSAGE ON THE CLUSTER SIDE
  // ---------------------------------------------------------------------------
  logic              datd_open_q;  // a CompData has started and not ended
  logic              datd_slice_q;
  logic [ TRK_W-1:0] datd_htid_q;
  logic [BEAT_W-1:0] datd_beat_q;

  always_ff @(posedge clk) begin
    if (restart) begin
      datd_open_q  <= 1'b0;
      datd_slice_q <= 1'b0;
      datd_htid_q  <= '0;
      datd_beat_q  <= '0;
    end else if (cl_datd_valid) begin
      datd_open_q  <= cl_datd_flit.opcode == DATD_COMP_DATA && cl_datd_flit.beat != BEAT_W'(BEATS - 1);
      datd_slice_q <= cl_datd_slice;
      datd_htid_q  <= cl_datd_flit.htid;
      datd_beat_q  <= cl_datd_flit.beat;
    end
  end

  // ---------------------------------------------------------------------------
  // ORDER OF EACH PATH
  // ---------------------------------------------------------------------------
  // Don't-care fields may be X on both ends, so the flits are compared with ===.
  // One register file a path holds the flits between the two ends. A flit taken out must be the oldest
  // one put in, unchanged, so a duplicate, a reorder or a wrong slice is seen at once. A loss shows as a
  // count that never returns to zero, which the testbench checks once traffic stops.
  req_flit_t    [NUM_SLICES-1:0][ORDER_DEPTH-1:0] req_order;
  rsp_up_flit_t [NUM_SLICES-1:0][ORDER_DEPTH-1:0] rspu_order;
  dat_up_flit_t [NUM_SLICES-1:0][ORDER_DEPTH-1:0] datu_order;
  snp_flit_t    [NUM_SLICES-1:0][ORDER_DEPTH-1:0] snp_order;
  rsp_dn_flit_t [NUM_SLICES-1:0][ORDER_DEPTH-1:0] rspd_order;
  dat_dn_flit_t [NUM_SLICES-1:0][ORDER_DEPTH-1:0] datd_order;

  logic [NUM_SLICES-1:0][ORDER_W-1:0] req_head;
  logic [NUM_SLICES-1:0][ORDER_W-1:0] rspu_head;
  logic [NUM_SLICES-1:0][ORDER_W-1:0] datu_head;
  logic [NUM_SLICES-1:0][ORDER_W-1:0] snp_head;
  logic [NUM_SLICES-1:0][ORDER_W-1:0] rspd_head;
  logic [NUM_SLICES-1:0][ORDER_W-1:0] datd_head;

  logic [NUM_SLICES-1:0] req_match;
  logic [NUM_SLICES-1:0] rspu_match;
  logic [NUM_SLICES-1:0] datu_match;
  logic [NUM_SLICES-1:0] snp_match;
  logic [NUM_SLICES-1:0] rspd_match;
  logic [NUM_SLICES-1:0] datd_match;

  // the entry after the last one held
  function automatic logic [ORDER_W-1:0] tail(input logic [ORDER_W-1:0] head, input count_t flight);
    return head + ORDER_W'(flight);
  endfunction

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_order
    assign req_match[s] = up_req_flight[s] != '0 ? sl_req_flit[s] === req_order[s][req_head[s]] :
                          sl_req_flit[s] === cl_req_flit;
    assign rspu_match[s] = up_rspu_flight[s] != '0 ? sl_rspu_flit[s] === rspu_order[s][rspu_head[s]] :
                           sl_rspu_flit[s] === cl_rspu_flit;
    assign datu_match[s] = up_datu_flight[s] != '0 ? sl_datu_flit[s] === datu_order[s][datu_head[s]] :
                           sl_datu_flit[s] === cl_datu_flit;
    assign snp_match[s] = dn_snp_flight[s] != '0 ? cl_snp_flit === snp_order[s][snp_head[s]] :
                          cl_snp_flit === sl_snp_flit[s];
    assign rspd_match[s] = dn_rspd_flight[s] != '0 ? cl_rspd_flit === rspd_order[s][rspd_head[s]] :
                           cl_rspd_flit === sl_rspd_flit[s];
    assign datd_match[s] = dn_datd_flight[s] != '0 ? cl_datd_flit === datd_order[s][datd_head[s]] :
                           cl_datd_flit === sl_datd_flit[s];

    always_ff @(posedge clk) begin
      if (restart) begin
        req_head[s]  <= '0;
        rspu_head[s] <= '0;
        datu_head[s] <= '0;
        snp_head[s]  <= '0;
        rspd_head[s] <= '0;
        datd_head[s] <= '0;
      end else begin
        if (req_in[s]) req_order[s][tail(req_head[s], up_req_flight[s])] <= cl_req_flit;
        if (rspu_in[s]) rspu_order[s][tail(rspu_head[s], up_rspu_flight[s])] <= cl_rspu_flit;
        if (datu_in[s]) datu_order[s][tail(datu_head[s], up_datu_flight[s])] <= cl_datu_flit;
        if (sl_snp_valid[s]) snp_order[s][tail(snp_head[s], dn_snp_flight[s])] <= sl_snp_flit[s];
        if (sl_rspd_valid[s]) rspd_order[s][tail(rspd_head[s], dn_rspd_flight[s])] <= sl_rspd_flit[s];
        if (sl_datd_valid[s]) datd_order[s][tail(datd_head[s], dn_datd_flight[s])] <= sl_datd_flit[s];
        if (sl_req_valid[s]) req_head[s] <= req_head[s] + 1'b1;
        if (sl_rspu_valid[s]) rspu_head[s] <= rspu_head[s] + 1'b1;
        if (sl_datu_valid[s]) datu_head[s] <= datu_head[s] + 1'b1;
        if (snp_out[s]) snp_head[s] <= snp_head[s] + 1'b1;
        if (rspd_out[s]) rspd_head[s] <= rspd_head[s] + 1'b1;
        if (datd_out[s]) datd_head[s] <= datd_head[s] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RULES, ONE EXPRESSION EACH
  // ---------------------------------------------------------------------------
  logic no_x;
  logic credits_after_init;
  logic quiet_isolated;
  logic cl_up_buffers;
  logic cl_down_credit;
  logic cl_up_credit;
  logic datd_whole;
  logic datd_starts_at_zero;

  logic [NUM_SLICES-1:0] req_to_hash;
  logic [NUM_SLICES-1:0] up_credit;  // split sends to a slice only on a credit
  logic [NUM_SLICES-1:0] up_present;  // nothing reaches a slice that the cluster did not send
  logic [NUM_SLICES-1:0] up_order;
  logic [NUM_SLICES-1:0] dn_buffers;  // split never promises a slice more than it can hold
  logic [NUM_SLICES-1:0] dn_credit;  // slice sends only on a credit
  logic [NUM_SLICES-1:0] dn_present;
  logic [NUM_SLICES-1:0] dn_order;
  logic [NUM_SLICES-1:0] dn_credit_after_slice;
  logic [NUM_SLICES-1:0] up_held_bounded;  // never more credits than the slice's queue, DR-19
  logic [NUM_SLICES-1:0] up_held_exact;  // the split's count is what the slice gave since the link opened
  logic [NUM_SLICES-1:0] req_bypass;  // a credited REQ with nothing ahead leaves at once
  logic                  req_dropped;

  assign no_x = !$isunknown(
      {
        cl_req_credit,
        cl_snp_valid,
        cl_rspu_credit,
        cl_rspd_valid,
        cl_datu_credit,
        cl_datd_valid,
        sl_req_valid,
        sl_snp_credit,
        sl_rspu_valid,
        sl_rspd_credit,
        sl_datu_valid,
        sl_datd_credit
      }
  );

  assign credits_after_init = init_done || !(cl_req_credit || cl_rspu_credit || cl_datu_credit);

  assign quiet_isolated = !isolated ||
                          !(cl_req_credit || cl_rspu_credit || cl_datu_credit ||
                            cl_snp_valid || cl_rspd_valid || cl_datd_valid ||
                            sl_req_valid != '0 || sl_rspu_valid != '0 || sl_datu_valid != '0);

  // credits the cluster holds plus the flits it sent and the split still holds
  assign cl_up_buffers = isolated ||
      (cl_req_held + up_req_flight[0] + up_req_flight[NUM_SLICES-1] <= count_t'(REQ_CREDITS) &&
       cl_rspu_held + up_rspu_flight[0] + up_rspu_flight[NUM_SLICES-1] <= count_t'(RSP_UP_CREDITS) &&
       cl_datu_held + up_datu_flight[0] + up_datu_flight[NUM_SLICES-1] <= count_t'(DAT_UP_CREDITS));

  assign cl_down_credit = isolated ||
      ((!cl_snp_valid || cl_snp_held != '0) && (!cl_rspd_valid || cl_rspd_held != '0) &&
       (!cl_datd_valid || cl_datd_held != '0));

  // The cluster's own rule, kept to tell its faults from the split's. A REQ without a credit is left out
  // because the split must drop it.
  assign cl_up_credit = isolated ||
      ((!cl_rspu_valid || cl_rspu_held != '0) && (!cl_datu_valid || cl_datu_held != '0));

  assign req_dropped = isolated || !req_uncredited ||
      !(sl_req_valid[slice_of(cl_req_flit.addr)] && up_req_flight[slice_of(cl_req_flit.addr)] == '0);

  assign datd_whole = isolated || !cl_datd_valid || !datd_open_q ||
      (cl_datd_slice == datd_slice_q && cl_datd_flit.opcode == DATD_COMP_DATA &&
       cl_datd_flit.htid == datd_htid_q && cl_datd_flit.beat == datd_beat_q + 1'b1);

  assign datd_starts_at_zero = isolated || !cl_datd_valid || datd_open_q || cl_datd_flit.beat == '0;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rule
    assign req_to_hash[s] = !sl_req_valid[s] || slice_of(sl_req_flit[s].addr) == SLICE_W'(s);
    assign up_credit[s] = isolated ||
        ((!sl_req_valid[s] || up_req_held[s] != '0) && (!sl_rspu_valid[s] || up_rspu_held[s] != '0) &&
         (!sl_datu_valid[s] || up_datu_held[s] != '0));
    assign up_present[s] = isolated ||
        ((!sl_req_valid[s] || up_req_flight[s] != '0 || req_in[s]) &&
         (!sl_rspu_valid[s] || up_rspu_flight[s] != '0 || rspu_in[s]) &&
         (!sl_datu_valid[s] || up_datu_flight[s] != '0 || datu_in[s]));
    assign up_order[s] = isolated ||
        ((!sl_req_valid[s] || req_match[s]) && (!sl_rspu_valid[s] || rspu_match[s]) &&
         (!sl_datu_valid[s] || datu_match[s]));
    assign dn_buffers[s] = isolated ||
        (dn_snp_held[s] + dn_snp_flight[s] <= count_t'(DOWN_BUFFERS) &&
         dn_rspd_held[s] + dn_rspd_flight[s] <= count_t'(DOWN_BUFFERS) &&
         dn_datd_held[s] + dn_datd_flight[s] <= count_t'(DOWN_BUFFERS));
    assign dn_credit[s] = isolated ||
        ((!sl_snp_valid[s] || dn_snp_held[s] != '0) && (!sl_rspd_valid[s] || dn_rspd_held[s] != '0) &&
         (!sl_datd_valid[s] || dn_datd_held[s] != '0));
    assign dn_present[s] = isolated ||
        ((!snp_out[s] || dn_snp_flight[s] != '0 || sl_snp_valid[s]) &&
         (!rspd_out[s] || dn_rspd_flight[s] != '0 || sl_rspd_valid[s]) &&
         (!datd_out[s] || dn_datd_flight[s] != '0 || sl_datd_valid[s]));
    assign dn_credit_after_slice[s] = isolated || !reopened_q || slice_heard[s] ||
        !(sl_snp_credit[s] || sl_rspd_credit[s] || sl_datd_credit[s]);
    assign up_held_bounded[s] = isolated ||
        (count_t'(req_held_q[s]) <= count_t'(REQ_CREDITS) &&
         count_t'(rspu_held_q[s]) <= count_t'(RSP_UP_CREDITS) &&
         count_t'(datu_held_q[s]) <= count_t'(DAT_UP_CREDITS) && up_req_held[s] <= count_t'(REQ_CREDITS) &&
         up_rspu_held[s] <= count_t'(RSP_UP_CREDITS) && up_datu_held[s] <= count_t'(DAT_UP_CREDITS));
    assign up_held_exact[s] = isolated ||
        (count_t'(req_held_q[s]) == up_req_held[s] && count_t'(rspu_held_q[s]) == up_rspu_held[s] &&
         count_t'(datu_held_q[s]) == up_datu_held[s]);
    assign req_bypass[s] = isolated || up_req_held[s] == '0 || (up_req_flight[s] == '0 && !req_in[s]) ||
        sl_req_valid[s];
    assign dn_order[s] = isolated ||
        ((!snp_out[s] || snp_match[s]) && (!rspd_out[s] || rspd_match[s]) &&
         (!datd_out[s] || datd_match[s]));
  end

  // ---------------------------------------------------------------------------
  // ASSERTIONS
  // ---------------------------------------------------------------------------
  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) no_x)
  else failed("a_no_x");
  a_credits_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) credits_after_init)
  else failed("a_credits_after_init");
  a_quiet_isolated :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_isolated)
  else failed("a_quiet_isolated");
  a_cl_up_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) cl_up_buffers)
  else failed("a_cl_up_buffers");
  a_cl_down_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cl_down_credit)
  else failed("a_cl_down_credit");
  a_cl_up_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cl_up_credit)
  else failed("a_cl_up_credit (cluster side)");
  a_datd_whole :
  assert property (@(posedge clk) disable iff (!rst_n) datd_whole)
  else failed("a_datd_whole");
  a_datd_starts_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) datd_starts_at_zero)
  else failed("a_datd_starts_at_zero");
  a_req_to_hash :
  assert property (@(posedge clk) disable iff (!rst_n) &req_to_hash)
  else failed("a_req_to_hash");
  a_up_credit :
  assert property (@(posedge clk) disable iff (!rst_n) &up_credit)
  else failed("a_up_credit");
  a_up_present :
  assert property (@(posedge clk) disable iff (!rst_n) &up_present)
  else failed("a_up_present");
  a_up_order :
  assert property (@(posedge clk) disable iff (!rst_n) &up_order)
  else failed("a_up_order");
  a_dn_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) &dn_buffers)
  else failed("a_dn_buffers");
  a_dn_credit :
  assert property (@(posedge clk) disable iff (!rst_n) &dn_credit)
  else failed("a_dn_credit (slice side)");
  a_dn_present :
  assert property (@(posedge clk) disable iff (!rst_n) &dn_present)
  else failed("a_dn_present");
  a_dn_order :
  assert property (@(posedge clk) disable iff (!rst_n) &dn_order)
  else failed("a_dn_order");
  a_dn_credit_after_slice :
  assert property (@(posedge clk) disable iff (!rst_n) &dn_credit_after_slice)
  else failed("a_dn_credit_after_slice");
  a_up_held_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) &up_held_bounded)
  else failed("a_up_held_bounded");
  a_up_held_exact :
  assert property (@(posedge clk) disable iff (!rst_n) &up_held_exact)
  else failed("a_up_held_exact");
  a_req_bypass :
  assert property (@(posedge clk) disable iff (!rst_n) &req_bypass)
  else failed("a_req_bypass");
  a_req_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) req_dropped)
  else failed("a_req_dropped");

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  // The merge order is counted when a flit or message of one slice leaves while the other slice has
  // one waiting in the split and that one leaves next.
  logic               isolated_q;
  logic               req_prev_q;  // a REQ in the cycle before
  logic [SLICE_W-1:0] req_prev_slice_q;
  logic [SLICE_W-1:0] snp_last_q;  // slice of the last flit to the cluster
  logic               snp_passed_q;  // the other slice waited as it left
  logic [SLICE_W-1:0] rspd_last_q;
  logic               rspd_passed_q;
  logic [SLICE_W-1:0] datd_last_q;  // slice of the last whole message
  logic               datd_passed_q;
  logic               datd_end;

  assign datd_end = cl_datd_flit.opcode != DATD_COMP_DATA || cl_datd_flit.beat == BEAT_W'(BEATS - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      isolated_q <= 1'b0;
      req_prev_q <= 1'b0;
    end else begin
      isolated_q       <= isolated;
      req_prev_q       <= cl_req_valid && !isolated;
      req_prev_slice_q <= slice_of(cl_req_flit.addr);
    end
  end

  always_ff @(posedge clk) begin
    if (restart) begin
      snp_passed_q  <= 1'b0;
      rspd_passed_q <= 1'b0;
      datd_passed_q <= 1'b0;
    end else begin
      if (cl_snp_valid) begin
        snp_last_q   <= cl_snp_slice;
        snp_passed_q <= dn_snp_flight[NUM_SLICES-1-int'(cl_snp_slice)] != '0;
      end
      if (cl_rspd_valid) begin
        rspd_last_q   <= cl_rspd_slice;
        rspd_passed_q <= dn_rspd_flight[NUM_SLICES-1-int'(cl_rspd_slice)] != '0;
      end
      if (cl_datd_valid && datd_end) begin
        datd_last_q   <= cl_datd_slice;
        datd_passed_q <= dn_datd_flight[NUM_SLICES-1-int'(cl_datd_slice)] != '0;
      end
    end
  end

  // hash
  c_req_slice_0_then_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  req_prev_q && req_prev_slice_q == SLICE_W'(0) && req_in[1] && !isolated);
  c_req_slice_1_then_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  req_prev_q && req_prev_slice_q == SLICE_W'(1) && req_in[0] && !isolated);

  // downstream merges
  c_snp_merge_0_then_1 :
  cover property (@(posedge clk) disable iff (!rst_n) snp_out[1] && snp_last_q == SLICE_W'(0) && snp_passed_q);
  c_snp_merge_1_then_0 :
  cover property (@(posedge clk) disable iff (!rst_n) snp_out[0] && snp_last_q == SLICE_W'(1) && snp_passed_q);
  c_rspd_merge_0_then_1 :
  cover property (@(posedge clk) disable iff (!rst_n) rspd_out[1] && rspd_last_q == SLICE_W'(0) && rspd_passed_q);
  c_rspd_merge_1_then_0 :
  cover property (@(posedge clk) disable iff (!rst_n) rspd_out[0] && rspd_last_q == SLICE_W'(1) && rspd_passed_q);
  c_datd_merge_0_then_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  datd_out[1] && !datd_open_q && datd_last_q == SLICE_W'(0) && datd_passed_q);
  c_datd_merge_1_then_0 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  datd_out[0] && !datd_open_q && datd_last_q == SLICE_W'(1) && datd_passed_q);

  // bypass and drop
  c_req_bypass_0 :
  cover property (@(posedge clk) disable iff (!rst_n) sl_req_valid[0] && up_req_flight[0] == '0 && !isolated);
  c_req_bypass_1 :
  cover property (@(posedge clk) disable iff (!rst_n) sl_req_valid[1] && up_req_flight[1] == '0 && !isolated);
  c_req_behind_older :
  cover property (@(posedge clk) disable iff (!rst_n)
                  req_in[0] && up_req_flight[0] != '0 && up_req_held[0] != '0 && !isolated);
  c_req_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) req_uncredited && !isolated);

  // re-admission
  c_link_reopened :
  cover property (@(posedge clk) disable iff (!rst_n) isolated_q && !isolated);
  c_req_after_reopen :
  cover property (@(posedge clk) disable iff (!rst_n) reopened_q && !isolated && sl_req_valid != '0);

`ifdef FORMAL
  // the same rules as immediate assertions for a proof harness
  always_ff @(posedge clk) begin
    if (rst_n) begin
      p_no_x : assert (no_x);
      p_credits_after_init : assert (credits_after_init);
      p_quiet_isolated : assert (quiet_isolated);
      p_cl_up_buffers : assert (cl_up_buffers);
      p_cl_down_credit : assert (cl_down_credit);
      p_datd_whole : assert (datd_whole);
      p_datd_starts_at_zero : assert (datd_starts_at_zero);
      p_req_to_hash : assert (&req_to_hash);
      p_up_credit : assert (&up_credit);
      p_up_present : assert (&up_present);
      p_up_order : assert (&up_order);
      p_dn_buffers : assert (&dn_buffers);
      p_dn_present : assert (&dn_present);
      p_dn_order : assert (&dn_order);
      p_dn_credit_after_slice : assert (&dn_credit_after_slice);
      p_up_held_bounded : assert (&up_held_bounded);
      p_up_held_exact : assert (&up_held_exact);
      p_req_bypass : assert (&req_bypass);
      p_req_dropped : assert (req_dropped);
    end
  end
`endif

endmodule
