// Joins one cluster link to the two home slices.
module eh_link_split
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  init_done,  // every slice has initialized its filter
    input logic [NUM_SLICES-1:0] fenced,     // this cluster, as each slice sees it

    // CLUSTER SIDE
    input  logic      cl_req_valid,
    input  req_flit_t cl_req_flit,
    output logic      cl_req_credit,

    output logic      cl_snp_valid,
    output snp_flit_t cl_snp_flit,
    output logic      cl_snp_slice,  // top htid bit
    input  logic      cl_snp_credit,

    input  logic         cl_rspu_valid,
    input  rsp_up_flit_t cl_rspu_flit,
    input  logic         cl_rspu_slice,
    output logic         cl_rspu_credit,

    output logic         cl_rspd_valid,
    output rsp_dn_flit_t cl_rspd_flit,
    output logic         cl_rspd_slice,
    input  logic         cl_rspd_credit,

    input  logic         cl_datu_valid,
    input  dat_up_flit_t cl_datu_flit,
    input  logic         cl_datu_slice,
    output logic         cl_datu_credit,

    output logic         cl_datd_valid,
    output dat_dn_flit_t cl_datd_flit,
    output logic         cl_datd_slice,
    input  logic         cl_datd_credit,

    // SLICE SIDE
    output logic      [NUM_SLICES-1:0] sl_req_valid,
    output req_flit_t [NUM_SLICES-1:0] sl_req_flit,
    input  logic      [NUM_SLICES-1:0] sl_req_credit,

    input  logic      [NUM_SLICES-1:0] sl_snp_valid,
    input  snp_flit_t [NUM_SLICES-1:0] sl_snp_flit,
    output logic      [NUM_SLICES-1:0] sl_snp_credit,

    output logic         [NUM_SLICES-1:0] sl_rspu_valid,
    output rsp_up_flit_t [NUM_SLICES-1:0] sl_rspu_flit,
    input  logic         [NUM_SLICES-1:0] sl_rspu_credit,

    input  logic         [NUM_SLICES-1:0] sl_rspd_valid,
    input  rsp_dn_flit_t [NUM_SLICES-1:0] sl_rspd_flit,
    output logic         [NUM_SLICES-1:0] sl_rspd_credit,

    output logic         [NUM_SLICES-1:0] sl_datu_valid,
    output dat_up_flit_t [NUM_SLICES-1:0] sl_datu_flit,
    input  logic         [NUM_SLICES-1:0] sl_datu_credit,

    input  logic         [NUM_SLICES-1:0] sl_datd_valid,
    input  dat_dn_flit_t [NUM_SLICES-1:0] sl_datd_flit,
    output logic         [NUM_SLICES-1:0] sl_datd_credit
);

  localparam int unsigned REQ_CNT_W = $clog2(REQ_CREDITS + 1);
  localparam int unsigned RSP_UP_CNT_W = $clog2(RSP_UP_CREDITS + 1);
  localparam int unsigned DAT_UP_CNT_W = $clog2(DAT_UP_CREDITS + 1);

  localparam int unsigned SNP_DEPTH = 4;
  localparam int unsigned RSP_DN_DEPTH = 4;
  localparam int unsigned DAT_DN_DEPTH = 4;  // one CompData
  localparam int unsigned SNP_CNT_W = $clog2(SNP_DEPTH + 1);
  localparam int unsigned RSP_DN_CNT_W = $clog2(RSP_DN_DEPTH + 1);
  localparam int unsigned DAT_DN_CNT_W = $clog2(DAT_DN_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // LINK STATE
  // ---------------------------------------------------------------------------
  logic closed;  // either slice holds the cluster fenced
  logic closed_q;
  logic link_open;  // not closed, nor in the reopening cycle

  assign closed = |fenced;
  assign link_open = !closed && !closed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else begin
      closed_q <= closed;
    end
  end

  // ---------------------------------------------------------------------------
  // REQ CREDITS OF THE CLUSTER
  // ---------------------------------------------------------------------------
  // A REQ flit sent while the cluster holds no credit is dropped here and changes no count. Before the
  // first credit after reset or re-admission the cluster holds none.
  logic [REQ_CNT_W-1:0] req_given_q;  // REQ credits the cluster holds
  logic                 req_taken;

  assign req_taken = cl_req_valid && (req_given_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_given_q <= '0;
    end else if (closed) begin
      req_given_q <= '0;
    end else begin
      req_given_q <= req_given_q + REQ_CNT_W'(cl_req_credit) - REQ_CNT_W'(req_taken);
    end
  end

  // ---------------------------------------------------------------------------
  // UPSTREAM BUFFERS
  // ---------------------------------------------------------------------------
  // Each slice takes its own oldest entry, so a slice without credits holds up only its own flits.
  // Arrival order per slice keeps the beats of a DAT up message in order. Beats of different
  // messages may interleave on the way to a slice, as they may on the link. A request with a credit of
  // its slice and nothing of that slice ahead of it passes the REQ buffer in the cycle it arrives.
  logic [NUM_SLICES-1:0][   REQ_CNT_W-1:0] req_held_q;  // credits of each slice's REQ queue
  logic [NUM_SLICES-1:0]                   req_credited;
  logic [NUM_SLICES-1:0][RSP_UP_CNT_W-1:0] rspu_held_q;
  logic [NUM_SLICES-1:0]                   rspu_credited;
  logic [NUM_SLICES-1:0][DAT_UP_CNT_W-1:0] datu_held_q;
  logic [NUM_SLICES-1:0]                   datu_credited;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_up_credited
    assign req_credited[s]  = req_held_q[s] != '0;
    assign rspu_credited[s] = rspu_held_q[s] != '0;
    assign datu_credited[s] = datu_held_q[s] != '0;
  end

  eh_link_up_buffer #(
      .WIDTH ($bits(req_flit_t)),
      .DEPTH (REQ_CREDITS),
      .BYPASS(1'b1)
  ) u_req (
      .clk         (clk),
      .rst_n       (rst_n),
      .closed      (closed),
      .in_valid    (req_taken),
      .in_flit     (cl_req_flit),
      .in_slice    (slice_of(cl_req_flit.addr)),
      .out_credited(req_credited),
      .out_valid   (sl_req_valid),
      .out_flit    (sl_req_flit)
  );

  eh_link_up_buffer #(
      .WIDTH($bits(rsp_up_flit_t)),
      .DEPTH(RSP_UP_CREDITS)
  ) u_rspu (
      .clk         (clk),
      .rst_n       (rst_n),
      .closed      (closed),
      .in_valid    (cl_rspu_valid),
      .in_flit     (cl_rspu_flit),
      .in_slice    (cl_rspu_slice),
      .out_credited(rspu_credited),
      .out_valid   (sl_rspu_valid),
      .out_flit    (sl_rspu_flit)
  );

  eh_link_up_buffer #(
      .WIDTH($bits(dat_up_flit_t)),
      .DEPTH(DAT_UP_CREDITS)
  ) u_datu (
      .clk         (clk),
      .rst_n       (rst_n),
      .closed      (closed),
      .in_valid    (cl_datu_valid),
      .in_flit     (cl_datu_flit),
      .in_slice    (cl_datu_slice),
      .out_credited(datu_credited),
      .out_valid   (sl_datu_valid),
      .out_flit    (sl_datu_flit)
  );

  // ---------------------------------------------------------------------------
  // SLICE CREDITS HELD
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_held_q  <= '0;
      rspu_held_q <= '0;
      datu_held_q <= '0;
    end else if (closed) begin
      req_held_q  <= '0;
      rspu_held_q <= '0;
      datu_held_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        req_held_q[s] <= req_held_q[s] + REQ_CNT_W'(sl_req_credit[s]) - REQ_CNT_W'(sl_req_valid[s]);
        rspu_held_q[s] <= rspu_held_q[s] + RSP_UP_CNT_W'(sl_rspu_credit[s]) -
            RSP_UP_CNT_W'(sl_rspu_valid[s]);
        datu_held_q[s] <= datu_held_q[s] + DAT_UP_CNT_W'(sl_datu_credit[s]) -
            DAT_UP_CNT_W'(sl_datu_valid[s]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS TO THE CLUSTER
  // ---------------------------------------------------------------------------
  // Both slices can free an entry in one cycle, so freed entries are owed and go back one a cycle.
  // REQ credits leave straight from the count and the others from a register, and none leaves in
  // the reopening cycle. The cluster thus sees the one-slice timing after reset and re-admission.
  logic [   REQ_CNT_W-1:0] req_owed_q;
  logic [RSP_UP_CNT_W-1:0] rspu_owed_q;
  logic [DAT_UP_CNT_W-1:0] datu_owed_q;
  logic [   REQ_CNT_W-1:0] req_freed;
  logic [RSP_UP_CNT_W-1:0] rspu_freed;
  logic [DAT_UP_CNT_W-1:0] datu_freed;
  logic                    rspu_give;
  logic                    datu_give;
  logic                    rspu_credit_q;
  logic                    datu_credit_q;

  assign req_freed      = REQ_CNT_W'($countones(sl_req_valid));
  assign rspu_freed     = RSP_UP_CNT_W'($countones(sl_rspu_valid));
  assign datu_freed     = DAT_UP_CNT_W'($countones(sl_datu_valid));

  // A registered credit is held back in the first fenced cycle.
  assign cl_req_credit  = init_done && (req_owed_q != '0) && link_open;
  assign cl_rspu_credit = rspu_credit_q && !closed;
  assign cl_datu_credit = datu_credit_q && !closed;
  assign rspu_give      = init_done && (rspu_owed_q != '0) && link_open;
  assign datu_give      = init_done && (datu_owed_q != '0) && link_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_owed_q    <= REQ_CNT_W'(REQ_CREDITS);
      rspu_owed_q   <= RSP_UP_CNT_W'(RSP_UP_CREDITS);
      datu_owed_q   <= DAT_UP_CNT_W'(DAT_UP_CREDITS);
      rspu_credit_q <= 1'b0;
      datu_credit_q <= 1'b0;
    end else begin
      if (closed) begin
        req_owed_q  <= REQ_CNT_W'(REQ_CREDITS);
        rspu_owed_q <= RSP_UP_CNT_W'(RSP_UP_CREDITS);
        datu_owed_q <= DAT_UP_CNT_W'(DAT_UP_CREDITS);
      end else begin
        req_owed_q  <= req_owed_q + req_freed - REQ_CNT_W'(cl_req_credit);
        rspu_owed_q <= rspu_owed_q + rspu_freed - RSP_UP_CNT_W'(rspu_give);
        datu_owed_q <= datu_owed_q + datu_freed - DAT_UP_CNT_W'(datu_give);
      end
      rspu_credit_q <= rspu_give;
      datu_credit_q <= datu_give;
    end
  end

  // ---------------------------------------------------------------------------
  // DOWNSTREAM MERGES
  // ---------------------------------------------------------------------------
  logic [  CREDIT_W-1:0] snp_room_q;  // the cluster's SNP credits held
  logic [  CREDIT_W-1:0] rspd_room_q;
  logic [  CREDIT_W-1:0] datd_room_q;
  logic                  datd_last;
  logic [NUM_SLICES-1:0] snp_freed;  // sent to the cluster
  logic [NUM_SLICES-1:0] rspd_freed;
  logic [NUM_SLICES-1:0] datd_freed;

  eh_link_down_merge #(
      .WIDTH($bits(snp_flit_t)),
      .DEPTH(SNP_DEPTH)
  ) u_snp (
      .clk         (clk),
      .rst_n       (rst_n),
      .closed      (closed),
      .in_valid    (sl_snp_valid),
      .in_flit     (sl_snp_flit),
      .in_freed    (snp_freed),
      .out_credited(snp_room_q != '0),
      .out_last    (1'b1),
      .out_valid   (cl_snp_valid),
      .out_flit    (cl_snp_flit),
      .out_slice   (cl_snp_slice)
  );

  eh_link_down_merge #(
      .WIDTH($bits(rsp_dn_flit_t)),
      .DEPTH(RSP_DN_DEPTH)
  ) u_rspd (
      .clk         (clk),
      .rst_n       (rst_n),
      .closed      (closed),
      .in_valid    (sl_rspd_valid),
      .in_flit     (sl_rspd_flit),
      .in_freed    (rspd_freed),
      .out_credited(rspd_room_q != '0),
      .out_last    (1'b1),
      .out_valid   (cl_rspd_valid),
      .out_flit    (cl_rspd_flit),
      .out_slice   (cl_rspd_slice)
  );

  eh_link_down_merge #(
      .WIDTH($bits(dat_dn_flit_t)),
      .DEPTH(DAT_DN_DEPTH),
      .WHOLE(1'b1)
  ) u_datd (
      .clk         (clk),
      .rst_n       (rst_n),
      .closed      (closed),
      .in_valid    (sl_datd_valid),
      .in_flit     (sl_datd_flit),
      .in_freed    (datd_freed),
      .out_credited(datd_room_q != '0),
      .out_last    (datd_last),
      .out_valid   (cl_datd_valid),
      .out_flit    (cl_datd_flit),
      .out_slice   (cl_datd_slice)
  );

  assign datd_last = (cl_datd_flit.opcode == DATD_ATOMIC_DATA) ||
      (cl_datd_flit.beat == BEAT_W'(BEATS - 1));

  // ---------------------------------------------------------------------------
  // CLUSTER CREDITS HELD
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snp_room_q  <= '0;
      rspd_room_q <= '0;
      datd_room_q <= '0;
    end else if (closed) begin
      snp_room_q  <= '0;
      rspd_room_q <= '0;
      datd_room_q <= '0;
    end else begin
      snp_room_q  <= snp_room_q + CREDIT_W'(cl_snp_credit) - CREDIT_W'(cl_snp_valid);
      rspd_room_q <= rspd_room_q + CREDIT_W'(cl_rspd_credit) - CREDIT_W'(cl_rspd_valid);
      datd_room_q <= datd_room_q + CREDIT_W'(cl_datd_credit) - CREDIT_W'(cl_datd_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // CREDITS TO THE SLICES
  // ---------------------------------------------------------------------------
  // A slice counts these credits only from its restart after reset or re-admission, so they wait
  // for the slice's first credit, as a re-admitted cluster waits for the home's. A sent entry then
  // returns its credit in the same cycle, which lets one slice alone keep the link busy with four
  // entries.
  logic [NUM_SLICES-1:0] heard_q;  // a credit has come from the slice since the link opened
  logic [NUM_SLICES-1:0][SNP_CNT_W-1:0] snp_owed_q;
  logic [NUM_SLICES-1:0][RSP_DN_CNT_W-1:0] rspd_owed_q;
  logic [NUM_SLICES-1:0][DAT_DN_CNT_W-1:0] datd_owed_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_credit
    assign sl_snp_credit[s]  = heard_q[s] && ((snp_owed_q[s] != '0) || snp_freed[s]) && !closed;
    assign sl_rspd_credit[s] = heard_q[s] && ((rspd_owed_q[s] != '0) || rspd_freed[s]) && !closed;
    assign sl_datd_credit[s] = heard_q[s] && ((datd_owed_q[s] != '0) || datd_freed[s]) && !closed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        heard_q[s]     <= 1'b0;
        snp_owed_q[s]  <= SNP_CNT_W'(SNP_DEPTH);
        rspd_owed_q[s] <= RSP_DN_CNT_W'(RSP_DN_DEPTH);
        datd_owed_q[s] <= DAT_DN_CNT_W'(DAT_DN_DEPTH);
      end else if (closed) begin
        heard_q[s]     <= 1'b0;
        snp_owed_q[s]  <= SNP_CNT_W'(SNP_DEPTH);
        rspd_owed_q[s] <= RSP_DN_CNT_W'(RSP_DN_DEPTH);
        datd_owed_q[s] <= DAT_DN_CNT_W'(DAT_DN_DEPTH);
      end else begin
        heard_q[s] <= heard_q[s] || sl_req_credit[s] || sl_rspu_credit[s] || sl_datu_credit[s];
        snp_owed_q[s] <= snp_owed_q[s] + SNP_CNT_W'(snp_freed[s]) - SNP_CNT_W'(sl_snp_credit[s]);
        rspd_owed_q[s] <= rspd_owed_q[s] + RSP_DN_CNT_W'(rspd_freed[s]) -
            RSP_DN_CNT_W'(sl_rspd_credit[s]);
        datd_owed_q[s] <= datd_owed_q[s] + DAT_DN_CNT_W'(datd_freed[s]) -
            DAT_DN_CNT_W'(sl_datd_credit[s]);
      end
    end
  end

endmodule
