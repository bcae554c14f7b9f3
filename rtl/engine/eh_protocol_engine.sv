// Protocol engine: F2 decisions, the flows of all trackers and their messages.
module eh_protocol_engine
  import eh_pkg::*;
  import eh_pe_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    /* verilator lint_off UNUSEDPARAM */
    // I/O ports are told apart by agent number only, so the logic is the same for both builds
    parameter int unsigned NUM_IO_PORTS = 2
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic                clk,
    input logic                rst_n,
          eh_alloc_if.monitor  alloc,
          eh_f2_if.engine      f2,
          eh_trk_ctl_if.engine trk,
          eh_snp_if.engine     snp,
          eh_upev_if.sink      up,
          eh_dnmsg_if.source   dn,
          eh_memreq_if.engine  mem,
          eh_io_if.engine      io,
          eh_fence_if.engine   fence,
          eh_walk_if.monitor   walk,
          eh_err_if.engine     err,
          eh_atomic_if.engine  atomic
);

  localparam logic [MAX_CLUSTERS-1:0] CLUSTER_MASK = MAX_CLUSTERS'((1 << NUM_CLUSTERS) - 1);

  // ---------------------------------------------------------------------------
  // FENCE STATE
  // ---------------------------------------------------------------------------
  // Any ERR way may hold a dirty line of a fenced cluster until software clears the ERR ways, even
  // after that cluster is re-admitted. The mark goes only when a clear pass that started with no
  // cluster fenced has finished, because ERR ways the pass has not reached yet are still suspect.
  // Each pass is judged on its own edges of clear_pass. BUSY stays 1 across a pass queued behind
  // another, and a pass shared with a sweep always starts with its swept cluster fenced.
  logic [MAX_CLUSTERS-1:0] fenced;
  logic                    fenced_err_q;
  logic                    any_fenced_q;   // the pass start cycle is one before clear_pass rises
  logic                    clear_pass_q;
  logic                    clear_clean_q;  // clear pass started with no cluster fenced, none since
  logic                    clear_done;

  assign fenced     = fence.fenced & CLUSTER_MASK;
  assign clear_done = clear_pass_q && !walk.clear_pass && clear_clean_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fenced_err_q  <= 1'b0;
      any_fenced_q  <= 1'b0;
      clear_pass_q  <= 1'b0;
      clear_clean_q <= 1'b0;
    end else begin
      any_fenced_q <= fenced != '0;
      clear_pass_q <= walk.clear_pass;
      if (fenced != '0) begin
        clear_clean_q <= 1'b0;
      end else if (walk.clear_pass && !clear_pass_q) begin
        clear_clean_q <= !any_fenced_q;
      end
      fenced_err_q <= (fenced != '0) || (fenced_err_q && !clear_done);
    end
  end

  // ---------------------------------------------------------------------------
  // F2 DECISION
  // ---------------------------------------------------------------------------
  logic                     mem_rd_valid;
  logic                     launch_valid;
  pe_launch_t               launch;
  pe_launch_t               victim_launch;
  logic       [NUM_TRK-1:0] second;
  logic       [NUM_TRK-1:0] held;
  logic       [NUM_TRK-1:0] line_in;

  eh_pe_decide #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_decide (
      .f2_valid      (f2.valid),
      .lk            (f2.lk),
      .waiting       (trk.waiting),
      .int_free_valid(trk.int_free_valid),
      .second        (second),
      .held          (held),
      .line_in       (line_in),
      .fenced        (fenced),
      .fenced_err    (fenced_err_q),
      .outcome       (f2.outcome),
      .wr_valid      (f2.wr_valid),
      .wr_way        (f2.wr_way),
      .wr_entry      (f2.wr_entry),
      .plru_valid    (f2.plru_valid),
      .decided_valid (trk.decided_valid),
      .park_valid    (trk.park_valid),
      .park_err      (trk.park_err),
      .victim_valid  (trk.victim_valid),
      .victim_line   (trk.victim_line),
      .mem_rd_valid  (mem_rd_valid),
      .launch_valid  (launch_valid),
      .launch        (launch),
      .victim_launch (victim_launch)
  );

  assign f2.plru_way     = f2.wr_way;
  assign trk.decided_trk = f2.lk.trk;
  assign trk.decided_way = f2.wr_way;
  assign trk.park_trk    = f2.lk.trk;
  assign trk.victim_way  = f2.wr_way;

  // ---------------------------------------------------------------------------
  // LAUNCH REGISTER
  // ---------------------------------------------------------------------------
  // Flows load one cycle after F2 to keep the tracker fan-out off the F2 path. Nothing a new
  // flow waits for can arrive that early, except I/O write data, which each tracker keeps.
  logic                   launch_valid_q;
  logic       [TRK_W-1:0] launch_trk_q;
  pe_launch_t             launch_q;
  logic                   victim_valid_q;
  logic       [TRK_W-1:0] victim_trk_q;
  pe_launch_t             victim_q;
  logic                   reclaim_valid_q;
  logic       [TRK_W-1:0] reclaim_trk_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid_q <= 1'b0;
      launch_trk_q   <= '0;
      launch_q       <= '0;
      victim_valid_q <= 1'b0;
      victim_trk_q   <= '0;
      victim_q       <= '0;
      reclaim_valid_q <= 1'b0;
      reclaim_trk_q   <= '0;
    end else begin
      launch_valid_q <= launch_valid;
      launch_trk_q   <= f2.lk.trk;
      launch_q       <= launch;
      victim_valid_q <= trk.victim_valid;
      victim_trk_q   <= trk.int_free_trk;
      victim_q       <= victim_launch;
      reclaim_valid_q <= trk.reclaim_valid;
      reclaim_trk_q   <= trk.reclaim_trk;
    end
  end

  assign err.broadcast = launch_valid_q && launch_q.bcast;

  // ---------------------------------------------------------------------------
  // TRACKER FLOWS
  // ---------------------------------------------------------------------------
  logic         [NUM_TRK-1:0]                   snp_req;
  snp_op_e      [NUM_TRK-1:0]                   snp_op;
  logic         [NUM_TRK-1:0][MAX_CLUSTERS-1:0] snp_targets;
  logic         [NUM_TRK-1:0]                   snp_grant;
  logic         [NUM_TRK-1:0]                   dn_req;
  logic         [NUM_TRK-1:0]                   dn_main;
  dn_kind_e     [NUM_TRK-1:0]                   dn_kind;
  cache_state_e [NUM_TRK-1:0]                   dn_state;
  logic         [NUM_TRK-1:0][   ACK_CNT_W-1:0] dn_ack;
  logic         [NUM_TRK-1:0]                   dn_err;
  logic         [NUM_TRK-1:0]                   dn_grant;
  logic         [NUM_TRK-1:0]                   dn_grant_main;
  logic         [NUM_TRK-1:0]                   rd_req;
  logic         [NUM_TRK-1:0]                   rd_grant;
  logic         [NUM_TRK-1:0]                   wr_req;
  logic         [NUM_TRK-1:0]                   wr_masked;
  logic         [NUM_TRK-1:0]                   wr_poison;
  logic         [NUM_TRK-1:0][       BEATS-1:0] wr_poison_beats;
  logic         [NUM_TRK-1:0][       BEATS-1:0] dn_poison;
  logic         [NUM_TRK-1:0]                   wr_grant;
  logic         [NUM_TRK-1:0]                   lost_req;
  logic         [NUM_TRK-1:0]                   lost_grant;
  logic         [NUM_TRK-1:0]                   timeout_req;
  logic         [NUM_TRK-1:0]                   timeout_grant;
  logic                                         tick;

  eh_pe_flow #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_flow (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch_valid (launch_valid_q),
      .launch_trk   (launch_trk_q),
      .launch       (launch_q),
      .victim_valid (victim_valid_q),
      .victim_trk   (victim_trk_q),
      .victim_launch(victim_q),
      .reclaim_valid(reclaim_valid_q),
      .reclaim_trk  (reclaim_trk_q),
      .alloc_fire   (alloc.fire),
      .alloc_trk    (alloc.trk),
      .entry        (trk.entry),
      .fenced       (fenced),
      .proxy        (snp.proxy),
      .tick         (tick),
      .up           (up),
      .rd_done      (mem.rd_done),
      .rd_done_trk  (mem.rd_done_trk),
      .wr_done      (mem.wr_done),
      .wr_done_trk  (mem.wr_done_trk),
      .wr_done_err  (mem.wr_done_err),
      .sent         (dn.sent),
      .wdata_done   (io.wdata_done),
      .rdata_taken  (io.rdata_taken),
      .snp_pending  (snp.pending),
      .snp_grant    (snp_grant),
      .dn_grant     (dn_grant),
      .dn_grant_main(dn_grant_main),
      .rd_grant     (rd_grant),
      .wr_grant     (wr_grant),
      .lost_grant   (lost_grant),
      .timeout_grant(timeout_grant),
      .atomic_take  (atomic.take),
      .atomic_done  (atomic.done),
      .atomic_req   (atomic.req),
      .snp_req      (snp_req),
      .snp_op       (snp_op),
      .snp_targets  (snp_targets),
      .dn_req       (dn_req),
      .dn_main      (dn_main),
      .dn_kind      (dn_kind),
      .dn_state     (dn_state),
      .dn_ack       (dn_ack),
      .dn_err       (dn_err),
      .rd_req       (rd_req),
      .wr_req       (wr_req),
      .wr_masked    (wr_masked),
      .wr_poison    (wr_poison),
      .wr_poison_beats(wr_poison_beats),
      .dn_poison    (dn_poison),
      .close        (trk.close),
      .relook       (trk.relook),
      .second       (second),
      .held         (held),
      .line_in      (line_in),
      .lost_req     (lost_req),
      .timeout_req  (timeout_req),
      .rdata_ready  (io.rdata_ready),
      .ordered      (io.ordered),
      .wr_resp      (io.wr_resp),
      .wr_err       (io.wr_err)
  );

  // ---------------------------------------------------------------------------
  // POSTS
  // ---------------------------------------------------------------------------
  eh_pe_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .entry        (trk.entry),
      .snp_req      (snp_req),
      .snp_op       (snp_op),
      .snp_targets  (snp_targets),
      .snp_grant    (snp_grant),
      .dn_req       (dn_req),
      .dn_main      (dn_main),
      .dn_kind      (dn_kind),
      .dn_state     (dn_state),
      .dn_ack       (dn_ack),
      .dn_poison    (dn_poison),
      .dn_err       (dn_err),
      .dn_value     (atomic.old_value),
      .dn_old_poison(atomic.old_poison),
      .dn_grant     (dn_grant),
      .dn_grant_main(dn_grant_main),
      .f2_rd_valid  (mem_rd_valid),
      .f2_rd_trk    (f2.lk.trk),
      .f2_rd_line   (line_of(f2.lk.req.addr)),
      .rd_req       (rd_req),
      .rd_grant     (rd_grant),
      .wr_req       (wr_req),
      .wr_masked    (wr_masked),
      .wr_poison    (wr_poison),
      .wr_poison_beats(wr_poison_beats),
      .wr_grant     (wr_grant),
      .lost_req     (lost_req),
      .lost_grant   (lost_grant),
      .lost         (err.lost),
      .lost_line    (err.lost_line),
      .snp          (snp),
      .dn           (dn),
      .mem          (mem)
  );

  // ---------------------------------------------------------------------------
  // AGENT TIMERS
  // ---------------------------------------------------------------------------
  eh_pe_timer u_timer (
      .clk            (clk),
      .rst_n          (rst_n),
      .limit          (fence.limit),
      .entry          (trk.entry),
      .timeout_req    (timeout_req),
      .tick           (tick),
      .timeout_grant  (timeout_grant),
      .trk_timeout    (fence.trk_timeout),
      .trk_timeout_trk(fence.trk_timeout_trk)
  );

endmodule
