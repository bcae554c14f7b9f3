// Unit testbench of the fence control: tick period, one fence a cycle, records, sweep and re-admission.
module tb_fence_ctl;
  import eh_pkg::*;

  localparam int unsigned NUM_CLUSTERS = 8;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  eh_fence_if fence_if ();
  eh_walk_if walk_if ();
  eh_err_if err_if ();
  eh_trk_ctl_if trk_if ();

  eh_fence_ctl #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .fence(fence_if.ctl),
      .walk (walk_if.fence),
      .err  (err_if.fencing),
      .trk  (trk_if.monitor)
  );

  // one agent wait timer on the shared tick, as the snoop unit keeps per cluster
  logic wait_run;
  logic wait_expired;

  eh_agent_timer u_wait (
      .clk    (clk),
      .rst_n  (rst_n),
      .run    (wait_run),
      .restart(1'b0),
      .tick   (fence_if.tick),
      .expired(wait_expired)
  );

  int unsigned errors;
  int unsigned checks;
  longint      cycle;

  task automatic check(input string what, input logic ok);
    checks++;
    if (!ok) begin
      errors++;
      $error("cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  function automatic void idle();
    fence_if.force_fence            = '0;
    fence_if.readmit_req            = '0;
    fence_if.snp_timeout            = '0;
    fence_if.snp_timeout_trk        = '0;
    fence_if.trk_timeout            = '0;
    fence_if.trk_timeout_trk        = '0;
    fence_if.link_timeout           = '0;
    fence_if.link_timeout_trk       = '0;
    fence_if.snp_credit_timeout     = '0;
    fence_if.snp_credit_timeout_trk = '0;
    fence_if.resv_timeout           = '0;
    walk_if.sweep_done              = '0;
  endfunction

  // one cycle: inputs at the negative edge, outputs sampled just before the next one
  task automatic step();
    @(posedge clk);
    cycle++;
    #1;
    idle();
  endtask

  function automatic logic [LINE_ADDR_W-1:0] line_of_trk(int t);
    return LINE_ADDR_W'(26'h0123400 + t * 3);
  endfunction

  // ---------------------------------------------------------------------------
  // TIMEOUT WRITTEN DURING A WAIT
  // ---------------------------------------------------------------------------
  // Both offsets count from a tick of the old limit. The wait runs from start_at until its timer
  // expires, and the new limit is seen from write_at on.
  task automatic wait_across_write(input int old_limit, input int new_limit, input int start_at,
                                   input int write_at, output longint waited);
    longint tick_at;
    longint started;
    fence_if.limit = TIMEOUT_W'(old_limit);
    wait_run = 1'b0;
    for (int seen = 0; seen < 2;) begin
      step();
      if (fence_if.tick) seen++;
    end
    tick_at = cycle;
    started = -1;
    waited  = -1;
    for (int n = 0; n < 4 * 65536; n++) begin
      if (cycle - tick_at == write_at) fence_if.limit = TIMEOUT_W'(new_limit);
      if (cycle - tick_at == start_at) begin
        wait_run = 1'b1;
        started  = cycle;
      end
      step();
      if (wait_expired) begin
        waited = cycle - started;
        break;
      end
    end
    wait_run = 1'b0;
    step();
  endtask

  // The earliest expiry is bounded by the smaller limit and the latest by the larger one when the
  // wait runs across the write, and by the new limit alone when it starts with the write or later.
  task automatic check_wait_bounds(input int old_limit, input int new_limit, input int start_at,
                                   input int write_at);
    longint waited;
    int     low;
    int     high;
    wait_across_write(old_limit, new_limit, start_at, write_at, waited);
    if (start_at < write_at) begin
      low  = (old_limit < new_limit) ? old_limit : new_limit;
      high = (old_limit > new_limit) ? old_limit : new_limit;
    end else begin
      low  = new_limit;
      high = new_limit;
    end
    check($sformatf("limit %0d to %0d written at %0d, wait from %0d ran %0d cycles, bounds %0d to %0d",
                    old_limit, new_limit, write_at, start_at, waited, low, high + high / 4 + 16),
          waited >= low && waited <= high + high / 4 + 16);
  endtask

  // ---------------------------------------------------------------------------
  // EXPECTED FENCES
  // ---------------------------------------------------------------------------
  // The model keeps the clusters asked and not yet fenced, fences the lowest one a cycle and expects
  // its record one cycle after fence_now.
  typedef struct {
    int                     cluster;
    int                     cause;
    logic [LINE_ADDR_W-1:0] line;
  } record_t;

  record_t expected_records[$];
  int      records_seen;

  always @(posedge clk) begin
    if (rst_n && err_if.fence) begin
      records_seen++;
      if (expected_records.size() == 0) begin
        check("fence record without a fence", 1'b0);
      end else begin
        automatic record_t r = expected_records.pop_front();
        check($sformatf("record cluster %0d, expected %0d", err_if.fence_cluster, r.cluster),
              int'(err_if.fence_cluster) == r.cluster);
        check($sformatf("record cause %0d, expected %0d", err_if.fence_cause, r.cause),
              int'(err_if.fence_cause) == r.cause);
        check($sformatf("record line %h, expected %h", err_if.fence_line, r.line),
              err_if.fence_line == r.line);
      end
    end
  end

  // fence_now is the first cycle of fenced and readmit the first cycle without it
  logic [MAX_CLUSTERS-1:0] fenced_before;

  always @(posedge clk) begin
    if (rst_n) begin
      check("fence_now is the first fenced cycle", fence_if.fence_now == (fence_if.fenced & ~fenced_before));
      check("readmit is the first cycle out of the fence",
            fence_if.readmit == (fenced_before & ~fence_if.fenced));
      check("at most one fence a cycle", $onehot0(fence_if.fence_now));
      check("sweep asked only for fenced clusters", (walk_if.sweep_req & ~fence_if.fenced) == '0);
    end
    fenced_before <= rst_n ? fence_if.fenced : '0;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  initial begin
    longint ticks[$];
    errors       = 0;
    checks       = 0;
    cycle        = 0;
    records_seen = 0;
    rst_n        = 1'b0;
    wait_run     = 1'b0;
    idle();
    fence_if.peer_fenced = '0;
    fence_if.peer_armed  = '1;
    fence_if.limit = TIMEOUT_W'(1024);
    trk_if.open    = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      trk_if.entry[t]       = '0;
      trk_if.entry[t].op    = TOP_READ_SHARED;
      trk_if.entry[t].agent = AGENT_W'(t % 10);
      trk_if.entry[t].addr  = {line_of_trk(t), OFFSET_W'(0)};
    end
    repeat (3) step();
    rst_n = 1'b1;

    // TICK PERIOD: a quarter of the limit rounded up, and 4 below the least limit of 16
    for (int k = 0; k < 3; k++) begin
      int limit;
      int period;
      limit  = (k == 0) ? 1024 : (k == 1) ? 101 : 5;
      period = (limit < 16) ? 4 : (limit + 3) / 4;
      fence_if.limit = TIMEOUT_W'(limit);
      repeat (2 * 1024) step();
      ticks.delete();
      for (int n = 0; ticks.size() < 4 && n < 4 * 1024; n++) begin
        step();
        if (fence_if.tick) ticks.push_back(cycle);
      end
      check($sformatf("ticks seen for limit %0d", limit), ticks.size() == 4);
      for (int i = 1; i < ticks.size(); i++) begin
        check($sformatf("tick period %0d for limit %0d, expected %0d", ticks[i] - ticks[i-1], limit,
                        period), ticks[i] - ticks[i-1] == period);
      end
    end
    fence_if.limit = TIMEOUT_W'(1024);

    // TIMEOUT WRITES
    // A snoop waits from 10 cycles before a tick of a 4096 limit, TIMEOUT drops to 1024 in the cycle
    // after that tick and the answer comes 900 cycles after the snoop. The wait must not run out.
    begin
      longint waited;
      wait_across_write(4096, 1024, 1024 - 10, 1024 + 1, waited);
      check($sformatf("wait across a lowered limit ran out after %0d cycles, before the answer at 900",
                      waited), waited > 900);
    end
    begin
      automatic int limits[8][2] = '{'{4096, 1024}, '{1024, 4096}, '{1024, 16}, '{16, 1024},
                                    '{101, 64}, '{64, 101}, '{4096, 4000}, '{20, 17}};
      for (int p = 0; p < 8; p++) begin
        int old_quarter;
        old_quarter = (limits[p][0] + 3) / 4;
        for (int w = 0; w < 6; w++) begin
          int write_at;
          write_at = old_quarter + (w * old_quarter) / 5 + ((w == 5) ? old_quarter / 5 - 1 : 0);
          for (int a = 0; a < 5; a++) begin
            automatic int starts[5] = '{0, write_at - old_quarter, write_at - 1, write_at, write_at + 3};
            if (starts[a] >= 0) check_wait_bounds(limits[p][0], limits[p][1], starts[a], write_at);
          end
        end
      end
    end
    fence_if.limit = TIMEOUT_W'(1024);
    repeat (2 * 1024) step();

    // ONE FENCE A CYCLE, CAUSES AND LINES
    // Five clusters time out in one cycle through every source. The first is fenced in the next cycle
    // and the others one a cycle, lowest first.
    fence_if.snp_timeout[5]         = 1'b1;
    fence_if.snp_timeout_trk        = TRK_W'(7);
    fence_if.trk_timeout[2]         = 1'b1;
    fence_if.trk_timeout_trk        = TRK_W'(12);
    fence_if.link_timeout[6]        = 1'b1;
    fence_if.link_timeout_trk       = TRK_W'(20);
    fence_if.snp_credit_timeout[3]  = 1'b1;
    fence_if.snp_credit_timeout_trk = TRK_W'(30);
    fence_if.resv_timeout[1]        = 1'b1;
    expected_records.push_back('{1, 1, '0});
    expected_records.push_back('{2, 1, line_of_trk(12)});
    expected_records.push_back('{3, 2, line_of_trk(30)});
    expected_records.push_back('{5, 0, line_of_trk(7)});
    expected_records.push_back('{6, 2, line_of_trk(20)});
    step();
    for (int k = 0; k < 5; k++) begin
      automatic int order[5] = '{1, 2, 3, 5, 6};
      check($sformatf("fence %0d of the burst names cluster %0d", k, order[k]),
            fence_if.fence_now == MAX_CLUSTERS'(1 << order[k]));
      // a second timeout of a cluster already fenced or waiting is ignored
      if (k == 1) begin
        fence_if.snp_timeout[1] = 1'b1;
        fence_if.snp_timeout[6] = 1'b1;
      end
      step();
    end
    check("five clusters fenced", fence_if.fenced == 8'b0110_1110);
    fence_if.force_fence[0] = 1'b1;
    expected_records.push_back('{0, 3, '0});
    step();
    check("forced fence", fence_if.fence_now == 8'b0000_0001);
    repeat (3) step();
    check("one record per fence", records_seen == 6 && expected_records.size() == 0);
    check("every fenced cluster is swept", walk_if.sweep_req == fence_if.fenced);

    // SWEEP AND RE-ADMISSION
    // A READMIT before the sweep, or while a request of the cluster is open, is ignored. With the other
    // slice's arm tied high a taken READMIT re-admits the cluster one cycle after it arms it.
    fence_if.readmit_req = 8'b0000_0110;
    step();
    check("no re-admission before the sweep", fence_if.fenced == 8'b0110_1111 && fence_if.readmit == '0);
    walk_if.sweep_done = 8'b0000_0110;
    step();
    check("swept clusters leave the sweep", walk_if.sweep_req == 8'b0110_1001);
    trk_if.open[12] = 1'b1;  // agent 2
    repeat (2) step();
    fence_if.readmit_req = 8'b0000_0110;
    step();
    check("cluster 1 armed, cluster 2 held by its open request",
          fence_if.armed == 8'b0000_0010 && fence_if.readmit == '0 && fence_if.fenced == 8'b0110_1111);
    step();
    check("cluster 1 re-admitted the cycle after its arm",
          fence_if.readmit == 8'b0000_0010 && fence_if.fenced == 8'b0110_1101 && fence_if.armed == '0);
    trk_if.open[12] = 1'b0;
    repeat (2) step();
    fence_if.readmit_req = 8'b0000_0100;
    repeat (2) step();
    check("cluster 2 re-admitted once its request closed", fence_if.readmit == 8'b0000_0100);

    // a cluster fenced while another's sweep runs waits for a pass of its own
    fence_if.force_fence[4] = 1'b1;
    expected_records.push_back('{4, 3, '0});
    step();
    check("cluster 4 fenced during the sweep", fence_if.fenced[4] && walk_if.sweep_req[4]);
    walk_if.sweep_done = 8'b0000_1000;
    step();
    check("only cluster 3 swept", walk_if.sweep_req == 8'b0111_0001);
    fence_if.readmit_req = 8'b0001_1000;
    repeat (2) step();
    check("only the swept cluster re-admitted", fence_if.readmit == 8'b0000_1000);
    fence_if.trk_timeout[3] = 1'b1;
    fence_if.trk_timeout_trk = TRK_W'(3);
    expected_records.push_back('{3, 1, line_of_trk(3)});
    step();
    check("a re-admitted cluster can be fenced again", fence_if.fence_now == 8'b0000_1000);
    check("and must be swept again", walk_if.sweep_req[3]);
    repeat (3) step();

    // a forced fence that meets a timeout of the same cluster keeps the timeout's cause and line
    fence_if.force_fence[7]  = 1'b1;
    fence_if.snp_timeout[7]  = 1'b1;
    fence_if.snp_timeout_trk = TRK_W'(9);
    expected_records.push_back('{7, 0, line_of_trk(9)});
    step();
    check("cluster 7 fenced once", fence_if.fence_now == 8'b1000_0000);
    step();
    check("no second fence of cluster 7", fence_if.fence_now == '0 && fence_if.fenced[7]);
    repeat (3) step();
    check("every record seen", expected_records.size() == 0);

    // PEER FENCE
    // The other slice fences cluster 2 as cluster 1 times out here. The peer fence goes first, in the
    // next cycle, and the own timeout waits a cycle.
    fence_if.peer_fenced[2]  = 1'b1;
    fence_if.snp_timeout[1]  = 1'b1;
    fence_if.snp_timeout_trk = TRK_W'(5);
    expected_records.push_back('{2, 4, '0});
    expected_records.push_back('{1, 0, line_of_trk(5)});
    step();
    check("peer fence in the cycle after the other slice's", fence_if.fence_now == 8'b0000_0100);
    step();
    check("own timeout fenced after the peer fence", fence_if.fence_now == 8'b0000_0010);
    fence_if.peer_fenced[1] = 1'b1;
    step();
    check("a peer fence of a cluster fenced here is ignored", fence_if.fence_now == '0);
    repeat (3) step();
    check("every peer record seen", expected_records.size() == 0);

    // JOINT RE-ADMISSION
    // Clusters 1 and 2 are fenced in both slices. Both are armed here and stay fenced until the other
    // slice arms them too, and the cluster the other slice re-admits with this one is not fenced again.
    fence_if.peer_armed = '0;
    walk_if.sweep_done  = 8'b0000_0110;
    step();
    fence_if.readmit_req = 8'b0000_0110;
    step();
    check("clusters 1 and 2 armed", fence_if.armed == 8'b0000_0110);
    for (int k = 0; k < 20; k++) begin
      if (k == 10) fence_if.readmit_req = 8'b0000_0110;
      step();
      check("armed clusters stay fenced until the other slice arms them",
            fence_if.armed == 8'b0000_0110 && fence_if.fenced[2:1] == 2'b11 && fence_if.readmit == '0 &&
            walk_if.sweep_req[2:1] == 2'b00);
    end
    fence_if.peer_armed[2] = 1'b1;
    step();
    check("cluster 2 re-admitted in the cycle after both arms",
          fence_if.readmit == 8'b0000_0100 && !fence_if.fenced[2] && fence_if.armed == 8'b0000_0010);
    fence_if.peer_armed[2]  = 1'b0;
    fence_if.peer_fenced[2] = 1'b0;
    repeat (4) begin
      step();
      check("no fence after the joint re-admission", !fence_if.fenced[2] && fence_if.fence_now == '0);
    end
    check("cluster 1 still fenced and armed", fence_if.fenced[1] && fence_if.armed == 8'b0000_0010);

    check("tick checker clean", u_dut.u_fence_ctl_sva.failures == 0);
    if (errors == 0) $display("tb_fence_ctl: PASS (%0d checks)", checks);
    else begin
      $display("tb_fence_ctl: FAIL (%0d of %0d checks)", errors, checks);
      $fatal(1, "tb_fence_ctl failed");
    end
    $finish;
  end

endmodule
