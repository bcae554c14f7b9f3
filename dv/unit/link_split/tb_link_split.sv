// Unit testbench of the link split with a cluster model and two slice link models.

module tb_link_split;
  import eh_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned FENCES = 12;
  localparam int unsigned INIT_CYCLES = 40;
  localparam int unsigned CHANNELS = 3;  // REQ, RSP up, DAT up; SNP, RSP down, DAT down
  localparam int unsigned REQ = 0;
  localparam int unsigned RSPU = 1;
  localparam int unsigned DATU = 2;
  localparam int unsigned SNP = 0;
  localparam int unsigned RSPD = 1;
  localparam int unsigned DATD = 2;
  localparam int unsigned UP_CREDITS[CHANNELS] = '{REQ_CREDITS, RSP_UP_CREDITS, DAT_UP_CREDITS};
  localparam int unsigned DOWN_MAX = (1 << CREDIT_W) - 1;
  localparam int unsigned SPLIT_FIFO = 4;  // split entries per slice and downstream channel
  localparam string UP_NAME[CHANNELS] = '{"REQ", "RSP up", "DAT up"};
  localparam string DOWN_NAME[CHANNELS] = '{"SNP", "RSP down", "DAT down"};

  logic                  clk;
  logic                  rst_n;
  logic                  init_done;
  logic [NUM_SLICES-1:0] fenced;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic         cl_req_valid;
  req_flit_t    cl_req_flit;
  logic         cl_req_credit;
  logic         cl_snp_valid;
  snp_flit_t    cl_snp_flit;
  logic         cl_snp_slice;
  logic         cl_snp_credit;
  logic         cl_rspu_valid;
  rsp_up_flit_t cl_rspu_flit;
  logic         cl_rspu_slice;
  logic         cl_rspu_credit;
  logic         cl_rspd_valid;
  rsp_dn_flit_t cl_rspd_flit;
  logic         cl_rspd_slice;
  logic         cl_rspd_credit;
  logic         cl_datu_valid;
  dat_up_flit_t cl_datu_flit;
  logic         cl_datu_slice;
  logic         cl_datu_credit;
  logic         cl_datd_valid;
  dat_dn_flit_t cl_datd_flit;
  logic         cl_datd_slice;
  logic         cl_datd_credit;

  logic         [NUM_SLICES-1:0] sl_req_valid;
  req_flit_t    [NUM_SLICES-1:0] sl_req_flit;
  logic         [NUM_SLICES-1:0] sl_req_credit;
  logic         [NUM_SLICES-1:0] sl_snp_valid;
  snp_flit_t    [NUM_SLICES-1:0] sl_snp_flit;
  logic         [NUM_SLICES-1:0] sl_snp_credit;
  logic         [NUM_SLICES-1:0] sl_rspu_valid;
  rsp_up_flit_t [NUM_SLICES-1:0] sl_rspu_flit;
  logic         [NUM_SLICES-1:0] sl_rspu_credit;
  logic         [NUM_SLICES-1:0] sl_rspd_valid;
  rsp_dn_flit_t [NUM_SLICES-1:0] sl_rspd_flit;
  logic         [NUM_SLICES-1:0] sl_rspd_credit;
  logic         [NUM_SLICES-1:0] sl_datu_valid;
  dat_up_flit_t [NUM_SLICES-1:0] sl_datu_flit;
  logic         [NUM_SLICES-1:0] sl_datu_credit;
  logic         [NUM_SLICES-1:0] sl_datd_valid;
  dat_dn_flit_t [NUM_SLICES-1:0] sl_datd_flit;
  logic         [NUM_SLICES-1:0] sl_datd_credit;

  eh_link_split dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .fenced        (fenced),
      .cl_req_valid  (cl_req_valid),
      .cl_req_flit   (cl_req_flit),
      .cl_req_credit (cl_req_credit),
      .cl_snp_valid  (cl_snp_valid),
      .cl_snp_flit   (cl_snp_flit),
      .cl_snp_slice  (cl_snp_slice),
      .cl_snp_credit (cl_snp_credit),
      .cl_rspu_valid (cl_rspu_valid),
      .cl_rspu_flit  (cl_rspu_flit),
      .cl_rspu_slice (cl_rspu_slice),
      .cl_rspu_credit(cl_rspu_credit),
      .cl_rspd_valid (cl_rspd_valid),
      .cl_rspd_flit  (cl_rspd_flit),
      .cl_rspd_slice (cl_rspd_slice),
      .cl_rspd_credit(cl_rspd_credit),
      .cl_datu_valid (cl_datu_valid),
      .cl_datu_flit  (cl_datu_flit),
      .cl_datu_slice (cl_datu_slice),
      .cl_datu_credit(cl_datu_credit),
      .cl_datd_valid (cl_datd_valid),
      .cl_datd_flit  (cl_datd_flit),
      .cl_datd_slice (cl_datd_slice),
      .cl_datd_credit(cl_datd_credit),
      .sl_req_valid  (sl_req_valid),
      .sl_req_flit   (sl_req_flit),
      .sl_req_credit (sl_req_credit),
      .sl_snp_valid  (sl_snp_valid),
      .sl_snp_flit   (sl_snp_flit),
      .sl_snp_credit (sl_snp_credit),
      .sl_rspu_valid (sl_rspu_valid),
      .sl_rspu_flit  (sl_rspu_flit),
      .sl_rspu_credit(sl_rspu_credit),
      .sl_rspd_valid (sl_rspd_valid),
      .sl_rspd_flit  (sl_rspd_flit),
      .sl_rspd_credit(sl_rspd_credit),
      .sl_datu_valid (sl_datu_valid),
      .sl_datu_flit  (sl_datu_flit),
      .sl_datu_credit(sl_datu_credit),
      .sl_datd_valid (sl_datd_valid),
      .sl_datd_flit  (sl_datd_flit),
      .sl_datd_credit(sl_datd_credit)
  );

  // ---------------------------------------------------------------------------
  // STATE OF THE CLUSTER AND SLICE MODELS
  // ---------------------------------------------------------------------------
  // flits sent and not yet seen at the far end, per slice
  req_flit_t    req_expected [NUM_SLICES][$];
  rsp_up_flit_t rspu_expected[NUM_SLICES][$];
  dat_up_flit_t datu_expected[NUM_SLICES][$];
  snp_flit_t    snp_expected [NUM_SLICES][$];
  rsp_dn_flit_t rspd_expected[NUM_SLICES][$];
  dat_dn_flit_t datd_expected[NUM_SLICES][$];

  // cluster
  int unsigned  cluster_held [CHANNELS];  // upstream credits the cluster holds
  int unsigned  cluster_depth[CHANNELS];  // downstream buffers it owns
  int unsigned  cluster_frees[CHANNELS][$];  // cycles at which a downstream credit goes back
  bit           cluster_waits;  // re-admitted, no credit from the split seen yet

  // slices
  int unsigned  slice_held   [NUM_SLICES][CHANNELS];  // downstream credits the slice holds
  int unsigned  slice_given  [NUM_SLICES][CHANNELS];  // upstream credits the split holds
  int unsigned  slice_frees  [NUM_SLICES][CHANNELS][$];
  int unsigned  slice_beats  [NUM_SLICES];  // DAT down beats left of the message being sent
  dat_dn_flit_t slice_message[NUM_SLICES];
  bit           slice_silent [NUM_SLICES];  // reopened, no credit sent to the split yet
  int unsigned  slice_init_at[NUM_SLICES];

  // round robin on the merged channels
  int unsigned  waiting_since[NUM_SLICES][CHANNELS];
  int unsigned  passed_over  [NUM_SLICES][CHANNELS];

  bit           random_on;
  bit           cluster_quiet;  // the fenced cluster stops its junk before the link reopens
  int unsigned  send_percent;
  int unsigned  credit_percent;
  bit           isolated_q;
  int unsigned  probe_up;  // slice of a lone REQ to send, or NUM_SLICES
  int unsigned  probe_down;  // slice of a lone SNP to send, or NUM_SLICES
  int unsigned  probe_slice;  // slice of the lone flit on its way
  int unsigned  probe_cycle;
  bit           probe_open;
  int unsigned  cycle;
  int unsigned  errors;
  int unsigned  up_flits  [CHANNELS];
  int unsigned  down_flits[CHANNELS];
  int unsigned  dropped;  // flits sent by the cluster while fenced
  bit           rogue_on;  // the cluster also sends REQ flits while it holds no REQ credit
  int unsigned  rogue_early;  // REQ flits without a credit, before init_done
  int unsigned  rogue_late;
  int unsigned  early_credits;  // cluster credits returned before init_done
  int unsigned  fences_done;
  int unsigned  resets_done;
  int unsigned  both_waiting;

  task automatic fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM FLITS
  // ---------------------------------------------------------------------------
  function automatic logic [ADDR_W-1:0] random_addr();
    logic [19:0] page = 20'($urandom_range(255));
    if ($urandom_range(3) == 0) page = 20'($urandom());
    return {page, 6'($urandom()), 6'($urandom())};
  endfunction

  function automatic req_flit_t random_req();
    req_flit_t flit = req_flit_t'({$urandom(), $urandom()});
    flit.addr = random_addr();
    return flit;
  endfunction

  function automatic dat_dn_flit_t random_datd(input bit atomic);
    dat_dn_flit_t flit = dat_dn_flit_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    flit.opcode = atomic ? DATD_ATOMIC_DATA : DATD_COMP_DATA;
    flit.beat   = '0;
    return flit;
  endfunction

  // ---------------------------------------------------------------------------
  // LINK RESTART, AFTER RESET OR RE-ADMISSION
  // ---------------------------------------------------------------------------
  task automatic clear_flits();
    for (int s = 0; s < NUM_SLICES; s++) begin
      req_expected[s].delete();
      rspu_expected[s].delete();
      datu_expected[s].delete();
      snp_expected[s].delete();
      rspd_expected[s].delete();
      datd_expected[s].delete();
      slice_beats[s] = 0;
      for (int c = 0; c < CHANNELS; c++) begin
        slice_given[s][c] = 0;
        slice_frees[s][c].delete();
        passed_over[s][c] = 0;
      end
    end
    for (int c = 0; c < CHANNELS; c++) cluster_frees[c].delete();
  endtask

  // Every count starts as after reset. After reset the cluster returns its buffers from the first cycle,
  // after re-admission once it has seen its first credit.
  task automatic restart_link(input bit reopened);
    clear_flits();
    cluster_waits = reopened;
    for (int c = 0; c < CHANNELS; c++) begin
      cluster_held[c]  = 0;
      cluster_depth[c] = $urandom_range(1, DOWN_MAX);
      for (int i = 0; i < cluster_depth[c]; i++) cluster_frees[c].push_back(cycle);
      for (int s = 0; s < NUM_SLICES; s++) begin
        slice_held[s][c] = 0;
        if (reopened) for (int i = 0; i < UP_CREDITS[c]; i++) slice_frees[s][c].push_back(cycle);
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) slice_silent[s] = reopened;
  endtask

  // ---------------------------------------------------------------------------
  // CHECKS ON EVERY EDGE
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      clear_flits();
      isolated_q = 1'b0;
    end else begin
      automatic bit isolated = fenced != '0;
      if (!isolated && isolated_q) restart_link(1'b1);
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (cycle == slice_init_at[s]) begin
          for (int c = 0; c < CHANNELS; c++) begin
            for (int i = 0; i < UP_CREDITS[c]; i++) slice_frees[s][c].push_back(cycle);
          end
        end
      end

      // the split may pass a flit through in the cycle it takes it
      take_sent(isolated);
      watch_slices(isolated);
      watch_cluster(isolated);
      watch_turns();

      // what the split held when the fence came is discarded
      if (isolated && !isolated_q) clear_flits();
      isolated_q = isolated;
    end
    drive_next();
  end

  task automatic take_sent(input bit isolated);
    if (isolated) begin
      dropped += cl_req_valid + cl_rspu_valid + cl_datu_valid;
      return;
    end
    // a REQ without a credit must vanish, so nothing is expected of it
    if (cl_req_valid && cluster_held[REQ] == 0) begin
      if (init_done) rogue_late++;
      else rogue_early++;
    end else if (cl_req_valid) begin
      req_expected[slice_of(cl_req_flit.addr)].push_back(cl_req_flit);
      cluster_held[REQ]--;
      up_flits[REQ]++;
    end
    if (cl_rspu_valid) begin
      rspu_expected[cl_rspu_slice].push_back(cl_rspu_flit);
      cluster_held[RSPU]--;
      up_flits[RSPU]++;
    end
    if (cl_datu_valid) begin
      datu_expected[cl_datu_slice].push_back(cl_datu_flit);
      cluster_held[DATU]--;
      up_flits[DATU]++;
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sl_snp_valid[s]) begin
        snp_expected[s].push_back(sl_snp_flit[s]);
        slice_held[s][SNP]--;
      end
      if (sl_rspd_valid[s]) begin
        rspd_expected[s].push_back(sl_rspd_flit[s]);
        slice_held[s][RSPD]--;
      end
      if (sl_datd_valid[s]) begin
        datd_expected[s].push_back(sl_datd_flit[s]);
        slice_held[s][DATD]--;
      end
    end
  endtask

  task automatic slice_takes(input int s, input int c, input bit match, input bit present);
    if (!present) begin
      fail($sformatf("slice %0d got a %s flit that the cluster did not send it", s, UP_NAME[c]));
    end else if (!match) begin
      fail($sformatf("slice %0d got a %s flit that is not the next one sent to it", s, UP_NAME[c]));
    end
    if (slice_given[s][c] == 0) begin
      fail($sformatf("slice %0d got a %s flit with every buffer full", s, UP_NAME[c]));
    end else begin
      slice_given[s][c]--;
      slice_frees[s][c].push_back(cycle + $urandom_range(1, 20));
    end
  endtask

  task automatic watch_slices(input bit isolated);
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (!isolated) begin
        slice_given[s][REQ] += sl_req_credit[s];
        slice_given[s][RSPU] += sl_rspu_credit[s];
        slice_given[s][DATU] += sl_datu_credit[s];
        if (sl_req_credit[s] || sl_rspu_credit[s] || sl_datu_credit[s]) slice_silent[s] = 1'b0;
        if (slice_silent[s] && (sl_snp_credit[s] || sl_rspd_credit[s] || sl_datd_credit[s]))
          fail($sformatf("split credited slice %0d after re-admission before the slice's first credit", s));
      end
      if (sl_req_valid[s]) begin
        bit present = req_expected[s].size() != 0;
        slice_takes(s, REQ, present && sl_req_flit[s] === req_expected[s][0], present);
        if (slice_of(sl_req_flit[s].addr) != SLICE_W'(s))
          fail($sformatf("REQ for address %h reached slice %0d", sl_req_flit[s].addr, s));
        if (present) void'(req_expected[s].pop_front());
        if (probe_open && probe_slice == s) begin
          if (cycle != probe_cycle) fail($sformatf("lone REQ took %0d cycles to slice %0d", cycle - probe_cycle, s));
          probe_open = 1'b0;
        end
      end
      if (sl_rspu_valid[s]) begin
        bit present = rspu_expected[s].size() != 0;
        slice_takes(s, RSPU, present && sl_rspu_flit[s] === rspu_expected[s][0], present);
        if (present) void'(rspu_expected[s].pop_front());
      end
      if (sl_datu_valid[s]) begin
        bit present = datu_expected[s].size() != 0;
        slice_takes(s, DATU, present && sl_datu_flit[s] === datu_expected[s][0], present);
        if (present) void'(datu_expected[s].pop_front());
      end

      if (!isolated) begin
        if (sl_snp_credit[s]) slice_held[s][SNP]++;
        if (sl_rspd_credit[s]) slice_held[s][RSPD]++;
        if (sl_datd_credit[s]) slice_held[s][DATD]++;
        for (int c = 0; c < CHANNELS; c++) begin
          if (slice_held[s][c] > DOWN_MAX)
            fail($sformatf("split gave slice %0d more than %0d %s credits", s, DOWN_MAX, DOWN_NAME[c]));
        end
      end
    end
  endtask

  task automatic cluster_takes(input int c, input bit slice, input bit match, input bit present);
    if (!present) begin
      fail($sformatf("cluster got a %s flit marked slice %0d that the slice did not send", DOWN_NAME[c], slice));
    end else if (!match) begin
      fail($sformatf("cluster got a %s flit marked slice %0d that is not that slice's next one",
                     DOWN_NAME[c], slice));
    end
    down_flits[c]++;
    cluster_frees[c].push_back(cycle + $urandom_range(1, 12));
  endtask

  task automatic watch_cluster(input bit isolated);
    if (cl_snp_valid) begin
      bit present = snp_expected[cl_snp_slice].size() != 0;
      cluster_takes(SNP, cl_snp_slice, present && cl_snp_flit === snp_expected[cl_snp_slice][0], present);
      if (present) void'(snp_expected[cl_snp_slice].pop_front());
      if (probe_open && probe_slice == cl_snp_slice) begin
        if (cycle - probe_cycle > 1) fail($sformatf("lone SNP took %0d cycles from slice %0d", cycle - probe_cycle,
                                                    cl_snp_slice));
        probe_open = 1'b0;
      end
    end
    if (cl_rspd_valid) begin
      bit present = rspd_expected[cl_rspd_slice].size() != 0;
      cluster_takes(RSPD, cl_rspd_slice, present && cl_rspd_flit === rspd_expected[cl_rspd_slice][0], present);
      if (present) void'(rspd_expected[cl_rspd_slice].pop_front());
    end
    if (cl_datd_valid) begin
      bit present = datd_expected[cl_datd_slice].size() != 0;
      cluster_takes(DATD, cl_datd_slice, present && cl_datd_flit === datd_expected[cl_datd_slice][0], present);
      if (present) void'(datd_expected[cl_datd_slice].pop_front());
    end

    if (!init_done) early_credits += cl_req_credit + cl_rspu_credit + cl_datu_credit;
    if (!isolated) begin
      if (cl_req_credit || cl_rspu_credit || cl_datu_credit) cluster_waits = 1'b0;
      cluster_held[REQ] += cl_req_credit;
      cluster_held[RSPU] += cl_rspu_credit;
      cluster_held[DATU] += cl_datu_credit;
      for (int c = 0; c < CHANNELS; c++) begin
        if (cluster_held[c] > UP_CREDITS[c])
          fail($sformatf("cluster holds %0d %s credits, more than %0d", cluster_held[c], UP_NAME[c],
                         UP_CREDITS[c]));
      end
    end
  endtask

  // A slice with a flit waiting in the split is passed over at most once by the other slice.
  task automatic watch_turns();
    bit [NUM_SLICES-1:0] starts[CHANNELS];
    starts[SNP]  = NUM_SLICES'(cl_snp_valid) << cl_snp_slice;
    starts[RSPD] = NUM_SLICES'(cl_rspd_valid) << cl_rspd_slice;
    starts[DATD] = NUM_SLICES'(cl_datd_valid && cl_datd_flit.beat == '0) << cl_datd_slice;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        int unsigned held;
        case (c)
          SNP: held = snp_expected[s].size();
          RSPD: held = rspd_expected[s].size();
          default: held = datd_expected[s].size();
        endcase
        if (held == 0 || starts[c][s]) begin
          waiting_since[s][c] = cycle;
          passed_over[s][c]   = 0;
        end else if (starts[c][1-s] && cycle > waiting_since[s][c] + 1) begin
          passed_over[s][c]++;
          if (passed_over[s][c] == 2)
            fail($sformatf("slice %0d passed over twice on %s", s, DOWN_NAME[c]));
        end
      end
    end
    both_waiting += snp_expected[0].size() != 0 && snp_expected[1].size() != 0;
  endtask

  // ---------------------------------------------------------------------------
  // STIMULUS
  // ---------------------------------------------------------------------------
  // one credit pulse of a schedule once its time has come
  function automatic bit cluster_due(input int c);
    if (cluster_frees[c].size() != 0 && cluster_frees[c][0] <= cycle && $urandom_range(99) < credit_percent)
    begin
      void'(cluster_frees[c].pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit slice_due(input int s, input int c);
    if (slice_frees[s][c].size() != 0 && slice_frees[s][c][0] <= cycle &&
        $urandom_range(99) < credit_percent) begin
      void'(slice_frees[s][c].pop_front());
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic drive_next();
    bit isolated = fenced != '0;
    bit junk = isolated && !cluster_quiet;
    bit back = rst_n && !cluster_waits;

    // cluster credits for its downstream buffers, junk while fenced
    cl_snp_credit  <= back && (isolated ? junk && $urandom_range(9) == 0 : cluster_due(SNP));
    cl_rspd_credit <= back && (isolated ? junk && $urandom_range(9) == 0 : cluster_due(RSPD));
    cl_datd_credit <= back && (isolated ? junk && $urandom_range(9) == 0 : cluster_due(DATD));
    drive_cluster(isolated);
    for (int s = 0; s < NUM_SLICES; s++) drive_slice(s);
  endtask

  task automatic drive_cluster(input bit isolated);
    cl_req_valid  <= 1'b0;
    cl_rspu_valid <= 1'b0;
    cl_datu_valid <= 1'b0;
    if (!rst_n) return;

    if (isolated) begin
      // a fenced cluster may send anything, credit or not
      if (cluster_quiet) return;
      cl_req_valid  <= random_on && $urandom_range(99) < 20;
      cl_rspu_valid <= random_on && $urandom_range(99) < 20;
      cl_datu_valid <= random_on && $urandom_range(99) < 20;
      cl_req_flit   <= random_req();
      cl_rspu_flit  <= rsp_up_flit_t'($urandom());
      cl_rspu_slice <= $urandom_range(1);
      cl_datu_flit  <= dat_up_flit_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      cl_datu_slice <= $urandom_range(1);
      return;
    end

    if (probe_up < NUM_SLICES) begin
      if (cluster_held[REQ] != 0) begin
        req_flit_t flit = random_req();
        while (slice_of(flit.addr) != SLICE_W'(probe_up)) flit.addr[HASH_LSB] = !flit.addr[HASH_LSB];
        cl_req_valid <= 1'b1;
        cl_req_flit  <= flit;
        probe_slice  = probe_up;
        probe_cycle  = cycle + 1;
        probe_open   = 1'b1;
      end else begin
        fail("no REQ credit held for the lone REQ");
      end
      probe_up = NUM_SLICES;
      return;
    end

    if (random_on && cluster_held[REQ] != 0 && $urandom_range(99) < send_percent) begin
      cl_req_valid <= 1'b1;
      cl_req_flit  <= random_req();
    end else if (rogue_on && cluster_held[REQ] == 0 && $urandom_range(99) < 20) begin
      cl_req_valid <= 1'b1;
      cl_req_flit  <= random_req();
    end
    if (random_on && cluster_held[RSPU] != 0 && $urandom_range(99) < send_percent) begin
      cl_rspu_valid <= 1'b1;
      cl_rspu_flit  <= rsp_up_flit_t'($urandom());
      cl_rspu_slice <= $urandom_range(1);
    end
    if (random_on && cluster_held[DATU] != 0 && $urandom_range(99) < send_percent) begin
      cl_datu_valid <= 1'b1;
      cl_datu_flit  <= dat_up_flit_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
      cl_datu_slice <= $urandom_range(1);
    end
  endtask

  // A slice sends only on credits it holds, stops while it fences the cluster, and sends a DAT down
  // message whole, gaps allowed.
  task automatic drive_slice(input int s);
    bit talk = rst_n && !fenced[s];
    sl_req_credit[s]  <= talk && slice_due(s, REQ);
    sl_rspu_credit[s] <= talk && slice_due(s, RSPU);
    sl_datu_credit[s] <= talk && slice_due(s, DATU);
    sl_snp_valid[s]   <= 1'b0;
    sl_rspd_valid[s]  <= 1'b0;
    sl_datd_valid[s]  <= 1'b0;
    if (!talk) return;

    if (probe_down == s) begin
      if (slice_held[s][SNP] != 0) begin
        sl_snp_valid[s] <= 1'b1;
        sl_snp_flit[s]  <= snp_flit_t'({$urandom(), $urandom()});
        probe_slice = s;
        probe_cycle = cycle + 1;
        probe_open  = 1'b1;
      end else begin
        fail($sformatf("slice %0d holds no SNP credit for the lone SNP", s));
      end
      probe_down = NUM_SLICES;
      return;
    end

    // a DAT down message already started is finished even once traffic stops
    if (slice_held[s][DATD] != 0 && (slice_beats[s] != 0 ? $urandom_range(99) < 80 :
                                     random_on && $urandom_range(99) < send_percent + 20)) begin
      dat_dn_flit_t flit;
      if (slice_beats[s] == 0) begin
        bit atomic = $urandom_range(4) == 0;
        slice_message[s] = random_datd(atomic);
        slice_beats[s]   = atomic ? 1 : BEATS;
      end
      flit = slice_message[s];
      flit.data = {$urandom(), $urandom(), $urandom(), $urandom()};
      flit.poison = $urandom_range(7) == 0;
      slice_message[s].beat++;
      slice_beats[s]--;
      sl_datd_valid[s] <= 1'b1;
      sl_datd_flit[s]  <= flit;
    end
    if (!random_on) return;

    if (slice_held[s][SNP] != 0 && $urandom_range(99) < send_percent) begin
      sl_snp_valid[s] <= 1'b1;
      sl_snp_flit[s]  <= snp_flit_t'({$urandom(), $urandom()});
    end
    if (slice_held[s][RSPD] != 0 && $urandom_range(99) < send_percent) begin
      rsp_dn_flit_t flit = rsp_dn_flit_t'($urandom());
      // RetryAck and PCrdGrant carry htid 0, the slice bit goes on top at the cluster
      if (flit.opcode == RSPD_RETRY_ACK || flit.opcode == RSPD_PCRD_GRANT) flit.htid = '0;
      sl_rspd_valid[s] <= 1'b1;
      sl_rspd_flit[s]  <= flit;
    end
  endtask

  // a hang ends the run as a failure
  initial begin
    repeat (300000) @(posedge clk);
    $error("watchdog: no end after 300000 cycles");
    $display("FAIL tb_link_split: hang");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // SEQUENCE
  // ---------------------------------------------------------------------------
  function automatic int unsigned flits_left();
    int unsigned left = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      left += req_expected[s].size() + rspu_expected[s].size() + datu_expected[s].size();
      left += snp_expected[s].size() + rspd_expected[s].size() + datd_expected[s].size() + slice_beats[s];
    end
    return left;
  endfunction

  task automatic wait_idle();
    random_on = 1'b0;
    repeat (4) @(posedge clk);
    while (flits_left() != 0) @(posedge clk);
    repeat (60) @(posedge clk);
  endtask

  // With nothing in flight every credit is back where it started.
  task automatic check_counts(input string when);
    for (int c = 0; c < CHANNELS; c++) begin
      if (cluster_held[c] != UP_CREDITS[c])
        fail($sformatf("%s: cluster holds %0d %s credits, not %0d", when, cluster_held[c], UP_NAME[c],
                       UP_CREDITS[c]));
      if (cluster_frees[c].size() != 0) fail($sformatf("%s: cluster %s credits not returned", when, DOWN_NAME[c]));
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (slice_held[s][c] != SPLIT_FIFO) begin
          fail($sformatf("%s: slice %0d holds %0d %s credits, not %0d", when, s, slice_held[s][c],
                         DOWN_NAME[c], SPLIT_FIFO));
        end
        if (slice_given[s][c] != UP_CREDITS[c] || slice_frees[s][c].size() != 0)
          fail($sformatf("%s: split holds %0d %s credits of slice %0d, not %0d", when, slice_given[s][c],
                         UP_NAME[c], s, UP_CREDITS[c]));
      end
    end
  endtask

  task automatic reset_and_init(input int first, input int second);
    rst_n     <= 1'b0;
    init_done <= 1'b0;
    fenced    <= '0;
    random_on = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    slice_init_at[first]  = cycle + 1 + 8;
    slice_init_at[second] = cycle + 1 + 24;
    restart_link(1'b0);
    rogue_on = 1'b1;
    repeat (INIT_CYCLES) @(posedge clk);
    init_done <= 1'b1;
    @(posedge clk);
    rogue_on = 1'b0;
  endtask

  // A slice fences the cluster; the other follows one or two cycles later, or in the same cycle. Both
  // drop their fenced bits together once both have re-admitted.
  task automatic fence_once(input int first, input int lag, input int length);
    @(negedge clk);
    fenced[first] = 1'b1;
    repeat (lag) @(negedge clk);
    fenced[1-first] = 1'b1;
    repeat (length) @(negedge clk);
    cluster_quiet = 1'b1;
    @(negedge clk);
    fenced = '0;
    cluster_quiet = 1'b0;
    fences_done++;
  endtask

  task automatic probe(input int up_slice, input int down_slice);
    @(negedge clk);
    probe_up   = up_slice;
    probe_down = NUM_SLICES;
    repeat (4) @(posedge clk);
    if (probe_open) fail($sformatf("lone REQ for slice %0d never arrived", up_slice));
    probe_open = 1'b0;
    @(negedge clk);
    probe_down = down_slice;
    repeat (4) @(posedge clk);
    if (probe_open) fail($sformatf("lone SNP from slice %0d never arrived", down_slice));
    probe_open = 1'b0;
    wait_idle();
  endtask

  initial begin
    rst_n          = 1'b0;
    init_done      = 1'b0;
    fenced         = '0;
    random_on      = 1'b0;
    cluster_quiet  = 1'b0;
    send_percent   = 40;
    credit_percent = 70;
    probe_up       = NUM_SLICES;
    probe_down     = NUM_SLICES;
    probe_open     = 1'b0;
    rogue_on       = 1'b0;
    cycle          = 0;
    errors         = 0;
    cl_req_valid   = 1'b0;
    cl_rspu_valid  = 1'b0;
    cl_datu_valid  = 1'b0;
    sl_snp_valid   = '0;
    sl_rspd_valid  = '0;
    sl_datd_valid  = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_init_at[s] = 0;
    end

    reset_and_init(0, 1);
    wait_idle();
    check_counts("after reset");
    probe(0, 1);
    probe(1, 0);

    // random traffic with fences in both orders, REQ flits without a credit included
    random_on = 1'b1;
    rogue_on  = 1'b1;
    for (int f = 0; f < FENCES; f++) begin
      repeat (RANDOM_CYCLES / (2 * FENCES)) @(posedge clk);
      fence_once(f % 2, (f / 2) % 3, $urandom_range(8, 200));
      random_on = 1'b1;
    end
    rogue_on = 1'b0;
    wait_idle();
    check_counts("after the fences");

    // reset in mid-traffic, the other slice initialized first
    random_on = 1'b1;
    repeat (2000) @(posedge clk);
    resets_done++;
    reset_and_init(1, 0);
    send_percent   = 80;
    credit_percent = 40;
    random_on      = 1'b1;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);
    wait_idle();
    check_counts("after the second reset");
    probe(1, 1);
    probe(0, 0);

    $display("tb_link_split: up %0d REQ, %0d RSP up, %0d DAT up; down %0d SNP, %0d RSP down, %0d DAT down",
             up_flits[REQ], up_flits[RSPU], up_flits[DATU], down_flits[SNP], down_flits[RSPD], down_flits[DATD]);
    $display("tb_link_split: %0d fences, %0d flits dropped while fenced, both slices waiting on SNP in %0d cycles",
             fences_done, dropped, both_waiting);
    $display("tb_link_split: %0d REQ flits without a credit before init_done, %0d after", rogue_early, rogue_late);
    if (early_credits != 0) fail("credits to the cluster before init_done");
    if (up_flits[REQ] < 3000 || down_flits[DATD] < 3000) fail("too little traffic");
    if (both_waiting < 200) fail("slices seldom met on SNP");
    if (dropped < 100) fail("too few flits sent while fenced");
    if (rogue_early < 10 || rogue_late < 100) fail("too few REQ flits sent without a credit");
    if (resets_done != 1) fail("the reset in mid-traffic did not run");
    errors += dut.u_sva.failures;
    errors += dut.u_req.u_sva.failures + dut.u_rspu.u_sva.failures + dut.u_datu.u_sva.failures;
    errors += dut.u_snp.u_sva.failures + dut.u_rspd.u_sva.failures + dut.u_datd.u_sva.failures;
    if (errors == 0) $display("PASS tb_link_split");
    else $display("FAIL tb_link_split: %0d errors", errors);
    $finish;
  end

endmodule
