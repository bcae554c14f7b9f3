// Shared tick of the tracker agent timers and the report of their expiries to fence control.
module eh_pe_timer
  import eh_pkg::*;
  import eh_pe_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic         [TIMEOUT_W-1:0] limit,
    input trk_req_t     [  NUM_TRK-1:0] entry,
    input logic         [  NUM_TRK-1:0] timeout_req,

    output logic                        tick,
    output logic        [  NUM_TRK-1:0] timeout_grant,
    output logic        [MAX_CLUSTERS-1:0] trk_timeout,
    output logic        [    TRK_W-1:0] trk_timeout_trk
);

  localparam logic [TIMEOUT_W-1:0] LIMIT_MIN = TIMEOUT_W'(16);
  localparam int unsigned PERIOD_W = TIMEOUT_W - 1;

  // ---------------------------------------------------------------------------
  // PRESCALER
  // ---------------------------------------------------------------------------
  // A tick every quarter of the limit, rounded up. A tracker counts five ticks, so it runs out after
  // more than the limit and at most 1.25 times the limit plus four cycles.
  logic [TIMEOUT_W-1:0] limit_used;
  logic [ PERIOD_W-1:0] period_q;
  logic [ PERIOD_W-1:0] count_q;

  assign limit_used = (limit < LIMIT_MIN) ? LIMIT_MIN : limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q <= PERIOD_W'(256);
      count_q  <= '0;
      tick     <= 1'b0;
    end else begin
      period_q <= PERIOD_W'(({1'b0, limit_used} + (TIMEOUT_W + 1)'(3)) >> 2);
      if (count_q >= period_q - 1'b1) begin
        count_q <= '0;
        tick    <= 1'b1;
      end else begin
        count_q <= count_q + 1'b1;
        tick    <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // REPORT
  // ---------------------------------------------------------------------------
  // Trackers that run out on the same tick are reported one a cycle, round robin. The pointer moves a
  // cycle after the grant, from the registered grant, to keep the spread off the pick. The granted
  // tracker drops its request at once, so the late pointer cannot grant it twice.
  logic [  NUM_TRK-1:0] after_q;
  logic [  NUM_TRK-1:0] pick_q;
  logic [  NUM_TRK-1:0] pick;
  logic [  AGENT_W-1:0] agent_sel;

  assign pick = rr_pick(timeout_req, after_q);
  assign timeout_grant = pick;

  always_comb begin
    agent_sel = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      agent_sel = agent_sel | (pick[t] ? entry[t].agent : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_q         <= '0;
      pick_q          <= '0;
      trk_timeout     <= '0;
      trk_timeout_trk <= '0;
    end else begin
      trk_timeout     <= (timeout_req != '0) ? MAX_CLUSTERS'(1) << agent_sel[2:0] : '0;
      trk_timeout_trk <= index_of(pick);
      pick_q          <= pick;
      if (pick_q != '0) begin
        after_q <= spread_up(pick_q << 1);
      end
    end
  end

endmodule
