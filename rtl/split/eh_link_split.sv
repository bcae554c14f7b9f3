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

  localparam int unsigned SNP_W = $bits(snp_flit_t);
  localparam int unsigned RSP_DN_W = $bits(rsp_dn_flit_t);
  localparam int unsigned DAT_DN_W = $bits(dat_dn_flit_t);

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
  // REQ BUFFER
  // ---------------------------------------------------------------------------
  // The entries are shared by both slices and kept in arrival order, so each slice takes its own
  // oldest entry and a slice without credits holds up only its own requests.
  req_flit_t [REQ_CREDITS-1:0]                  req_entry_q;
  logic      [REQ_CREDITS-1:0]                  req_valid_q;
  logic      [REQ_CREDITS-1:0][    SLICE_W-1:0] req_slice_q;
  logic      [REQ_CREDITS-1:0]                  req_enter;  // entry written this cycle
  logic      [REQ_CREDITS-1:0][REQ_CREDITS-1:0] req_older;
  logic      [ NUM_SLICES-1:0][REQ_CREDITS-1:0] req_mine;
  logic      [ NUM_SLICES-1:0][REQ_CREDITS-1:0] req_oldest;
  logic      [ NUM_SLICES-1:0]                  req_send;
  logic      [REQ_CREDITS-1:0]                  req_leave;
  logic      [ NUM_SLICES-1:0][  REQ_CNT_W-1:0] req_held_q;  // credits of each slice's REQ queue

  assign req_enter = (cl_req_valid && !closed) ? (~req_valid_q & (req_valid_q + 1'b1)) : '0;

  eh_age_matrix #(
      .NUM(REQ_CREDITS)
  ) u_req_age (
      .clk  (clk),
      .rst_n(rst_n),
      .enter(req_enter),
      .older(req_older)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_req_pick
    always_comb begin
      for (int e = 0; e < REQ_CREDITS; e++) begin
        req_mine[s][e] = req_valid_q[e] && (req_slice_q[e] == SLICE_W'(s));
      end
    end

    eh_oldest_pick #(
        .NUM(REQ_CREDITS)
    ) u_pick (
        .request(req_mine[s]),
        .older  (req_older),
        .grant  (req_oldest[s])
    );

    always_comb begin
      sl_req_flit[s] = '0;
      for (int e = 0; e < REQ_CREDITS; e++) begin
        if (req_oldest[s][e]) begin
          sl_req_flit[s] = sl_req_flit[s] | req_entry_q[e];
        end
      end
    end

    assign req_send[s]     = (req_mine[s] != '0) && (req_held_q[s] != '0) && !closed;
    assign sl_req_valid[s] = req_send[s];
  end

  always_comb begin
    req_leave = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (req_send[s]) begin
        req_leave = req_leave | req_oldest[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= '0;
    end else if (closed) begin
      req_valid_q <= '0;
    end else begin
      req_valid_q <= (req_valid_q & ~req_leave) | req_enter;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < REQ_CREDITS; e++) begin
      if (req_enter[e]) begin
        req_entry_q[e] <= cl_req_flit;
        req_slice_q[e] <= slice_of(cl_req_flit.addr);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RSP UP BUFFER
  // ---------------------------------------------------------------------------
  rsp_up_flit_t [RSP_UP_CREDITS-1:0]                     rspu_entry_q;
  logic         [RSP_UP_CREDITS-1:0]                     rspu_valid_q;
  logic         [RSP_UP_CREDITS-1:0][       SLICE_W-1:0] rspu_slice_q;
  logic         [RSP_UP_CREDITS-1:0]                     rspu_enter;
  logic         [RSP_UP_CREDITS-1:0][RSP_UP_CREDITS-1:0] rspu_older;
  logic         [    NUM_SLICES-1:0][RSP_UP_CREDITS-1:0] rspu_mine;
  logic         [    NUM_SLICES-1:0][RSP_UP_CREDITS-1:0] rspu_oldest;
  logic         [    NUM_SLICES-1:0]                     rspu_send;
  logic         [RSP_UP_CREDITS-1:0]                     rspu_leave;
  logic         [    NUM_SLICES-1:0][  RSP_UP_CNT_W-1:0] rspu_held_q;

  assign rspu_enter = (cl_rspu_valid && !closed) ? (~rspu_valid_q & (rspu_valid_q + 1'b1)) : '0;

  eh_age_matrix #(
      .NUM(RSP_UP_CREDITS)
  ) u_rspu_age (
      .clk  (clk),
      .rst_n(rst_n),
      .enter(rspu_enter),
      .older(rspu_older)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rspu_pick
    always_comb begin
      for (int e = 0; e < RSP_UP_CREDITS; e++) begin
        rspu_mine[s][e] = rspu_valid_q[e] && (rspu_slice_q[e] == SLICE_W'(s));
      end
    end

    eh_oldest_pick #(
        .NUM(RSP_UP_CREDITS)
    ) u_pick (
        .request(rspu_mine[s]),
        .older  (rspu_older),
        .grant  (rspu_oldest[s])
    );

    always_comb begin
      sl_rspu_flit[s] = '0;
      for (int e = 0; e < RSP_UP_CREDITS; e++) begin
        if (rspu_oldest[s][e]) begin
          sl_rspu_flit[s] = sl_rspu_flit[s] | rspu_entry_q[e];
        end
      end
    end

    assign rspu_send[s]     = (rspu_mine[s] != '0) && (rspu_held_q[s] != '0) && !closed;
    assign sl_rspu_valid[s] = rspu_send[s];
  end

  always_comb begin
    rspu_leave = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (rspu_send[s]) begin
        rspu_leave = rspu_leave | rspu_oldest[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rspu_valid_q <= '0;
    end else if (closed) begin
      rspu_valid_q <= '0;
    end else begin
      rspu_valid_q <= (rspu_valid_q & ~rspu_leave) | rspu_enter;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < RSP_UP_CREDITS; e++) begin
      if (rspu_enter[e]) begin
        rspu_entry_q[e] <= cl_rspu_flit;
        rspu_slice_q[e] <= cl_rspu_slice;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // DAT UP BUFFER
  // ---------------------------------------------------------------------------
  // Arrival order per slice keeps the beats of each message in order. Beats of different messages
  // may interleave on the way to a slice, as they may on the link.
  dat_up_flit_t [DAT_UP_CREDITS-1:0]                     datu_entry_q;
  logic         [DAT_UP_CREDITS-1:0]                     datu_valid_q;
  logic         [DAT_UP_CREDITS-1:0][       SLICE_W-1:0] datu_slice_q;
  logic         [DAT_UP_CREDITS-1:0]                     datu_enter;
  logic         [DAT_UP_CREDITS-1:0][DAT_UP_CREDITS-1:0] datu_older;
  logic         [    NUM_SLICES-1:0][DAT_UP_CREDITS-1:0] datu_mine;
  logic         [    NUM_SLICES-1:0][DAT_UP_CREDITS-1:0] datu_oldest;
  logic         [    NUM_SLICES-1:0]                     datu_send;
  logic         [DAT_UP_CREDITS-1:0]                     datu_leave;
  logic         [    NUM_SLICES-1:0][  DAT_UP_CNT_W-1:0] datu_held_q;

  assign datu_enter = (cl_datu_valid && !closed) ? (~datu_valid_q & (datu_valid_q + 1'b1)) : '0;

  eh_age_matrix #(
      .NUM(DAT_UP_CREDITS)
  ) u_datu_age (
      .clk  (clk),
      .rst_n(rst_n),
      .enter(datu_enter),
      .older(datu_older)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_datu_pick
    always_comb begin
      for (int e = 0; e < DAT_UP_CREDITS; e++) begin
        datu_mine[s][e] = datu_valid_q[e] && (datu_slice_q[e] == SLICE_W'(s));
      end
    end

    eh_oldest_pick #(
        .NUM(DAT_UP_CREDITS)
    ) u_pick (
        .request(datu_mine[s]),
        .older  (datu_older),
        .grant  (datu_oldest[s])
    );

    always_comb begin
      sl_datu_flit[s] = '0;
      for (int e = 0; e < DAT_UP_CREDITS; e++) begin
        if (datu_oldest[s][e]) begin
          sl_datu_flit[s] = sl_datu_flit[s] | datu_entry_q[e];
        end
      end
    end

    assign datu_send[s]     = (datu_mine[s] != '0) && (datu_held_q[s] != '0) && !closed;
    assign sl_datu_valid[s] = datu_send[s];
  end

  always_comb begin
    datu_leave = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (datu_send[s]) begin
        datu_leave = datu_leave | datu_oldest[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      datu_valid_q <= '0;
    end else if (closed) begin
      datu_valid_q <= '0;
    end else begin
      datu_valid_q <= (datu_valid_q & ~datu_leave) | datu_enter;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DAT_UP_CREDITS; e++) begin
      if (datu_enter[e]) begin
        datu_entry_q[e] <= cl_datu_flit;
        datu_slice_q[e] <= cl_datu_slice;
      end
    end
  end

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
        req_held_q[s] <= req_held_q[s] + REQ_CNT_W'(sl_req_credit[s]) - REQ_CNT_W'(req_send[s]);
        rspu_held_q[s] <= rspu_held_q[s] + RSP_UP_CNT_W'(sl_rspu_credit[s]) -
            RSP_UP_CNT_W'(rspu_send[s]);
        datu_held_q[s] <= datu_held_q[s] + DAT_UP_CNT_W'(sl_datu_credit[s]) -
            DAT_UP_CNT_W'(datu_send[s]);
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

  assign req_freed      = REQ_CNT_W'($countones(req_send));
  assign rspu_freed     = RSP_UP_CNT_W'($countones(rspu_send));
  assign datu_freed     = DAT_UP_CNT_W'($countones(datu_send));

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
  // SNP MERGE
  // ---------------------------------------------------------------------------
  // A closed link empties its FIFOs one entry a cycle, long before any re-admission can follow.
  logic [NUM_SLICES-1:0]                snp_empty;
  logic [NUM_SLICES-1:0][    SNP_W-1:0] snp_head;
  logic [NUM_SLICES-1:0]                snp_turn;
  logic                                 snp_any;
  logic [   SLICE_W-1:0]                snp_index;
  logic [NUM_SLICES-1:0]                snp_freed;  // sent to the cluster
  logic [  CREDIT_W-1:0]                snp_room_q;  // the cluster's SNP credits held
  logic [NUM_SLICES-1:0][SNP_CNT_W-1:0] snp_owed_q;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_snp_fifo
    eh_fifo #(
        .WIDTH(SNP_W),
        .DEPTH(SNP_DEPTH)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (sl_snp_valid[s] && !closed),
        .wdata(sl_snp_flit[s]),
        .pop  (snp_freed[s] || (closed && !snp_empty[s])),
        .rdata(snp_head[s]),
        .empty(snp_empty[s]),
        .full (),
        .count()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  eh_rr_arb #(
      .N(NUM_SLICES)
  ) u_snp_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (~snp_empty),
      .accept(cl_snp_valid),
      .any   (snp_any),
      .grant (snp_turn),
      .index (snp_index)
  );

  assign cl_snp_valid = snp_any && (snp_room_q != '0) && !closed;
  assign cl_snp_flit  = snp_flit_t'(snp_head[snp_index]);
  assign cl_snp_slice = snp_index;
  assign snp_freed    = cl_snp_valid ? snp_turn : '0;

  // ---------------------------------------------------------------------------
  // RSP DOWN MERGE
  // ---------------------------------------------------------------------------
  logic [NUM_SLICES-1:0]                   rspd_empty;
  logic [NUM_SLICES-1:0][    RSP_DN_W-1:0] rspd_head;
  logic [NUM_SLICES-1:0]                   rspd_turn;
  logic                                    rspd_any;
  logic [   SLICE_W-1:0]                   rspd_index;
  logic [NUM_SLICES-1:0]                   rspd_freed;
  logic [  CREDIT_W-1:0]                   rspd_room_q;
  logic [NUM_SLICES-1:0][RSP_DN_CNT_W-1:0] rspd_owed_q;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rspd_fifo
    eh_fifo #(
        .WIDTH(RSP_DN_W),
        .DEPTH(RSP_DN_DEPTH)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (sl_rspd_valid[s] && !closed),
        .wdata(sl_rspd_flit[s]),
        .pop  (rspd_freed[s] || (closed && !rspd_empty[s])),
        .rdata(rspd_head[s]),
        .empty(rspd_empty[s]),
        .full (),
        .count()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  eh_rr_arb #(
      .N(NUM_SLICES)
  ) u_rspd_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (~rspd_empty),
      .accept(cl_rspd_valid),
      .any   (rspd_any),
      .grant (rspd_turn),
      .index (rspd_index)
  );

  assign cl_rspd_valid = rspd_any && (rspd_room_q != '0) && !closed;
  assign cl_rspd_flit  = rsp_dn_flit_t'(rspd_head[rspd_index]);
  assign cl_rspd_slice = rspd_index;
  assign rspd_freed    = cl_rspd_valid ? rspd_turn : '0;

  // ---------------------------------------------------------------------------
  // DAT DOWN MERGE
  // ---------------------------------------------------------------------------
  // The merge stays with one slice from the first beat of a message to its last.
  logic [NUM_SLICES-1:0]                   datd_empty;
  logic [NUM_SLICES-1:0][    DAT_DN_W-1:0] datd_head;
  logic [NUM_SLICES-1:0]                   datd_ready;
  logic [NUM_SLICES-1:0]                   datd_turn;
  logic                                    datd_any;
  logic [   SLICE_W-1:0]                   datd_index;
  logic [NUM_SLICES-1:0]                   datd_freed;
  logic                                    datd_last;
  logic                                    datd_busy_q;  // a message is part sent
  logic [   SLICE_W-1:0]                   datd_owner_q;
  logic [  CREDIT_W-1:0]                   datd_room_q;
  logic [NUM_SLICES-1:0][DAT_DN_CNT_W-1:0] datd_owed_q;

  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_datd_fifo
    eh_fifo #(
        .WIDTH(DAT_DN_W),
        .DEPTH(DAT_DN_DEPTH)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (sl_datd_valid[s] && !closed),
        .wdata(sl_datd_flit[s]),
        .pop  (datd_freed[s] || (closed && !datd_empty[s])),
        .rdata(datd_head[s]),
        .empty(datd_empty[s]),
        .full (),
        .count()
    );

    assign datd_ready[s] = !datd_empty[s] && (!datd_busy_q || (datd_owner_q == SLICE_W'(s)));
  end
  /* verilator lint_on PINCONNECTEMPTY */

  eh_rr_arb #(
      .N(NUM_SLICES)
  ) u_datd_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (datd_ready),
      .accept(cl_datd_valid),
      .any   (datd_any),
      .grant (datd_turn),
      .index (datd_index)
  );

  assign cl_datd_valid = datd_any && (datd_room_q != '0) && !closed;
  assign cl_datd_flit = dat_dn_flit_t'(datd_head[datd_index]);
  assign cl_datd_slice = datd_index;
  assign datd_freed = cl_datd_valid ? datd_turn : '0;
  assign datd_last     = (cl_datd_flit.opcode == DATD_ATOMIC_DATA) ||
      (cl_datd_flit.beat == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      datd_busy_q  <= 1'b0;
      datd_owner_q <= '0;
    end else if (closed) begin
      datd_busy_q <= 1'b0;
    end else if (cl_datd_valid) begin
      datd_busy_q  <= !datd_last;
      datd_owner_q <= datd_index;
    end
  end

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
