// One AXI4 slave port of the I/O bridge with its request register and tracker bookkeeping.
module eh_io_port
  import eh_pkg::*;
  import eh_io_pkg::*;
#(
    parameter int unsigned AGENT = 8
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 SLAVE
    input  logic [   AXI_ID_W-1:0] awid,
    input  logic [     ADDR_W-1:0] awaddr,
    input  logic [  AXI_LEN_W-1:0] awlen,
    input  logic [ AXI_SIZE_W-1:0] awsize,
    input  logic [AXI_BURST_W-1:0] awburst,
    input  logic                   awvalid,
    output logic                   awready,
    input  logic [     DATA_W-1:0] wdata,
    input  logic [     STRB_W-1:0] wstrb,
    input  logic                   wvalid,
    output logic                   wready,
    output logic [   AXI_ID_W-1:0] bid,
    output logic [ AXI_RESP_W-1:0] bresp,
    output logic                   bvalid,
    input  logic                   bready,
    input  logic [   AXI_ID_W-1:0] arid,
    input  logic [     ADDR_W-1:0] araddr,
    input  logic [  AXI_LEN_W-1:0] arlen,
    input  logic [ AXI_SIZE_W-1:0] arsize,
    input  logic [AXI_BURST_W-1:0] arburst,
    input  logic                   arvalid,
    output logic                   arready,
    output logic [   AXI_ID_W-1:0] rid,
    output logic [     DATA_W-1:0] rdata,
    output logic [ AXI_RESP_W-1:0] rresp,
    output logic                   rlast,
    output logic                   rvalid,
    input  logic                   rready,

    // INGRESS
    output logic                 req_valid,
    input  logic                 req_ready,
    output trk_req_t             req,
    input  logic                 alloc_valid,
    input  logic     [TRK_W-1:0] alloc_trk,

    // ENGINE EVENTS
    input  logic [NUM_TRK-1:0] ordered,
    input  logic [NUM_TRK-1:0] wr_resp,
    input  logic [NUM_TRK-1:0] wr_err,
    input  logic [NUM_TRK-1:0] rdata_ready,
    output logic [NUM_TRK-1:0] rdata_taken,
    input  logic [NUM_TRK-1:0] owner_data,

    // LINE BUFFER
    output logic              wbeat_valid,
    input  logic              wbeat_ready,
    output logic [ TRK_W-1:0] wbeat_trk,
    output logic [BEAT_W-1:0] wbeat_idx,
    output logic [DATA_W-1:0] wbeat_data,
    output logic [STRB_W-1:0] wbeat_strb,
    output logic              wbeat_poison,
    output logic              wbeat_last,
    output logic              rbeat_valid,
    input  logic              rbeat_grant,
    output logic [ TRK_W-1:0] rbeat_trk,
    output logic [BEAT_W-1:0] rbeat_idx,
    input  logic              lb_rvalid,
    input  logic [DATA_W-1:0] lb_rdata,
    input  logic              lb_rpoison
);

  localparam int unsigned WR = 0;
  localparam int unsigned RD = 1;

  logic                                          accept;
  logic     [              1:0]                  line_valid;
  logic                                          wr_full;
  logic                                          merge_valid;
  logic                                          merge_grant;
  logic     [        TRK_W-1:0]                  merge_trk;
  logic     [       BEAT_W-1:0]                  merge_beat;
  logic                                          read_valid;
  logic                                          read_grant;
  logic     [        TRK_W-1:0]                  read_trk;
  logic     [       BEAT_W-1:0]                  read_beat;
  logic     [              1:0][   AXI_ID_W-1:0] line_id;
  logic     [              1:0][LINE_ADDR_W-1:0] line_addr;
  logic     [              1:0]                  line_take;
  logic     [              1:0]                  line_alloc;
  logic     [              1:0]                  line_retire;
  logic     [              1:0]                  grant;
  logic                                          load;
  logic                                          req_valid_q;
  trk_req_t                                      req_q;
  logic     [OUTSTANDING_W-1:0]                  outstanding_q;
  logic                                          kind_full;
  logic                                          kind_empty;
  logic                                          kind_write;
  logic     [              3:0]                  unused_kind_count;

  // No READY is high in reset or before the filter is initialized. Reset gates only the READY outputs:
  // a handshake seen inside during the first reset cycle meets flops that are being reset, and rst_n,
  // which arrives late in the cycle, stays off the W staging and the beat walk.
  logic awready_int;
  logic wready_int;
  logic arready_int;

  assign accept  = init_done;
  assign awready = rst_n && awready_int;
  assign wready  = rst_n && wready_int;
  assign arready = rst_n && arready_int;

  // WRITE AND READ SIDES
  eh_io_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .accept     (accept),
      .awid       (awid),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awsize     (awsize),
      .awburst    (awburst),
      .awvalid    (awvalid),
      .awready    (awready_int),
      .wdata      (wdata),
      .wstrb      (wstrb),
      .wvalid     (wvalid),
      .wready     (wready_int),
      .bid        (bid),
      .bresp      (bresp),
      .bvalid     (bvalid),
      .bready     (bready),
      .line_valid (line_valid[WR]),
      .line_id    (line_id[WR]),
      .line_addr  (line_addr[WR]),
      .line_full  (wr_full),
      .line_take  (line_take[WR]),
      .alloc_valid(line_alloc[WR]),
      .alloc_trk  (alloc_trk),
      .line_retire(line_retire[WR]),
      .ordered    (ordered),
      .wr_resp    (wr_resp),
      .wr_err     (wr_err),
      .owner_data (owner_data),
      .beat_valid (wbeat_valid),
      .beat_ready (wbeat_ready),
      .beat_trk   (wbeat_trk),
      .beat_idx   (wbeat_idx),
      .beat_data  (wbeat_data),
      .beat_strb  (wbeat_strb),
      .beat_poison(wbeat_poison),
      .beat_last  (wbeat_last),
      .rd_valid   (merge_valid),
      .rd_grant   (merge_grant),
      .rd_trk     (merge_trk),
      .rd_beat    (merge_beat),
      .lb_rvalid  (lb_rvalid),
      .lb_rdata   (lb_rdata),
      .lb_rpoison (lb_rpoison)
  );

  eh_io_rd u_rd (
      .clk        (clk),
      .rst_n      (rst_n),
      .accept     (accept),
      .arid       (arid),
      .araddr     (araddr),
      .arlen      (arlen),
      .arsize     (arsize),
      .arburst    (arburst),
      .arvalid    (arvalid),
      .arready    (arready_int),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rvalid     (rvalid),
      .rready     (rready),
      .line_valid (line_valid[RD]),
      .line_id    (line_id[RD]),
      .line_addr  (line_addr[RD]),
      .line_take  (line_take[RD]),
      .alloc_valid(line_alloc[RD]),
      .alloc_trk  (alloc_trk),
      .line_retire(line_retire[RD]),
      .rdata_ready(rdata_ready),
      .rdata_taken(rdata_taken),
      .lb_valid   (read_valid),
      .lb_grant   (read_grant),
      .lb_trk     (read_trk),
      .lb_beat    (read_beat),
      .lb_rvalid  (lb_rvalid),
      .lb_rdata   (lb_rdata),
      .lb_rpoison (lb_rpoison)
  );

  // LINE BUFFER READS
  // A merge read goes first. It is rare and holds up a write line, while R beats have a buffer ahead.
  // An R beat read that was shown and not granted keeps the port until it is, as the request must not
  // change under a waiting grant.
  logic read_held_q;
  logic pick_merge;

  assign pick_merge  = merge_valid && !read_held_q;
  assign rbeat_valid = merge_valid || read_valid;
  assign rbeat_trk   = pick_merge ? merge_trk : read_trk;
  assign rbeat_idx   = pick_merge ? merge_beat : read_beat;
  assign merge_grant = rbeat_grant && pick_merge;
  assign read_grant  = rbeat_grant && !pick_merge;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_held_q <= 1'b0;
    end else begin
      read_held_q <= read_valid && !pick_merge && !rbeat_grant;
    end
  end

  // REQUEST REGISTER
  // Reads and writes take turns. A line is taken into the register only while the port holds fewer than
  // its limit of trackers, counted from the request until the line is retired.
  eh_io_rr_arb #(
      .N(2)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(line_valid),
      .taken  (load),
      .grant  (grant)
  );

  assign load      = (!req_valid_q || req_ready) && (line_valid & grant) != '0 && !kind_full
                     && outstanding_q != OUTSTANDING_W'(IO_PORT_TRK);
  assign line_take = load ? grant : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (req_ready) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      req_q           <= '0;
      req_q.op        <= grant[WR] ? TOP_IO_WRITE : TOP_IO_READ;
      req_q.agent     <= AGENT_W'(AGENT);
      req_q.txn_id    <= TXN_W'(grant[WR] ? line_id[WR] : line_id[RD]);
      req_q.addr      <= {grant[WR] ? line_addr[WR] : line_addr[RD], OFFSET_W'(0)};
      req_q.atomic_op <= ATOM_ADD;
      req_q.io_full   <= grant[WR] && wr_full;
    end
  end

  assign req_valid = req_valid_q;
  assign req       = req_q;

  // ALLOCATION ORDER
  // The ingress answers the port's requests in order, so a one-bit queue tells which side a tracker is for.
  eh_fifo #(
      .WIDTH(1),
      .DEPTH(IO_PORT_TRK)
  ) u_kind (
      .clk  (clk),
      .rst_n(rst_n),
      .push (load),
      .wdata(grant[WR]),
      .pop  (alloc_valid),
      .rdata(kind_write),
      .empty(kind_empty),
      .full (kind_full),
      .count(unused_kind_count)
  );

  assign line_alloc[WR] = alloc_valid && !kind_empty && kind_write;
  assign line_alloc[RD] = alloc_valid && !kind_empty && !kind_write;

  // OUTSTANDING LINES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(load) - OUTSTANDING_W'(line_retire[WR])
                       - OUTSTANDING_W'(line_retire[RD]);
    end
  end

endmodule
