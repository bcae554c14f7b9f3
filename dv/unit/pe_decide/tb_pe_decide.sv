// Testbench of the F2 decision table: directed flows and random lookups against the flow rules.
module tb_pe_decide;
  import eh_pkg::*;
  import eh_pe_pkg::*;

  localparam int unsigned NUM_CLUSTERS = 8;
  localparam int unsigned RANDOM_LOOKUPS = 20000;
  localparam logic [SET_W-1:0] SET = 12'h5a3;
  localparam logic [TAG_W-1:0] TAG = 14'h1234;
  localparam logic [TAG_W-1:0] OLD_TAG = 14'h0777;

  logic                            f2_valid;
  f2_lookup_t                      lk;
  logic          [    NUM_TRK-1:0] waiting;
  logic                            int_free_valid;
  logic          [    NUM_TRK-1:0] second;
  logic          [    NUM_TRK-1:0] held;
  logic          [    NUM_TRK-1:0] line_in;
  logic          [            7:0] fenced;
  logic                            fenced_err;
  f2_outcome_e                     outcome;
  logic                            wr_valid;
  logic          [      WAY_W-1:0] wr_way;
  filter_entry_t                   wr_entry;
  logic                            plru_valid;
  logic                            decided_valid;
  logic                            park_valid;
  logic                            park_err;
  logic                            victim_valid;
  logic          [LINE_ADDR_W-1:0] victim_line;
  logic                            mem_rd_valid;
  logic                            launch_valid;
  pe_launch_t                      launch;
  pe_launch_t                      victim_launch;

  eh_pe_decide #(
      .NUM_CLUSTERS(NUM_CLUSTERS)
  ) u_dut (
      .f2_valid      (f2_valid),
      .lk            (lk),
      .waiting       (waiting),
      .int_free_valid(int_free_valid),
      .second        (second),
      .held          (held),
      .line_in       (line_in),
      .fenced        (fenced),
      .fenced_err    (fenced_err),
      .outcome       (outcome),
      .wr_valid      (wr_valid),
      .wr_way        (wr_way),
      .wr_entry      (wr_entry),
      .plru_valid    (plru_valid),
      .decided_valid (decided_valid),
      .park_valid    (park_valid),
      .park_err      (park_err),
      .victim_valid  (victim_valid),
      .victim_line   (victim_line),
      .mem_rd_valid  (mem_rd_valid),
      .launch_valid  (launch_valid),
      .launch        (launch),
      .victim_launch (victim_launch)
  );

  int unsigned passed;
  int unsigned failed;
  string       name;

  // ---------------------------------------------------------------------------
  // STIMULUS HELPERS
  // ---------------------------------------------------------------------------
  function automatic filter_entry_t entry(input filter_state_e state, input logic [7:0] presence,
                                          input logic [TAG_W-1:0] tag = TAG);
    filter_entry_t e;
    e.tag      = tag;
    e.state    = state;
    e.presence = presence;
    return e;
  endfunction

  task automatic lookup(input trk_op_e op, input int unsigned agent, input logic hit,
                        input int unsigned hit_way, input filter_entry_t hit_entry,
                        input logic free_valid = 1'b1, input int unsigned free_way = 5,
                        input logic victim = 1'b0, input filter_entry_t victim_entry = '0,
                        input logic io_full = 1'b1);
    f2_valid        = 1'b1;
    waiting         = '0;
    int_free_valid  = 1'b1;
    second          = '0;
    held            = '0;
    line_in         = '0;
    fenced          = '0;
    fenced_err      = 1'b0;
    lk              = '0;
    lk.trk          = 5'd9;
    lk.req.op       = op;
    lk.req.agent    = AGENT_W'(agent);
    lk.req.txn_id   = 5'd17;
    lk.req.addr     = {TAG, SET, 6'd0};
    lk.req.io_full  = io_full;
    lk.hit          = hit;
    lk.hit_way      = WAY_W'(hit_way);
    lk.hit_entry    = hit_entry;
    lk.free_valid   = free_valid;
    lk.free_way     = WAY_W'(free_way);
    lk.victim_valid = victim;
    lk.victim_way   = 3'd6;
    lk.victim_entry = victim_entry;
  endtask

  task automatic check(input string what, input logic ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", name, what);
    end
  endtask

  task automatic check_proceed_entry(input int unsigned way, input filter_state_e state,
                                     input logic [7:0] presence);
    #1;
    check("outcome", outcome == F2_PROCEED);
    check("entry written", wr_valid);
    check("way", wr_way == WAY_W'(way));
    check("tag", wr_entry.tag == TAG);
    check("state", wr_entry.state == state);
    check("presence", wr_entry.presence == presence);
  endtask

  task automatic check_snoop(input logic expected, input snp_op_e op = SNP_INV,
                             input logic [7:0] targets = '0);
    check("snoop", launch.snp == expected);
    if (expected) begin
      check("snoop opcode", launch.snp_op == op);
      check("snoop targets", launch.snp_targets == targets);
    end
  endtask

  task automatic check_message(input logic now, input logic on_data, input dn_kind_e kind,
                               input cache_state_e state, input int unsigned ack);
    check("message now", launch.dn_now == now);
    check("message on data", launch.dn_on_data == on_data);
    check("message kind", launch.dn_kind == kind);
    check("message state", launch.dn_state == state);
    check("ack count", launch.dn_ack == ACK_CNT_W'(ack));
  endtask

  // ---------------------------------------------------------------------------
  // DIRECTED FLOWS
  // ---------------------------------------------------------------------------
  task automatic directed();
    name = "ReadShared miss";
    lookup(TOP_READ_SHARED, 2, 1'b0, 0, '0);
    check_proceed_entry(5, FST_S, 8'h04);
    check("memory read", mem_rd_valid);
    check("busy way", decided_valid && plru_valid);
    check_snoop(1'b0);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_SC, 0);
    check("CompAck", launch.comp_ack);

    name = "ReadShared of a line owned by 3";
    lookup(TOP_READ_SHARED, 1, 1'b1, 2, entry(FST_U, 8'h08));
    check_proceed_entry(2, FST_S, 8'h0a);
    check("no memory read", !mem_rd_valid);
    check_snoop(1'b1, SNP_FWD_SHARED, 8'h08);
    check("forward", launch.fwd && launch.fwd_write);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_SC, 0);

    name = "ReadUnique of a line shared by 0, 1 and 4";
    lookup(TOP_READ_UNIQUE, 1, 1'b1, 3, entry(FST_S, 8'h13));
    check_proceed_entry(3, FST_U, 8'h02);
    check("memory read", mem_rd_valid);
    check_snoop(1'b1, SNP_INV, 8'h11);
    check("InvAck relay", launch.inv_relay && !launch.fwd);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_UC, 2);

    name = "ReadUnique miss";
    lookup(TOP_READ_UNIQUE, 7, 1'b0, 0, '0, 1'b1, 1);
    check_proceed_entry(1, FST_U, 8'h80);
    check("memory read", mem_rd_valid);
    check_snoop(1'b0);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_UC, 0);

    name = "ReadUnique of a line owned by 6";
    lookup(TOP_READ_UNIQUE, 0, 1'b1, 4, entry(FST_U, 8'h40));
    check_proceed_entry(4, FST_U, 8'h01);
    check("no memory read", !mem_rd_valid);
    check_snoop(1'b1, SNP_FWD_UNIQUE, 8'h40);
    check("forward without write", launch.fwd && !launch.fwd_write);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_UC, 0);

    name = "CleanUnique from a sharer";
    lookup(TOP_CLEAN_UNIQUE, 1, 1'b1, 0, entry(FST_S, 8'h22));
    check_proceed_entry(0, FST_U, 8'h02);
    check("no memory read", !mem_rd_valid);
    check_snoop(1'b1, SNP_INV, 8'h20);
    check_message(1'b1, 1'b0, DN_COMP, CST_UC, 1);
    check("CompAck", launch.comp_ack && launch.inv_relay);

    name = "CleanUnique from the only sharer";
    lookup(TOP_CLEAN_UNIQUE, 4, 1'b1, 7, entry(FST_S, 8'h10));
    check_proceed_entry(7, FST_U, 8'h10);
    check_snoop(1'b0);
    check_message(1'b1, 1'b0, DN_COMP, CST_UC, 0);

    name = "CleanUnique from a cluster that lost the line";
    lookup(TOP_CLEAN_UNIQUE, 1, 1'b1, 0, entry(FST_S, 8'h20));
    check_proceed_entry(0, FST_U, 8'h02);
    check("memory read", mem_rd_valid);
    check_snoop(1'b1, SNP_INV, 8'h20);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_UC, 1);

    name = "CleanUnique of a line owned by 5";
    lookup(TOP_CLEAN_UNIQUE, 1, 1'b1, 0, entry(FST_U, 8'h20));
    check_proceed_entry(0, FST_U, 8'h02);
    check_snoop(1'b1, SNP_FWD_UNIQUE, 8'h20);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_UC, 0);

    name = "WriteBack from the owner";
    lookup(TOP_WRITE_BACK, 2, 1'b1, 6, entry(FST_U, 8'h04), 1'b0);
    check_proceed_entry(6, FST_I, 8'h00);
    check("busy way, no PLRU", decided_valid && !plru_valid);
    check_message(1'b1, 1'b0, DN_DBID_RESP, CST_I, 0);
    check("WriteBack data", launch.wb_data && !launch.comp_ack && !mem_rd_valid);
    check_snoop(1'b0);

    name = "WriteBack after the line moved to 3";
    lookup(TOP_WRITE_BACK, 2, 1'b1, 6, entry(FST_U, 8'h08), 1'b0);
    check_proceed_entry(6, FST_U, 8'h08);

    name = "WriteBack that misses";
    lookup(TOP_WRITE_BACK, 2, 1'b0, 0, '0, 1'b0, 0, 1'b1, entry(FST_S, 8'h01, OLD_TAG));
    #1;
    check("proceeds", outcome == F2_PROCEED && launch_valid);
    check("no allocation", !wr_valid && !decided_valid && !victim_valid && !park_valid);

    name = "Evict from one of two sharers";
    lookup(TOP_EVICT, 2, 1'b1, 1, entry(FST_S, 8'h0c));
    check_proceed_entry(1, FST_S, 8'h08);
    check_message(1'b1, 1'b0, DN_COMP, CST_I, 0);

    name = "Evict from the last sharer";
    lookup(TOP_EVICT, 2, 1'b1, 1, entry(FST_S, 8'h04));
    check_proceed_entry(1, FST_I, 8'h00);

    name = "Evict from the owner";
    lookup(TOP_EVICT, 3, 1'b1, 1, entry(FST_U, 8'h08));
    check_proceed_entry(1, FST_I, 8'h00);

    name = "read miss with a victim owned by 4";
    lookup(TOP_READ_SHARED, 1, 1'b0, 0, '0, 1'b0, 0, 1'b1, entry(FST_U, 8'h10, OLD_TAG));
    check_proceed_entry(6, FST_S, 8'h02);
    check("victim opened", victim_valid && victim_line == {OLD_TAG, SET});
    check("victim snoop",
          victim_launch.snp && victim_launch.snp_op == SNP_UNIQUE &&
          victim_launch.snp_targets == 8'h10 && victim_launch.flow == TOP_VICTIM);
    check("memory read", mem_rd_valid);

    name = "read miss with a victim shared by 1 and 2";
    lookup(TOP_READ_UNIQUE, 5, 1'b0, 0, '0, 1'b0, 0, 1'b1, entry(FST_S, 8'h06, OLD_TAG));
    check_proceed_entry(6, FST_U, 8'h20);
    check("victim snoop",
          victim_valid && victim_launch.snp && victim_launch.snp_op == SNP_INV &&
          victim_launch.snp_targets == 8'h06);

    name = "read miss with a victim but no internal tracker";
    lookup(TOP_READ_SHARED, 1, 1'b0, 0, '0, 1'b0, 0, 1'b1, entry(FST_U, 8'h10, OLD_TAG));
    int_free_valid = 1'b0;
    #1;
    check("parked", outcome == F2_PARK && park_valid);
    check("nothing issued",
          !wr_valid && !mem_rd_valid && !decided_valid && !victim_valid && !launch_valid);

    name = "read miss with every way busy";
    lookup(TOP_READ_SHARED, 1, 1'b0, 0, '0, 1'b0, 0, 1'b0);
    #1;
    check("parked", outcome == F2_PARK && park_valid && !plru_valid && !launch_valid);

    name = "tag match on an I way";
    lookup(TOP_READ_SHARED, 3, 1'b1, 2, entry(FST_I, 8'h00), 1'b1, 4);
    check_proceed_entry(4, FST_S, 8'h08);
    check("memory read", mem_rd_valid);

    name = "waiting tracker";
    lookup(TOP_READ_UNIQUE, 1, 1'b1, 3, entry(FST_S, 8'h13));
    waiting[9] = 1'b1;
    #1;
    check("cancelled", outcome == F2_CANCEL);
    check("nothing issued",
          !wr_valid && !mem_rd_valid && !decided_valid && !park_valid && !launch_valid);

    name = "other tracker waiting";
    lookup(TOP_READ_UNIQUE, 1, 1'b1, 3, entry(FST_S, 8'h13));
    waiting[8] = 1'b1;
    check_proceed_entry(3, FST_U, 8'h02);

    name = "I/O read of an owned line";
    lookup(TOP_IO_READ, NUM_CLUSTERS + 1, 1'b1, 5, entry(FST_U, 8'h80));
    check_proceed_entry(5, FST_S, 8'h80);
    check_snoop(1'b1, SNP_SHARED, 8'h80);
    check("no memory read", !mem_rd_valid && launch.io_read && decided_valid && plru_valid);

    name = "I/O read of a shared line";
    lookup(TOP_IO_READ, NUM_CLUSTERS, 1'b1, 5, entry(FST_S, 8'h81));
    #1;
    check("memory read", mem_rd_valid && !wr_valid && decided_valid && !launch.snp);

    name = "I/O read miss";
    lookup(TOP_IO_READ, NUM_CLUSTERS, 1'b0, 0, '0, 1'b0, 0, 1'b1, entry(FST_U, 8'h10, OLD_TAG));
    #1;
    check("memory read, no allocation",
          mem_rd_valid && !wr_valid && !decided_valid && !victim_valid);
    check("proceeds", outcome == F2_PROCEED);

    name = "I/O full write of an owned line";
    lookup(TOP_IO_WRITE, NUM_CLUSTERS, 1'b1, 2, entry(FST_U, 8'h08));
    check_proceed_entry(2, FST_I, 8'h00);
    check_snoop(1'b1, SNP_INV, 8'h08);
    check("full write", launch.io_write && !launch.io_partial && !mem_rd_valid && !plru_valid);

    name = "I/O partial write of an owned line";
    lookup(TOP_IO_WRITE, NUM_CLUSTERS, 1'b1, 2, entry(FST_U, 8'h08), 1'b1, 5, 1'b0, '0, 1'b0);
    check_proceed_entry(2, FST_I, 8'h00);
    check_snoop(1'b1, SNP_UNIQUE, 8'h08);
    check("partial write", launch.io_write && launch.io_partial);

    name = "I/O partial write of a shared line";
    lookup(TOP_IO_WRITE, NUM_CLUSTERS, 1'b1, 2, entry(FST_S, 8'h05), 1'b1, 5, 1'b0, '0, 1'b0);
    check_proceed_entry(2, FST_I, 8'h00);
    check_snoop(1'b1, SNP_INV, 8'h05);

    name = "I/O write miss";
    lookup(TOP_IO_WRITE, NUM_CLUSTERS, 1'b0, 0, '0);
    #1;
    check("no snoop, no entry",
          !launch.snp && !wr_valid && !decided_valid && outcome == F2_PROCEED);

    name = "atomic on a line shared by 2 and the requester";
    lookup(TOP_ATOMIC, 3, 1'b1, 2, entry(FST_S, 8'h0c));
    check_proceed_entry(2, FST_I, 8'h00);
    check("snoops and read wait for the operand", !mem_rd_valid && !launch.snp && launch.atomic && launch.atomic_rd);
    check("requester invalidated too", launch.snp_op == SNP_INV && launch.snp_targets == 8'h0c);
    check_message(1'b1, 1'b0, DN_DBID_RESP, CST_I, 0);
    check("operand", launch.operand);

    name = "atomic on a line owned by 6";
    lookup(TOP_ATOMIC, 3, 1'b1, 2, entry(FST_U, 8'h40));
    check_proceed_entry(2, FST_I, 8'h00);
    check("owner snooped after the operand",
          launch.atomic && !launch.atomic_rd && !mem_rd_valid && launch.snp_op == SNP_UNIQUE &&
          launch.snp_targets == 8'h40);

    name = "misaligned atomic";
    lookup(TOP_ATOMIC, 3, 1'b1, 2, entry(FST_S, 8'h08));
    lk.req.atomic_size = 1'b1;
    lk.req.addr[2:0]   = 3'd4;
    #1;
    check("filter untouched", !wr_valid && !mem_rd_valid && !launch.snp && !launch.atomic);
    check_message(1'b1, 1'b0, DN_DBID_RESP, CST_I, 0);
    check("operand", launch.operand);

    name = "no lookup";
    lookup(TOP_READ_SHARED, 2, 1'b0, 0, '0);
    f2_valid = 1'b0;
    #1;
    check("idle",
          !wr_valid && !plru_valid && !decided_valid && !park_valid && !victim_valid &&
          !mem_rd_valid && !launch_valid);
  endtask


  // ---------------------------------------------------------------------------
  // ERR WAYS AND FENCING
  // ---------------------------------------------------------------------------
  task automatic err_lookup(input trk_op_e op, input int unsigned agent, input logic [7:0] err_ways,
                            input logic free_valid = 1'b0, input logic victim = 1'b0,
                            input logic io_full = 1'b1);
    lookup(op, agent, 1'b0, 0, '0, free_valid, 5, victim, entry(FST_S, 8'h03, OLD_TAG), io_full);
    lk.err_ways = err_ways;
  endtask

  task automatic check_broadcast(input snp_op_e op, input logic [7:0] targets);
    #1;
    check("proceeds", outcome == F2_PROCEED && launch_valid && launch.bcast);
    check("writes nothing", !wr_valid && !decided_valid && !plru_valid && !victim_valid && !park_valid);
    check("no read, no message", !mem_rd_valid && !launch.dn_now && !launch.dn_on_data && !launch.comp_ack);
    check_snoop(targets != '0, op, targets);
  endtask

  task automatic err_directed();
    name = "ReadShared miss in an ERR set";
    err_lookup(TOP_READ_SHARED, 2, 8'h10, 1'b1);
    check_broadcast(SNP_UNIQUE, 8'hfb);

    name = "ReadUnique miss in an ERR set";
    err_lookup(TOP_READ_UNIQUE, 0, 8'h01, 1'b0, 1'b1);
    check_broadcast(SNP_UNIQUE, 8'hfe);

    name = "CleanUnique miss in an ERR set includes the requester";
    err_lookup(TOP_CLEAN_UNIQUE, 4, 8'h01, 1'b1);
    check_broadcast(SNP_UNIQUE, 8'hff);

    name = "atomic miss in an ERR set includes the requester";
    err_lookup(TOP_ATOMIC, 6, 8'h40);
    #1;
    check("proceeds", outcome == F2_PROCEED && launch_valid && launch.bcast);
    check("writes nothing", !wr_valid && !decided_valid && !plru_valid && !victim_valid && !park_valid);
    check("broadcast after the operand",
          !mem_rd_valid && !launch.snp && launch.snp_op == SNP_UNIQUE && launch.snp_targets == 8'hff &&
          launch.operand && !launch.atomic);
    check_message(1'b1, 1'b0, DN_DBID_RESP, CST_I, 0);

    name = "misaligned atomic miss in an ERR set";
    err_lookup(TOP_ATOMIC, 6, 8'h40);
    lk.req.atomic_size = 1'b1;
    lk.req.addr[2:0]   = 3'd4;
    #1;
    check("no broadcast, error only",
          !launch.bcast && !launch.snp && !launch.atomic && launch.operand && !wr_valid && !mem_rd_valid);

    name = "I/O read miss in an ERR set";
    err_lookup(TOP_IO_READ, NUM_CLUSTERS, 8'h40);
    check_broadcast(SNP_UNIQUE, 8'hff);

    name = "I/O partial write miss in an ERR set";
    err_lookup(TOP_IO_WRITE, NUM_CLUSTERS + 1, 8'h40, 1'b1, 1'b0, 1'b0);
    check_broadcast(SNP_UNIQUE, 8'hff);

    name = "I/O full write miss in an ERR set";
    err_lookup(TOP_IO_WRITE, NUM_CLUSTERS + 1, 8'h40, 1'b1);
    check_broadcast(SNP_INV, 8'hff);

    name = "broadcast leaves out fenced clusters";
    err_lookup(TOP_READ_SHARED, 2, 8'h10, 1'b1);
    fenced = 8'h21;
    check_broadcast(SNP_UNIQUE, 8'hda);

    name = "WriteBack miss in an ERR set";
    err_lookup(TOP_WRITE_BACK, 2, 8'h10);
    #1;
    check("no broadcast, nothing released", !launch.bcast && !launch.snp && !wr_valid && outcome == F2_PROCEED);
    check("data still written", launch.wb_data && launch.dn_kind == DN_DBID_RESP && launch.wb_lost);

    name = "Evict miss in an ERR set";
    err_lookup(TOP_EVICT, 2, 8'h10);
    #1;
    check("no broadcast", !launch.bcast && !launch.snp && !wr_valid && outcome == F2_PROCEED);

    name = "hit in an ERR set";
    lookup(TOP_READ_SHARED, 1, 1'b1, 3, entry(FST_S, 8'h04));
    lk.err_ways = 8'h80;
    check_proceed_entry(3, FST_S, 8'h06);
    check("no broadcast", !launch.bcast && mem_rd_valid);

    name = "second lookup, held, two ERR ways";
    err_lookup(TOP_READ_SHARED, 2, 8'h24, 1'b1);
    second[9] = 1'b1;
    held[9]   = 1'b1;
    check_proceed_entry(2, FST_S, 8'h04);
    check("memory read, busy way", mem_rd_valid && decided_valid && plru_valid && !launch.bcast && !launch.snp);

    name = "second lookup, held, line in the slot";
    err_lookup(TOP_READ_UNIQUE, 2, 8'h24, 1'b1);
    second[9]  = 1'b1;
    held[9]    = 1'b1;
    line_in[9] = 1'b1;
    check_proceed_entry(2, FST_U, 8'h04);
    check("CompData at once, no read", !mem_rd_valid && !launch.mem_rd);
    check_message(1'b1, 1'b0, DN_COMP_DATA, CST_UC, 0);

    name = "second lookup, held, last ERR way kept";
    err_lookup(TOP_READ_SHARED, 2, 8'h20, 1'b1);
    second[9] = 1'b1;
    held[9]   = 1'b1;
    check_proceed_entry(5, FST_S, 8'h04);

    name = "second lookup, no holder, free way";
    err_lookup(TOP_READ_SHARED, 2, 8'h24, 1'b1);
    second[9] = 1'b1;
    check_proceed_entry(5, FST_S, 8'h04);
    check("memory read, not poisoned", mem_rd_valid && !launch.lost);

    name = "second lookup, no holder, victim";
    err_lookup(TOP_READ_SHARED, 2, 8'h24, 1'b0, 1'b1);
    second[9] = 1'b1;
    check_proceed_entry(6, FST_S, 8'h04);
    check("victim opened", victim_valid);

    name = "second lookup, no holder, spare ERR way";
    err_lookup(TOP_READ_SHARED, 2, 8'h24, 1'b0, 1'b0);
    second[9] = 1'b1;
    check_proceed_entry(2, FST_S, 8'h04);
    check("no victim", !victim_valid && !park_valid);

    name = "second lookup, no holder, spare ERR way instead of a park for an internal tracker";
    err_lookup(TOP_READ_SHARED, 2, 8'h24, 1'b0, 1'b1);
    second[9]      = 1'b1;
    int_free_valid = 1'b0;
    check_proceed_entry(2, FST_S, 8'h04);

    name = "second lookup, only the last ERR way not busy";
    err_lookup(TOP_READ_UNIQUE, 2, 8'h08, 1'b0, 1'b0);
    second[9] = 1'b1;
    #1;
    check("parked for the ERR ways", outcome == F2_PARK && park_valid && park_err);
    check("nothing issued", !wr_valid && !mem_rd_valid && !decided_valid && !launch_valid);

    name = "second lookup, held, only the last ERR way not busy";
    err_lookup(TOP_READ_UNIQUE, 2, 8'h08, 1'b0, 1'b0);
    second[9] = 1'b1;
    held[9]   = 1'b1;
    #1;
    check("parked as a normal miss", outcome == F2_PARK && park_valid && !park_err);

    name = "second lookup, last ERR way and a victim without an internal tracker";
    err_lookup(TOP_READ_UNIQUE, 2, 8'h08, 1'b0, 1'b1);
    second[9]      = 1'b1;
    int_free_valid = 1'b0;
    #1;
    check("parked for an internal tracker", outcome == F2_PARK && park_valid && !park_err);

    name = "CleanUnique second lookup, held, as a ReadUnique";
    err_lookup(TOP_CLEAN_UNIQUE, 4, 8'h03, 1'b1);
    second[9] = 1'b1;
    held[9]   = 1'b1;
    check_proceed_entry(0, FST_U, 8'h10);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_UC, 0);
    check("memory read, no snoop", mem_rd_valid && !launch.snp && launch.comp_ack);

    name = "I/O read second lookup, held, ERR way back to I";
    err_lookup(TOP_IO_READ, NUM_CLUSTERS, 8'h0c);
    second[9]  = 1'b1;
    held[9]    = 1'b1;
    line_in[9] = 1'b1;
    #1;
    check("ERR way 2 written I", wr_valid && wr_way == 3'd2 && wr_entry.state == FST_I && !decided_valid);
    check("no read", !mem_rd_valid && launch.io_read && !launch.snp);

    name = "I/O read second lookup, held, last ERR way kept";
    err_lookup(TOP_IO_READ, NUM_CLUSTERS, 8'h04);
    second[9] = 1'b1;
    held[9]   = 1'b1;
    #1;
    check("nothing written", !wr_valid && mem_rd_valid);

    name = "second lookup after a fence, no holder";
    err_lookup(TOP_READ_SHARED, 2, 8'h24, 1'b1);
    second[9]  = 1'b1;
    fenced_err = 1'b1;
    check_proceed_entry(5, FST_S, 8'h04);
    check("poisoned CompData at once, no read", launch.lost && !mem_rd_valid && !launch.mem_rd);
    check_message(1'b1, 1'b0, DN_COMP_DATA, CST_SC, 0);

    name = "second lookup after a fence, holder found";
    err_lookup(TOP_READ_SHARED, 2, 8'h24, 1'b1);
    second[9]  = 1'b1;
    held[9]    = 1'b1;
    fenced_err = 1'b1;
    check_proceed_entry(2, FST_S, 8'h04);
    check("not poisoned", !launch.lost && mem_rd_valid);

    name = "I/O read second lookup after a fence, no holder";
    err_lookup(TOP_IO_READ, NUM_CLUSTERS, 8'h04);
    second[9]  = 1'b1;
    fenced_err = 1'b1;
    #1;
    check("poisoned write, read after it", launch.lost && launch.mem_rd && !mem_rd_valid);

    name = "I/O full write second lookup after a fence, no holder";
    err_lookup(TOP_IO_WRITE, NUM_CLUSTERS, 8'h04, 1'b1);
    second[9]  = 1'b1;
    fenced_err = 1'b1;
    #1;
    check("not poisoned", !launch.lost && launch.io_write && !launch.bcast);

    name = "atomic second lookup, held, line in the slot";
    err_lookup(TOP_ATOMIC, 3, 8'h0c);
    second[9]  = 1'b1;
    held[9]    = 1'b1;
    line_in[9] = 1'b1;
    #1;
    check("ERR way 2 written I", wr_valid && wr_way == 3'd2 && wr_entry.state == FST_I && !decided_valid);
    check("operation at once, no read, no snoop",
          launch.atomic && !launch.atomic_rd && !launch.mem_rd && !mem_rd_valid && !launch.snp &&
          launch.snp_targets == '0 && !launch.lost && !launch.bcast);
    check("no second DBIDResp", !launch.dn_now && !launch.operand);

    name = "atomic second lookup, no holder";
    err_lookup(TOP_ATOMIC, 3, 8'h04);
    second[9] = 1'b1;
    #1;
    check("memory read at F2, nothing written", mem_rd_valid && launch.atomic && !wr_valid && !launch.lost);
    check("no snoop, no DBIDResp", launch.snp_targets == '0 && !launch.dn_now && !launch.operand);

    name = "atomic second lookup after a fence, no holder";
    err_lookup(TOP_ATOMIC, 3, 8'h04);
    second[9]  = 1'b1;
    fenced_err = 1'b1;
    #1;
    check("lost, no read", launch.lost && launch.atomic && !launch.mem_rd && !mem_rd_valid && !launch.atomic_rd);

    name = "atomic on a line owned by a fenced cluster";
    lookup(TOP_ATOMIC, 3, 1'b1, 2, entry(FST_U, 8'h40));
    fenced = 8'h40;
    check_proceed_entry(2, FST_I, 8'h00);
    check("lost, no snoop, no read",
          launch.lost && launch.atomic && !launch.atomic_rd && !mem_rd_valid && launch.snp_targets == '0);
    check_message(1'b1, 1'b0, DN_DBID_RESP, CST_I, 0);

    name = "atomic snoop to the owner can lose the line";
    lookup(TOP_ATOMIC, 3, 1'b1, 2, entry(FST_U, 8'h40));
    #1;
    check("owner snoop", launch.snp_owner && !launch.lost);

    name = "fenced sharer ignored";
    lookup(TOP_READ_UNIQUE, 1, 1'b1, 3, entry(FST_S, 8'h51));
    fenced = 8'h40;
    check_proceed_entry(3, FST_U, 8'h02);
    check_snoop(1'b1, SNP_INV, 8'h11);
    check_message(1'b0, 1'b1, DN_COMP_DATA, CST_UC, 2);

    name = "ReadShared of a line U at a fenced owner";
    lookup(TOP_READ_SHARED, 1, 1'b1, 3, entry(FST_U, 8'h08));
    fenced = 8'h08;
    check_proceed_entry(3, FST_S, 8'h02);
    check_snoop(1'b0);
    check("lost, CompData at once", launch.lost && !mem_rd_valid && !launch.fwd);
    check_message(1'b1, 1'b0, DN_COMP_DATA, CST_SC, 0);

    name = "CleanUnique of a line U at a fenced owner";
    lookup(TOP_CLEAN_UNIQUE, 1, 1'b1, 3, entry(FST_U, 8'h08));
    fenced = 8'h08;
    check_proceed_entry(3, FST_U, 8'h02);
    check("lost, CompData", launch.lost && !mem_rd_valid);
    check_message(1'b1, 1'b0, DN_COMP_DATA, CST_UC, 0);

    name = "I/O read of a line U at a fenced owner";
    lookup(TOP_IO_READ, NUM_CLUSTERS, 1'b1, 3, entry(FST_U, 8'h08));
    fenced = 8'h08;
    check_proceed_entry(3, FST_I, 8'h00);
    check("lost, read after the write, no snoop", launch.lost && launch.mem_rd && !mem_rd_valid && !launch.snp);

    name = "I/O full write of a line U at a fenced owner";
    lookup(TOP_IO_WRITE, NUM_CLUSTERS, 1'b1, 3, entry(FST_U, 8'h08));
    fenced = 8'h08;
    check_proceed_entry(3, FST_I, 8'h00);
    check("not lost, no snoop", !launch.lost && !launch.snp);

    name = "victim owned by a fenced cluster";
    lookup(TOP_READ_SHARED, 1, 1'b0, 0, '0, 1'b0, 0, 1'b1, entry(FST_U, 8'h10, OLD_TAG));
    fenced = 8'h10;
    check_proceed_entry(6, FST_S, 8'h02);
    check("victim lost without a snoop", victim_valid && victim_launch.lost && !victim_launch.snp);

    name = "WriteBack of a fenced owner";
    lookup(TOP_WRITE_BACK, 2, 1'b1, 6, entry(FST_U, 8'h04));
    fenced = 8'h04;
    check_proceed_entry(6, FST_I, 8'h00);
    check("poison only", launch.lost && !launch.wb_data && !launch.dn_now && !launch.comp_ack);

    name = "WriteBack of a fenced sharer";
    lookup(TOP_WRITE_BACK, 2, 1'b1, 6, entry(FST_S, 8'h24));
    fenced = 8'h04;
    check_proceed_entry(6, FST_S, 8'h20);
    check("nothing to do", !launch.lost && !launch.wb_data && !launch.dn_now);

    name = "WriteBack of a fenced cluster, miss in an ERR set";
    err_lookup(TOP_WRITE_BACK, 2, 8'h10);
    fenced = 8'h04;
    #1;
    check("poison written", launch.lost && !wr_valid && !launch.wb_data);

    name = "ReadShared of a fenced cluster";
    err_lookup(TOP_READ_SHARED, 2, 8'h10, 1'b1);
    fenced = 8'h04;
    #1;
    check("proceeds with nothing", outcome == F2_PROCEED && launch_valid && !wr_valid && !decided_valid);
    check("no broadcast, no read, no message",
          !launch.bcast && !launch.snp && !mem_rd_valid && !launch.dn_now && !launch.dn_on_data && !launch.lost);

    name = "WriteBack of the owner, unfenced";
    lookup(TOP_WRITE_BACK, 2, 1'b1, 6, entry(FST_U, 8'h04));
    check_proceed_entry(6, FST_I, 8'h00);
    check("poison if its data never comes", launch.wb_lost && !launch.lost);

    name = "I/O read of a line U at a live owner";
    lookup(TOP_IO_READ, NUM_CLUSTERS, 1'b1, 3, entry(FST_U, 8'h08));
    #1;
    check("snoop to the owner can lose the line", launch.snp_owner && launch.snp_op == SNP_SHARED);

    name = "forward is not an owner snoop";
    lookup(TOP_READ_SHARED, 1, 1'b1, 3, entry(FST_U, 8'h08));
    #1;
    check("forward", launch.fwd && !launch.snp_owner);
  endtask

  // ---------------------------------------------------------------------------
  // RANDOM LOOKUPS
  // ---------------------------------------------------------------------------
  function automatic int unsigned ones(input logic [7:0] bits);
    int unsigned n;
    n = 0;
    for (int i = 0; i < 8; i++) begin
      n += bits[i];
    end
    return n;
  endfunction

  task automatic random_lookups();
    trk_op_e             op;
    int unsigned         agent;
    logic          [7:0] req_bit;
    logic                read_type;
    logic                live;
    filter_entry_t       hit_entry;
    logic          [7:0] holders;
    int unsigned         choice;

    name = "random";
    for (int n = 0; n < RANDOM_LOOKUPS; n++) begin
      choice = $urandom_range(7);
      op     = trk_op_e'((choice == 7) ? 4'd0 : 4'(choice));
      if ((op == TOP_IO_READ) || (op == TOP_IO_WRITE)) begin
        agent = NUM_CLUSTERS + $urandom_range(1);
      end else begin
        agent = $urandom_range(NUM_CLUSTERS - 1);
      end
      req_bit = (agent < NUM_CLUSTERS) ? 8'(1 << agent) : 8'h00;

      // U has one owner, S any non-empty set of sharers
      hit_entry.tag = TAG;
      hit_entry.state = filter_state_e'($urandom_range(3));
      if (hit_entry.state == FST_U) begin
        hit_entry.presence = 8'(1 << $urandom_range(NUM_CLUSTERS - 1));
      end else if (hit_entry.state == FST_S) begin
        hit_entry.presence = 8'($urandom_range(255));
        if (hit_entry.presence == '0) begin
          hit_entry.presence = 8'h01;
        end
      end else begin
        hit_entry.presence = '0;
      end
      lookup(op, agent, 1'($urandom_range(1)), $urandom_range(7), hit_entry, 1'($urandom_range(1)),
             $urandom_range(7), 1'($urandom_range(1)), entry(FST_S, 8'h03, OLD_TAG),
             1'($urandom_range(1)));
      waiting[lk.trk] = ($urandom_range(7) == 0);
      int_free_valid  = 1'($urandom_range(1));
      f2_valid        = ($urandom_range(15) != 0);
      #1;

      read_type = (op == TOP_READ_SHARED) || (op == TOP_READ_UNIQUE) || (op == TOP_CLEAN_UNIQUE);
      live      = lk.hit && ((lk.hit_entry.state == FST_S) || (lk.hit_entry.state == FST_U));
      holders   = live ? lk.hit_entry.presence : 8'h00;

      if (!f2_valid) begin
        check("idle when no lookup",
              !wr_valid && !decided_valid && !mem_rd_valid && !launch_valid &&
              !park_valid && !victim_valid);
        continue;
      end

      if (waiting[lk.trk]) begin
        check("cancel when waiting", outcome == F2_CANCEL && !launch_valid && !wr_valid);
        continue;
      end

      if (read_type && !live && !lk.free_valid && !(lk.victim_valid && int_free_valid)) begin
        check("park without a way", outcome == F2_PARK && park_valid && !wr_valid && !mem_rd_valid);
        continue;
      end

      check("proceed", outcome == F2_PROCEED && launch_valid && !park_valid);
      check("flow is the request", launch.flow == op);
      check("busy way when held", decided_valid == (live || read_type));
      check("victim only for a read miss", victim_valid == (read_type && !live && !lk.free_valid));
      if (wr_valid && !read_type) begin
        check("no allocation", live && wr_way == lk.hit_way);
      end
      if (wr_valid) begin
        check("U has one holder", wr_entry.state != FST_U || ones(wr_entry.presence) == 1);
        check("S has holders", wr_entry.state != FST_S || wr_entry.presence != '0);
        check("I has none", wr_entry.state != FST_I || wr_entry.presence == '0);
      end
      if (read_type) begin
        check("requester holds the line", wr_valid && (wr_entry.presence & req_bit) != '0);
        check("one grant", launch.dn_now != launch.dn_on_data);
        check("CompAck", launch.comp_ack);
        check("one data source",
              (mem_rd_valid ^ launch.fwd) || (launch.dn_kind == DN_COMP && !mem_rd_valid));
      end
      if (launch.snp) begin
        check("snoop targets hold the line",
              launch.snp_targets != '0 && (launch.snp_targets & ~holders) == '0);
        check("requester never snooped", (launch.snp_targets & req_bit) == '0);
      end
      if ((op == TOP_READ_SHARED) && !launch.fwd) begin
        check("shared read snoops nobody", !launch.snp && launch.dn_ack == '0);
      end
      if ((op != TOP_READ_SHARED) && read_type && !launch.fwd) begin
        check("every other holder invalidated",
              launch.snp_targets == (holders & ~req_bit) || (!launch.snp && (holders & ~req_bit) == '0));
        check("ack count is the invalidations sent", launch.dn_ack == ACK_CNT_W'(ones(
              launch.snp_targets)));
      end
      if (launch.fwd) begin
        check("forward to the owner",
              lk.hit_entry.state == FST_U && launch.snp_targets == holders &&
              holders != req_bit && launch.dn_ack == '0);
      end
      if ((op == TOP_WRITE_BACK) || (op == TOP_EVICT)) begin
        check("requester removed", !wr_valid || (wr_entry.presence & req_bit) == '0);
        check("no read", !mem_rd_valid && !launch.snp);
      end
      if (op == TOP_IO_WRITE) begin
        check("I/O write ends in I", !wr_valid || wr_entry.state == FST_I);
        check("every holder snooped", launch.snp == (holders != '0));
      end
      if (op == TOP_IO_READ) begin
        check("I/O read source", mem_rd_valid == !(live && lk.hit_entry.state == FST_U));
      end
    end
  endtask


  // lookups with ERR ways, fenced clusters and second lookups, checked against the recovery rules
  task automatic random_err_lookups();
    trk_op_e       op;
    int unsigned   agent;
    logic    [7:0] req_bit;
    logic          live;
    logic          owner_lost;
    logic          req_out;
    logic          bcast_op;
    logic          full_write;
    logic          expect_bcast;
    logic          expect_lost;
    filter_entry_t hit_entry;
    int unsigned   choice;

    name = "random with ERR ways and fences";
    for (int n = 0; n < RANDOM_LOOKUPS; n++) begin
      choice = $urandom_range(7);
      op     = trk_op_e'((choice == 7) ? 4'd0 : 4'(choice));
      agent  = ((op == TOP_IO_READ) || (op == TOP_IO_WRITE)) ? NUM_CLUSTERS + $urandom_range(1) :
          $urandom_range(NUM_CLUSTERS - 1);
      req_bit = (agent < NUM_CLUSTERS) ? 8'(1 << agent) : 8'h00;

      hit_entry.tag   = TAG;
      hit_entry.state = filter_state_e'($urandom_range(2));
      if (hit_entry.state == FST_U) begin
        hit_entry.presence = 8'(1 << $urandom_range(NUM_CLUSTERS - 1));
      end else begin
        hit_entry.presence = (hit_entry.state == FST_S) ? 8'($urandom_range(255)) | 8'h01 : 8'h00;
      end
      lookup(op, agent, 1'($urandom_range(1)), $urandom_range(7), hit_entry, 1'($urandom_range(1)),
             $urandom_range(7), 1'($urandom_range(1)), entry(FST_U, 8'(1 << $urandom_range(7)), OLD_TAG),
             1'($urandom_range(1)));
      // an ERR way is never the hit, the free way or the victim
      lk.err_ways    = ($urandom_range(1) == 0) ? 8'h00 : 8'($urandom_range(255));
      lk.err_ways    = lk.err_ways & ~(lk.hit ? 8'(1 << lk.hit_way) : 8'h00) &
          ~(lk.free_valid ? 8'(1 << lk.free_way) : 8'h00) & ~(lk.victim_valid ? 8'(1 << lk.victim_way) : 8'h00);
      fenced         = ($urandom_range(2) == 0) ? 8'(1 << $urandom_range(7)) : 8'h00;
      fenced_err     = 1'($urandom_range(1));
      second[lk.trk] = 1'($urandom_range(1));
      held[lk.trk]   = 1'($urandom_range(1));
      line_in[lk.trk] = held[lk.trk] && ($urandom_range(1) == 0);
      int_free_valid = 1'($urandom_range(1));
      #1;

      live       = lk.hit && (lk.hit_entry.state != FST_I);
      owner_lost = live && (lk.hit_entry.state == FST_U) && ((lk.hit_entry.presence & fenced) != '0);
      req_out    = (req_bit & fenced) != '0;
      full_write = (op == TOP_IO_WRITE) && lk.req.io_full;
      bcast_op   = (op inside {TOP_READ_SHARED, TOP_READ_UNIQUE, TOP_CLEAN_UNIQUE, TOP_IO_READ, TOP_IO_WRITE}) ||
                   ((op == TOP_ATOMIC) && (lk.req.atomic_size ? lk.req.addr[2:0] == '0 : lk.req.addr[1:0] == '0));
      expect_bcast = bcast_op && !live && (lk.err_ways != '0) && !second[lk.trk] && !req_out;
      expect_lost = (owner_lost && !full_write) ||
          (second[lk.trk] && !live && (lk.err_ways != '0) && fenced_err && !held[lk.trk] && !full_write);

      if (outcome == F2_PARK) begin
        check("park only for a read without a way",
              (op inside {TOP_READ_SHARED, TOP_READ_UNIQUE, TOP_CLEAN_UNIQUE}) && !live && !expect_bcast && !req_out);
        check("ERR park only with the last ERR way left",
              park_err == ((lk.err_ways != '0) && !held[lk.trk] && !lk.free_valid && !lk.victim_valid));
        check("ERR park with one ERR way", !park_err || $onehot(lk.err_ways));
        continue;
      end

      check("proceeds", outcome == F2_PROCEED && launch_valid);
      check("broadcast when the rules say", launch.bcast == expect_bcast);
      if (expect_bcast) begin
        check("broadcast writes nothing", !wr_valid && !decided_valid && !mem_rd_valid);
        check("broadcast targets",
              launch.snp_targets == (8'hff & ~fenced & ((op == TOP_CLEAN_UNIQUE || op == TOP_ATOMIC) ? 8'hff : ~req_bit)));
      end
      if (wr_valid && lk.err_ways[wr_way]) begin
        check("last ERR way kept", !$onehot(lk.err_ways) && !live);
      end
      check("fenced cluster never snooped", (launch.snp_targets & fenced) == '0 &&
            (!victim_valid || (victim_launch.snp_targets & fenced) == '0));
      check("fenced cluster never entered", !wr_valid || (wr_entry.presence & fenced) == '0);
      if (req_out) begin
        check("fenced requester answered nothing",
              !launch.dn_now && !launch.dn_on_data && !launch.comp_ack && !launch.snp && !mem_rd_valid);
      end else begin
        check("lost when the rules say", launch.lost == expect_lost);
      end
      if (launch.lost) begin
        check("no read ahead of the poison", !mem_rd_valid);
      end
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    directed();
    err_directed();
    random_lookups();
    random_err_lookups();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
