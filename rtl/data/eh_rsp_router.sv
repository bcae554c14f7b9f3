// Response router: accepts every upstream response and data beat and sends downstream messages per cluster.
module eh_rsp_router
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input logic clk,
    input logic rst_n,

    // CLUSTER LINKS
    input  logic         [NUM_CLUSTERS-1:0] cl_rspu_valid,
    input  rsp_up_flit_t [NUM_CLUSTERS-1:0] cl_rspu_flit,
    output logic         [NUM_CLUSTERS-1:0] cl_rspu_credit,
    input  logic         [NUM_CLUSTERS-1:0] cl_datu_valid,
    input  dat_up_flit_t [NUM_CLUSTERS-1:0] cl_datu_flit,
    output logic         [NUM_CLUSTERS-1:0] cl_datu_credit,
    output logic         [NUM_CLUSTERS-1:0] cl_rspd_valid,
    output rsp_dn_flit_t [NUM_CLUSTERS-1:0] cl_rspd_flit,
    input  logic         [NUM_CLUSTERS-1:0] cl_rspd_credit,
    output logic         [NUM_CLUSTERS-1:0] cl_datd_valid,
    output dat_dn_flit_t [NUM_CLUSTERS-1:0] cl_datd_flit,
    input  logic         [NUM_CLUSTERS-1:0] cl_datd_credit,

    // UNITS
    eh_alloc_if.init   init,
    eh_fence_if.router fence,
    eh_upev_if.router  up,
    eh_dnmsg_if.router dn,
    eh_dnmsg_if.router retry,
    eh_lb_wr_if.writer lbw0,
    eh_lb_wr_if.writer lbw1,
    eh_lb_rd_if.reader lbr
);

  localparam int unsigned CLUSTER_W = $clog2(MAX_CLUSTERS);
  localparam int unsigned IDX_W = (NUM_CLUSTERS > 1) ? $clog2(NUM_CLUSTERS) : 1;
  localparam int unsigned LANES = 2;

  // ---------------------------------------------------------------------------
  // PER-CLUSTER BUFFERS AND SENDERS
  // ---------------------------------------------------------------------------
  logic         [NUM_CLUSTERS-1:0]                   rsp_head_valid;
  rsp_up_flit_t [NUM_CLUSTERS-1:0]                   rsp_head;
  logic         [NUM_CLUSTERS-1:0]                   rsp_pop;
  logic         [NUM_CLUSTERS-1:0]                   dat_head_valid;
  dat_up_flit_t [NUM_CLUSTERS-1:0]                   dat_head;
  logic         [       LANES-1:0][NUM_CLUSTERS-1:0] lane_pop;

  logic         [NUM_CLUSTERS-1:0]                   eng_room;
  logic         [NUM_CLUSTERS-1:0]                   retry_room;
  logic         [NUM_CLUSTERS-1:0]                   rd_req;
  dat_dn_flit_t [NUM_CLUSTERS-1:0]                   rd_flit;
  logic         [NUM_CLUSTERS-1:0]                   rd_grant;
  logic         [NUM_CLUSTERS-1:0]                   ret_valid;
  dat_dn_flit_t                                      ret_flit;
  logic         [NUM_CLUSTERS-1:0]                   rsp_sent;
  logic         [NUM_CLUSTERS-1:0][       TRK_W-1:0] rsp_sent_trk;
  logic         [NUM_CLUSTERS-1:0]                   dat_sent;
  logic         [NUM_CLUSTERS-1:0][       TRK_W-1:0] dat_sent_trk;
  logic         [NUM_CLUSTERS-1:0]                   wait_expired;
  logic         [NUM_CLUSTERS-1:0][       TRK_W-1:0] wait_trk;
  logic         [NUM_CLUSTERS-1:0]                   fenced;

  assign fenced = fence.fenced[NUM_CLUSTERS-1:0];

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    eh_router_up u_up (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done     (init.init_done),
        .fenced        (fenced[c]),
        .readmit       (fence.readmit[c]),
        .rspu_valid    (cl_rspu_valid[c]),
        .rspu_flit     (cl_rspu_flit[c]),
        .rspu_credit   (cl_rspu_credit[c]),
        .datu_valid    (cl_datu_valid[c]),
        .datu_flit     (cl_datu_flit[c]),
        .datu_credit   (cl_datu_credit[c]),
        .rsp_head_valid(rsp_head_valid[c]),
        .rsp_head      (rsp_head[c]),
        .rsp_pop       (rsp_pop[c]),
        .dat_head_valid(dat_head_valid[c]),
        .dat_head      (dat_head[c]),
        .dat_pop       (lane_pop[0][c] || lane_pop[1][c])
    );

    eh_router_dn u_dn (
        .clk         (clk),
        .rst_n       (rst_n),
        .fenced      (fenced[c]),
        .tick        (fence.tick),
        .eng_push    (dn.valid && (dn.cluster == CLUSTER_W'(c)) && eng_room[c] && !fenced[c]),
        .eng_msg     (dn.msg),
        .eng_room    (eng_room[c]),
        .retry_push  (retry.valid && (retry.cluster == CLUSTER_W'(c)) && retry_room[c]),
        .retry_msg   (retry.msg),
        .retry_room  (retry_room[c]),
        .rd_req      (rd_req[c]),
        .rd_flit     (rd_flit[c]),
        .rd_grant    (rd_grant[c]),
        .ret_valid   (ret_valid[c]),
        .ret_flit    (ret_flit),
        .rspd_valid  (cl_rspd_valid[c]),
        .rspd_flit   (cl_rspd_flit[c]),
        .rspd_credit (cl_rspd_credit[c]),
        .datd_valid  (cl_datd_valid[c]),
        .datd_flit   (cl_datd_flit[c]),
        .datd_credit (cl_datd_credit[c]),
        .rsp_sent    (rsp_sent[c]),
        .rsp_sent_trk(rsp_sent_trk[c]),
        .dat_sent    (dat_sent[c]),
        .dat_sent_trk(dat_sent_trk[c]),
        .wait_expired(wait_expired[c]),
        .wait_trk    (wait_trk[c])
    );
  end

  // A fenced link always has room, so no tracker waits on it.
  assign dn.room    = MAX_CLUSTERS'(eng_room | fenced);
  assign retry.room = MAX_CLUSTERS'(retry_room);

  // ---------------------------------------------------------------------------
  // RSP UP DRAIN, one message a cycle
  // ---------------------------------------------------------------------------
  // The drained message is registered before it fans out to every tracker and the snoop unit.
  logic         [IDX_W-1:0] rsp_idx;
  logic                     rsp_any;
  rsp_up_flit_t             rsp_sel;

  eh_rr_arb #(
      .N      (NUM_CLUSTERS),
      .INDEX_W(IDX_W)
  ) u_rsp_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rsp_head_valid),
      .accept(1'b1),
      .grant (rsp_pop),
      .index (rsp_idx),
      .any   (rsp_any)
  );

  always_comb begin
    rsp_sel = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      rsp_sel = rsp_sel | (rsp_pop[c] ? rsp_head[c] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up.rsp_valid   <= 1'b0;
      up.rsp_cluster <= '0;
      up.rsp         <= '0;
    end else begin
      up.rsp_valid   <= rsp_any;
      up.rsp_cluster <= CLUSTER_W'(rsp_idx);
      up.rsp         <= rsp_sel;
    end
  end

  // ---------------------------------------------------------------------------
  // DAT UP DRAIN, lane 0 even trackers and lane 1 odd
  // ---------------------------------------------------------------------------
  logic         [LANES-1:0]            lane_valid;
  logic         [LANES-1:0]            lane_ready;
  logic         [LANES-1:0][IDX_W-1:0] lane_idx;
  dat_up_flit_t [LANES-1:0]            lane_flit;

  assign lane_ready[0] = lbw0.ready;
  assign lane_ready[1] = lbw1.ready;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [NUM_CLUSTERS-1:0] lane_req;
    logic [NUM_CLUSTERS-1:0] lane_grant;

    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_req
      assign lane_req[c] = dat_head_valid[c] && (dat_head[c].htid[0] == 1'(l));
    end

    eh_rr_arb #(
        .N      (NUM_CLUSTERS),
        .INDEX_W(IDX_W)
    ) u_lane_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .req   (lane_req),
        .accept(lane_ready[l]),
        .grant (lane_grant),
        .index (lane_idx[l]),
        .any   (lane_valid[l])
    );

    assign lane_pop[l] = lane_ready[l] ? lane_grant : '0;

    always_comb begin
      lane_flit[l] = '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        lane_flit[l] = lane_flit[l] | (lane_grant[c] ? dat_head[c] : '0);
      end
    end

    assign up.dat_valid[l]           = lane_valid[l] && lane_ready[l];
    assign up.dat_cluster[l]         = CLUSTER_W'(lane_idx[l]);
    assign up.dat_hdr[l].opcode      = lane_flit[l].opcode;
    assign up.dat_hdr[l].htid        = lane_flit[l].htid;
    assign up.dat_hdr[l].beat        = lane_flit[l].beat;
    assign up.dat_hdr[l].state       = lane_flit[l].state;
    assign up.dat_hdr[l].dirty       = lane_flit[l].dirty;
    assign up.dat_hdr[l].shared      = lane_flit[l].shared;
    assign up.dat_hdr[l].still_valid = lane_flit[l].still_valid;
    assign up.dat_hdr[l].poison      = lane_flit[l].poison;
  end

  assign lbw0.valid  = lane_valid[0];
  assign lbw0.trk    = lane_flit[0].htid;
  assign lbw0.beat   = lane_flit[0].beat;
  assign lbw0.data   = lane_flit[0].data;
  assign lbw0.poison = lane_flit[0].poison;
  assign lbw1.valid  = lane_valid[1];
  assign lbw1.trk    = lane_flit[1].htid;
  assign lbw1.beat   = lane_flit[1].beat;
  assign lbw1.data   = lane_flit[1].data;
  assign lbw1.poison = lane_flit[1].poison;

  // ---------------------------------------------------------------------------
  // COMPDATA READS, one port shared by every cluster
  // ---------------------------------------------------------------------------
  logic         [NUM_CLUSTERS-1:0] rd_pick;
  logic         [       IDX_W-1:0] rd_idx;
  logic                            rd_any;
  dat_dn_flit_t                    rd_sel;

  eh_rr_arb #(
      .N      (NUM_CLUSTERS),
      .INDEX_W(IDX_W)
  ) u_rd_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (rd_req),
      .accept(lbr.ready),
      .grant (rd_pick),
      .index (rd_idx),
      .any   (rd_any)
  );

  always_comb begin
    rd_sel = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      rd_sel = rd_sel | (rd_pick[c] ? rd_flit[c] : '0);
    end
  end

  assign lbr.valid = rd_any;
  assign lbr.trk   = rd_sel.htid;
  assign lbr.beat  = rd_sel.beat;
  assign lbr.nocheck = rd_sel.poison;
  assign rd_grant  = lbr.ready ? rd_pick : '0;

  // Headers wait beside the line buffer read for LB_RD_LAT cycles. The descriptor's poison bit
  // poisons every beat of a CompData on top of the poison read from the slot.
  logic         [LB_RD_LAT-1:0][IDX_W-1:0] pipe_idx_q;
  dat_dn_flit_t [LB_RD_LAT-1:0]            pipe_flit_q;

  always_ff @(posedge clk) begin
    pipe_idx_q  <= {pipe_idx_q[LB_RD_LAT-2:0], rd_idx};
    pipe_flit_q <= {pipe_flit_q[LB_RD_LAT-2:0], rd_sel};
  end

  always_comb begin
    ret_flit                           = pipe_flit_q[LB_RD_LAT-1];
    ret_flit.data                      = lbr.rdata;
    ret_flit.poison                    = pipe_flit_q[LB_RD_LAT-1].poison || lbr.rpoison;
    ret_valid                          = '0;
    ret_valid[pipe_idx_q[LB_RD_LAT-1]] = lbr.rvalid;
  end

  // ---------------------------------------------------------------------------
  // SENT PULSES
  // ---------------------------------------------------------------------------
  // A message for a fenced cluster is discarded as it arrives and reported sent in the next cycle.
  logic             discard_q;
  logic [TRK_W-1:0] discard_trk_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q     <= 1'b0;
      discard_trk_q <= '0;
    end else begin
      discard_q     <= dn.valid && fence.fenced[dn.cluster];
      discard_trk_q <= dn.msg.trk;
    end
  end

  always_comb begin
    dn.sent = '0;
    if (discard_q) begin
      dn.sent[discard_trk_q] = 1'b1;
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (rsp_sent[c]) begin
        dn.sent[rsp_sent_trk[c]] = 1'b1;
      end
      if (dat_sent[c]) begin
        dn.sent[dat_sent_trk[c]] = 1'b1;
      end
    end
  end

  assign retry.sent = '0;

  // ---------------------------------------------------------------------------
  // CREDIT WAIT REPORT
  // ---------------------------------------------------------------------------
  // One cluster a cycle, once until it is fenced.
  logic [NUM_CLUSTERS-1:0] reported_q;
  logic [NUM_CLUSTERS-1:0] report;

  always_comb begin
    report = '0;
    for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
      if (wait_expired[c] && !reported_q[c] && !fenced[c]) begin
        report    = '0;
        report[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported_q             <= '0;
      fence.link_timeout     <= '0;
      fence.link_timeout_trk <= '0;
    end else begin
      reported_q         <= (reported_q | report) & ~fenced;
      fence.link_timeout <= MAX_CLUSTERS'(report);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (report[c]) begin
          fence.link_timeout_trk <= wait_trk[c];
        end
      end
    end
  end

endmodule
