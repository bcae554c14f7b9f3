// Snoop unit: per-cluster snoop queues with link credits, multicast, answer collection and timers.
module eh_snoop_unit
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
           eh_snp_if.snoop                    snp,
           eh_upev_if.sink                    up,
           eh_fence_if.snoop                  fence,
    output logic           [NUM_CLUSTERS-1:0] cl_snp_valid,
    output snp_flit_t      [NUM_CLUSTERS-1:0] cl_snp_flit,
    input  logic           [NUM_CLUSTERS-1:0] cl_snp_credit
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned FLIT_W = $bits(snp_flit_t);

  // ---------------------------------------------------------------------------
  // MULTICAST
  // ---------------------------------------------------------------------------
  logic                         take;
  snp_flit_t                    flit;
  logic      [MAX_CLUSTERS-1:0] room;

  assign take           = snp.valid && ((snp.targets & ~room) == '0);

  assign flit.opcode    = snp.opcode;
  assign flit.htid      = snp.trk;
  assign flit.line      = snp.line;
  assign flit.req_agent = snp.req_agent;
  assign flit.req_txn   = snp.req_txn;

  assign snp.room       = room;

  // ---------------------------------------------------------------------------
  // CLUSTER QUEUES
  // ---------------------------------------------------------------------------
  // A fenced cluster has room at all times. Its targets are taken without a push and answered by
  // proxy, and whatever its queue still holds is dropped one entry a cycle.
  logic [MAX_CLUSTERS-1:0]               fenced;
  logic [NUM_CLUSTERS-1:0][CREDIT_W-1:0] credit;
  logic [NUM_CLUSTERS-1:0]               send;
  logic [NUM_CLUSTERS-1:0]               discard;
  logic [NUM_CLUSTERS-1:0]               wait_expired;
  logic [NUM_CLUSTERS-1:0][   TRK_W-1:0] head_trk;

  assign fenced = fence.fenced;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    snp_flit_t head;
    logic      empty;
    logic      full;

    eh_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk  (clk),
        .rst_n(rst_n),
        .push (take && snp.targets[c] && !fenced[c]),
        .wdata(flit),
        .pop  (send[c] || discard[c]),
        .rdata(head),
        .empty(empty),
        .full (full),
        /* verilator lint_off PINCONNECTEMPTY */
        // room is taken from full
        .count()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign room[c]     = !full || fenced[c];
    assign send[c]     = !empty && (credit[c] != '0) && !fenced[c];
    assign discard[c]  = !empty && fenced[c];
    assign head_trk[c] = head.htid;

    // Credits start at zero after reset and after a fence, and the cluster returns its buffer count
    // again once it is re-admitted. Credits returned while fenced are lost.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit[c] <= '0;
      end else if (fenced[c]) begin
        credit[c] <= '0;
      end else begin
        credit[c] <= credit[c] + CREDIT_W'(cl_snp_credit[c]) - CREDIT_W'(send[c]);
      end
    end

    // CREDIT WAIT
    eh_agent_timer u_wait_timer (
        .clk    (clk),
        .rst_n  (rst_n),
        .run    (!empty && !fenced[c]),
        .restart(send[c]),
        .tick   (fence.tick),
        .expired(wait_expired[c])
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cl_snp_valid[c] <= 1'b0;
      end else begin
        cl_snp_valid[c] <= send[c];
      end
    end

    // the link fields are reset too, so that no output is unknown after reset
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        cl_snp_flit[c] <= '0;
      end else if (send[c]) begin
        cl_snp_flit[c] <= head;
      end
    end
  end

  for (genvar c = NUM_CLUSTERS; c < MAX_CLUSTERS; c++) begin : g_absent
    assign room[c] = 1'b0;
  end

  // ---------------------------------------------------------------------------
  // CREDIT WAIT REPORT
  // ---------------------------------------------------------------------------
  logic [NUM_CLUSTERS-1:0] wait_reported_q;
  logic [NUM_CLUSTERS-1:0] wait_report;

  always_comb begin
    wait_report = '0;
    for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
      if (wait_expired[c] && !wait_reported_q[c] && !fenced[c]) begin
        wait_report    = '0;
        wait_report[c] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_reported_q              <= '0;
      fence.snp_credit_timeout     <= '0;
      fence.snp_credit_timeout_trk <= '0;
    end else begin
      wait_reported_q          <= (wait_reported_q | wait_report) & ~fenced[NUM_CLUSTERS-1:0];
      fence.snp_credit_timeout <= MAX_CLUSTERS'(wait_report);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (wait_report[c]) begin
          fence.snp_credit_timeout_trk <= head_trk[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ANSWERS
  // ---------------------------------------------------------------------------
  logic [NUM_CLUSTERS-1:0][TRK_W-1:0] link_trk;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_link_trk
    assign link_trk[c] = cl_snp_flit[c].htid;
  end

  eh_snp_collect #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_collect (
      .clk         (clk),
      .rst_n       (rst_n),
      .take        (take),
      .take_trk    (snp.trk),
      .take_targets(snp.targets),
      .take_fwd    ((snp.opcode == SNP_FWD_SHARED) || (snp.opcode == SNP_FWD_UNIQUE)),
      .up          (up),
      .sent        (cl_snp_valid),
      .sent_trk    (link_trk),
      .fenced      (fenced),
      .tick        (fence.tick),
      .pending     (snp.pending),
      .proxy       (snp.proxy),
      .timeout     (fence.snp_timeout),
      .timeout_trk (fence.snp_timeout_trk)
  );

endmodule
