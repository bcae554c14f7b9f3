// Flow state of every tracker, with the events of each decoded from the shared buses.
module eh_pe_flow
  import eh_pkg::*;
  import eh_pe_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8
) (
    input logic clk,
    input logic rst_n,

    // STARTS
    input logic                   launch_valid,
    input logic       [TRK_W-1:0] launch_trk,
    input pe_launch_t             launch,
    input logic                   victim_valid,
    input logic       [TRK_W-1:0] victim_trk,
    input pe_launch_t             victim_launch,
    input logic                   reclaim_valid,
    input logic       [TRK_W-1:0] reclaim_trk,
    input logic                   alloc_fire,
    input logic       [TRK_W-1:0] alloc_trk,
    input trk_req_t   [NUM_TRK-1:0] entry,

    // FENCING
    input logic [MAX_CLUSTERS-1:0] fenced,
    input logic [     NUM_TRK-1:0] proxy,
    input logic                    tick,

    // EVENTS
          eh_upev_if.sink               up,
    input logic                         rd_done,
    input logic           [  TRK_W-1:0] rd_done_trk,
    input logic                         wr_done,
    input logic           [  TRK_W-1:0] wr_done_trk,
    input logic                         wr_done_err,
    input logic           [NUM_TRK-1:0] sent,
    input logic           [NUM_TRK-1:0] wdata_done,
    input logic           [NUM_TRK-1:0] rdata_taken,
    input logic           [NUM_TRK-1:0] snp_pending,

    // GRANTS
    input logic [NUM_TRK-1:0] snp_grant,
    input logic [NUM_TRK-1:0] dn_grant,
    input logic [NUM_TRK-1:0] dn_grant_main,
    input logic [NUM_TRK-1:0] rd_grant,
    input logic [NUM_TRK-1:0] wr_grant,
    input logic [NUM_TRK-1:0] lost_grant,
    input logic [NUM_TRK-1:0] timeout_grant,

    // FAR ATOMICS
    input  logic [NUM_TRK-1:0] atomic_take,
    input  logic [NUM_TRK-1:0] atomic_done,
    output logic [NUM_TRK-1:0] atomic_req,

    // POSTS
    output logic         [NUM_TRK-1:0]                   snp_req,
    output snp_op_e      [NUM_TRK-1:0]                   snp_op,
    output logic         [NUM_TRK-1:0][MAX_CLUSTERS-1:0] snp_targets,
    output logic         [NUM_TRK-1:0]                   dn_req,
    output logic         [NUM_TRK-1:0]                   dn_main,
    output dn_kind_e     [NUM_TRK-1:0]                   dn_kind,
    output cache_state_e [NUM_TRK-1:0]                   dn_state,
    output logic         [NUM_TRK-1:0][   ACK_CNT_W-1:0] dn_ack,
    output logic         [NUM_TRK-1:0]                   dn_err,
    output logic         [NUM_TRK-1:0]                   rd_req,
    output logic         [NUM_TRK-1:0]                   wr_req,
    output logic         [NUM_TRK-1:0]                   wr_masked,
    output logic         [NUM_TRK-1:0]                   wr_poison,
    output logic         [NUM_TRK-1:0][       BEATS-1:0] wr_poison_beats,
    output logic         [NUM_TRK-1:0][       BEATS-1:0] dn_poison,
    output logic         [NUM_TRK-1:0]                   close,

    // RECOVERY
    output logic [NUM_TRK-1:0] relook,
    output logic [NUM_TRK-1:0] second,
    output logic [NUM_TRK-1:0] held,
    output logic [NUM_TRK-1:0] line_in,
    output logic [NUM_TRK-1:0] lost_req,
    output logic [NUM_TRK-1:0] timeout_req,

    // I/O BRIDGE
    output logic [NUM_TRK-1:0] rdata_ready,
    output logic [NUM_TRK-1:0] ordered,
    output logic [NUM_TRK-1:0] wr_resp,
    output logic [NUM_TRK-1:0] wr_err
);

  localparam int unsigned LANES = up.LANES;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;

  // A reclaim writes its line poisoned, logs it and closes on the write response.
  pe_launch_t reclaim_launch;

  always_comb begin
    reclaim_launch          = '0;
    reclaim_launch.flow     = TOP_RECLAIM;
    reclaim_launch.dn_kind  = DN_COMP;
    reclaim_launch.dn_state = CST_I;
    reclaim_launch.lost     = 1'b1;
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_trk
    logic                    load;
    pe_launch_t              start;
    logic                    rsp_valid;
    logic                    dat_valid;
    logic       [LANE_W-1:0] dat_lane;
    logic                    req_fenced;
    logic                    owner_fenced;

    // the decision, a new victim and a new reclaim never name the same tracker
    assign load = (launch_valid && (launch_trk == TRK_W'(t))) || (victim_valid && (victim_trk == TRK_W'(t))) ||
                  (reclaim_valid && (reclaim_trk == TRK_W'(t)));

    always_comb begin
      if (launch_valid && (launch_trk == TRK_W'(t))) begin
        start = launch;
      end else if (victim_valid && (victim_trk == TRK_W'(t))) begin
        start = victim_launch;
      end else begin
        start = reclaim_launch;
      end
    end

    // FENCE FLAGS
    // victims and reclaims carry agent 0, so only cluster request kinds have a requester
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        req_fenced <= 1'b0;
      end else begin
        req_fenced <= (entry[t].op <= TOP_ATOMIC) && (entry[t].agent < AGENT_W'(NUM_CLUSTERS)) &&
                      fenced[entry[t].agent[2:0]];
      end
    end

    assign owner_fenced = (snp_targets[t] & fenced) != '0;

    assign rsp_valid = up.rsp_valid && (up.rsp.htid == TRK_W'(t));

    // beats of one tracker share a line buffer bank, so at most one lane carries them
    always_comb begin
      dat_valid = 1'b0;
      dat_lane  = '0;
      for (int l = 0; l < LANES; l++) begin
        if (up.dat_valid[l] && (up.dat_hdr[l].htid == TRK_W'(t))) begin
          dat_valid = 1'b1;
          dat_lane  = LANE_W'(l);
        end
      end
    end

    eh_pe_tracker u_tracker (
        .clk            (clk),
        .rst_n          (rst_n),
        .load           (load),
        .launch         (start),
        .alloc          (alloc_fire && (alloc_trk == TRK_W'(t))),
        .rsp_valid      (rsp_valid),
        .rsp_opcode     (up.rsp.opcode),
        .rsp_held       (up.rsp.held),
        .rsp_dirty      (up.rsp.dirty),
        .rsp_fwd        (up.rsp.fwd),
        .dat_valid      (dat_valid),
        .dat_opcode     (up.dat_hdr[dat_lane].opcode),
        .dat_beat       (up.dat_hdr[dat_lane].beat),
        .dat_state      (up.dat_hdr[dat_lane].state),
        .dat_dirty      (up.dat_hdr[dat_lane].dirty),
        .dat_still_valid(up.dat_hdr[dat_lane].still_valid),
        .rd_done        (rd_done && (rd_done_trk == TRK_W'(t))),
        .wr_done        (wr_done && (wr_done_trk == TRK_W'(t))),
        .wr_done_err    (wr_done_err),
        .sent           (sent[t]),
        .wdata_done     (wdata_done[t]),
        .rdata_taken    (rdata_taken[t]),
        .snp_pending    (snp_pending[t]),
        .proxy          (proxy[t]),
        .req_fenced     (req_fenced),
        .owner_fenced   (owner_fenced),
        .tick           (tick),
        .snp_grant      (snp_grant[t]),
        .dn_grant       (dn_grant[t]),
        .dn_grant_main  (dn_grant_main[t]),
        .rd_grant       (rd_grant[t]),
        .wr_grant       (wr_grant[t]),
        .lost_grant     (lost_grant[t]),
        .timeout_grant  (timeout_grant[t]),
        .atomic_take    (atomic_take[t]),
        .atomic_done    (atomic_done[t]),
        .atomic_req     (atomic_req[t]),
        .snp_req        (snp_req[t]),
        .snp_op         (snp_op[t]),
        .snp_targets    (snp_targets[t]),
        .dn_req         (dn_req[t]),
        .dn_main        (dn_main[t]),
        .dn_kind        (dn_kind[t]),
        .dn_state       (dn_state[t]),
        .dn_ack         (dn_ack[t]),
        .dn_err         (dn_err[t]),
        .rd_req         (rd_req[t]),
        .wr_req         (wr_req[t]),
        .wr_masked      (wr_masked[t]),
        .wr_poison      (wr_poison[t]),
        .wr_poison_beats(wr_poison_beats[t]),
        .dn_poison      (dn_poison[t]),
        .close          (close[t]),
        .relook         (relook[t]),
        .second         (second[t]),
        .held           (held[t]),
        .line_in        (line_in[t]),
        .lost_req       (lost_req[t]),
        .timeout_req    (timeout_req[t]),
        .rdata_ready    (rdata_ready[t]),
        .ordered        (ordered[t]),
        .wr_resp        (wr_resp[t]),
        .wr_err         (wr_err[t])
    );
  end

endmodule
