// Snoop unit: per-cluster snoop queues with link credits, multicast and answer collection.
module eh_snoop_unit
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
           eh_snp_if.snoop                    snp,
           eh_upev_if.sink                    up,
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
  logic [NUM_CLUSTERS-1:0][CREDIT_W-1:0] credit;
  logic [NUM_CLUSTERS-1:0]               send;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    logic [FLIT_W-1:0] head;
    logic              empty;
    logic              full;

    eh_fifo #(
        .WIDTH(FLIT_W),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk  (clk),
        .rst_n(rst_n),
        .push (take && snp.targets[c]),
        .wdata(flit),
        .pop  (send[c]),
        .rdata(head),
        .empty(empty),
        .full (full),
        /* verilator lint_off PINCONNECTEMPTY */
        // room is taken from full
        .count()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    assign room[c] = !full;
    assign send[c] = !empty && (credit[c] != '0);

    // credits start at zero, the cluster returns its buffer count after reset
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        credit[c] <= '0;
      end else begin
        credit[c] <= credit[c] + CREDIT_W'(cl_snp_credit[c]) - CREDIT_W'(send[c]);
      end
    end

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
  // ANSWERS
  // ---------------------------------------------------------------------------
  eh_snp_collect #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_collect (
      .clk         (clk),
      .rst_n       (rst_n),
      .take        (take),
      .take_trk    (snp.trk),
      .take_targets(snp.targets),
      .up          (up),
      .pending     (snp.pending)
  );

endmodule
