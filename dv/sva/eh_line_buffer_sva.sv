// Assertions on the line buffer ports.
module eh_line_buffer_sva
  import eh_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eh_lb_wr_if.buffer wr_mem,
          eh_lb_wr_if.buffer wr_up0,
          eh_lb_wr_if.buffer wr_up1,
          eh_lb_wr_if.buffer wr_io,
          eh_lb_wr_if.buffer wr_atomic,
          eh_lb_rd_if.buffer rd_dn,
          eh_lb_rd_if.buffer rd_mem,
          eh_lb_rd_if.buffer rd_io,
          eh_lb_rd_if.buffer rd_atomic,
          eh_inject_if.lbuf  inj,
          eh_err_if.lbuf     err
);

  localparam int unsigned WRITERS = 5;
  localparam int unsigned READERS = 4;

  // failures are counted so that a testbench can fold them into its verdict
  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  logic [WRITERS-1:0] wr_fire;
  logic [WRITERS-1:0] wr_bank;
  logic [WRITERS-1:0] wr_ready;
  logic [WRITERS-1:0] wr_valid;
  logic [READERS-1:0] rd_fire;
  logic [READERS-1:0] rd_bank;
  logic [READERS-1:0] rd_ready;
  logic [READERS-1:0] rd_valid;
  logic [READERS-1:0] rvalid;

  assign wr_valid = {wr_atomic.valid, wr_io.valid, wr_up1.valid, wr_up0.valid, wr_mem.valid};
  assign wr_ready = {wr_atomic.ready, wr_io.ready, wr_up1.ready, wr_up0.ready, wr_mem.ready};
  assign wr_bank  = {wr_atomic.trk[0], wr_io.trk[0], wr_up1.trk[0], wr_up0.trk[0], wr_mem.trk[0]};
  assign wr_fire  = wr_valid & wr_ready;
  assign rd_valid = {rd_atomic.valid, rd_io.valid, rd_mem.valid, rd_dn.valid};
  assign rd_ready = {rd_atomic.ready, rd_io.ready, rd_mem.ready, rd_dn.ready};
  assign rd_bank  = {rd_atomic.trk[0], rd_io.trk[0], rd_mem.trk[0], rd_dn.trk[0]};
  assign rd_fire  = rd_valid & rd_ready;
  assign rvalid   = {rd_atomic.rvalid, rd_io.rvalid, rd_mem.rvalid, rd_dn.rvalid};

  // MEMORY READ DATA NEVER WAITS
  a_wr_mem_ready :
  assert property (@(posedge clk) rst_n |-> wr_mem.ready)
  else failed("a_wr_mem_ready");

  // ONE WRITE AND ONE READ A BANK
  a_one_write_bank0 :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(wr_fire & ~wr_bank) <= 1)
  else failed("a_one_write_bank0");
  a_one_write_bank1 :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(wr_fire & wr_bank) <= 1)
  else failed("a_one_write_bank1");
  a_one_read_bank0 :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(rd_fire & ~rd_bank) <= 1)
  else failed("a_one_read_bank0");
  a_one_read_bank1 :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(rd_fire & rd_bank) <= 1)
  else failed("a_one_read_bank1");

  // HANDSHAKES
  a_write_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_ready[WRITERS-1:1] & ~wr_valid[WRITERS-1:1]) == '0)
  else failed("a_write_ready_needs_valid");
  a_read_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_ready & ~rd_valid) == '0)
  else failed("a_read_ready_needs_valid");
  a_nothing_taken_in_reset :
  assert property (@(posedge clk) !rst_n |-> (wr_fire == '0) && (rd_fire == '0))
  else failed("a_nothing_taken_in_reset");

  // READ LATENCY
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    a_read_returns :
    assert property (@(posedge clk) disable iff (!rst_n) rd_fire[r] |-> ##LB_RD_LAT rvalid[r])
    else failed("a_read_returns");
    a_read_return_was_asked :
    assert property (@(posedge clk) disable iff (!rst_n)
                     rst_n [* LB_RD_LAT] ##1 rvalid[r] |-> $past(rd_fire[r], LB_RD_LAT))
    else failed("a_read_return_was_asked");
  end

  // INJECTION: one flip per arm, at a write of the chosen beat
  logic inj_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inj_seen_q <= 1'b0;
    end else begin
      inj_seen_q <= inj.lb_arm && (inj_seen_q || inj.lb_done);
    end
  end

  a_inject_once :
  assert property (@(posedge clk) disable iff (!rst_n) inj.lb_done |-> !inj_seen_q)
  else failed("a_inject_once");
  a_inject_at_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) && inj.lb_done |-> $past(inj.lb_arm && (wr_fire != '0)))
  else failed("a_inject_at_write");

  // A BANK REPORTS ITS OWN TRACKERS, ONE KIND AT A TIME
  for (genvar b = 0; b < LB_BANKS; b++) begin : g_report
    a_report_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (err.lb_ue[b] -> err.lb_ue_trk[b][0] == 1'(b)) &&
                     (err.lb_ce[b] -> err.lb_ce_trk[b][0] == 1'(b)) && !(err.lb_ue[b] && err.lb_ce[b]))
    else failed("a_report_bank");
  end

  // KNOWN CONTROL
  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {wr_ready, rd_ready, rvalid, err.lb_ue, err.lb_ce, inj.lb_done}
  ))
  else failed("a_known_control");

endmodule

bind eh_line_buffer eh_line_buffer_sva u_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_mem   (wr_mem),
    .wr_up0   (wr_up0),
    .wr_up1   (wr_up1),
    .wr_io    (wr_io),
    .wr_atomic(wr_atomic),
    .rd_dn    (rd_dn),
    .rd_mem   (rd_mem),
    .rd_io    (rd_io),
    .rd_atomic(rd_atomic),
    .inj      (inj),
    .err      (err)
);
