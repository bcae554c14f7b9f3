// Error record and interrupt invariants of the error manager.
module eh_err_mgr_sva
  import eh_pkg::*;
  import eh_csr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
          eh_err_if.mgr err,
          eh_csr_if.mgr csr,
    input logic         irq_ce,
    input logic         irq_ue,
    input logic         irq_fence
);

  // failures are counted so that a testbench can fold them into its verdict
  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // INTERRUPT OUTPUTS
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> {irq_fence, irq_ue, irq_ce} == $past(
      csr.irq_status & csr.irq_enable
  ))
  else failed("a_irq_registered");

  // FENCE RECORD
  a_fence_line_with_record :
  assert property (@(posedge clk) disable iff (!rst_n) !csr.record[ERR_FENCE].valid |-> csr.fence_line == '0)
  else failed("a_fence_line_with_record");

  a_fence_sets_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) && csr.record[ERR_FENCE].count != $past(csr.record[ERR_FENCE].count) &&
                   !$past(csr.err_clear[ERR_FENCE]) |-> csr.irq_status[IRQ_FENCE])
  else failed("a_fence_sets_irq");

  // EVERY LINE BUFFER EVENT COUNTED
  // An event on the error interface reaches COUNT two cycles later, and both banks can report at once.
  localparam int unsigned LB_KINDS = 2;
  localparam int unsigned LB_KIND[LB_KINDS] = '{ERR_LB_CE, ERR_LB_UE};

  function automatic int unsigned saturated(input int unsigned count);
    return (count > int'({ERR_COUNT_W{1'b1}})) ? int'({ERR_COUNT_W{1'b1}}) : count;
  endfunction

  // The copies of the last cycles are kept in registers rather than taken with $past, so every
  // simulator samples the same values.
  for (genvar i = 0; i < LB_KINDS; i++) begin : g_lb_count
    logic [        LB_BANKS-1:0] events;
    logic [        LB_BANKS-1:0] events_q;
    logic [        LB_BANKS-1:0] events_qq;
    logic                        clear_q;
    logic [ERR_COUNT_W-1:0]      count_q;
    logic [                 2:0] live_q;  // cycles out of reset, up to three

    assign events = (i == 0) ? err.lb_ce : err.lb_ue;

    always_ff @(posedge clk) begin
      events_q  <= events;
      events_qq <= events_q;
      clear_q   <= csr.err_clear[LB_KIND[i]];
      count_q   <= csr.record[LB_KIND[i]].count;
      live_q    <= rst_n ? {live_q[1:0], 1'b1} : '0;
    end

    a_lb_counted :
    assert property (@(posedge clk) disable iff (!rst_n) live_q == '1 |->
                     int'(csr.record[LB_KIND[i]].count) ==
                     saturated((clear_q ? 0 : int'(count_q)) + $countones(events_qq)))
    else failed("a_lb_counted");
  end

  // RECORDS
  for (genvar k = 0; k < ERR_KINDS; k++) begin : g_record
    a_empty_record :
    assert property (@(posedge clk) disable iff (!rst_n) !csr.record[k].valid |->
                     csr.record[k].count == '0 && !csr.record[k].overflow && csr.record[k].info == '0)
    else failed("a_empty_record");

    a_overflow_counted :
    assert property (@(posedge clk) disable iff (!rst_n) csr.record[k].overflow |-> csr.record[k].count > 1)

    else failed("a_overflow_counted");

    a_first_kept :
    assert property (@(posedge clk) disable iff (!rst_n) csr.record[k].valid && !csr.err_clear[k] |=>
                     csr.record[k].valid && $stable(
        csr.record[k].info
    ))

    else failed("a_first_kept");

    a_count_saturates :
    assert property (@(posedge clk) disable iff (!rst_n) csr.record[k].count == '1 && !csr.err_clear[k] |=>
                     csr.record[k].count == '1)

    else failed("a_count_saturates");

    c_overflow :
    cover property (@(posedge clk) disable iff (!rst_n) csr.record[k].overflow);
  end

endmodule

bind eh_err_mgr eh_err_mgr_sva u_err_mgr_sva (.*);
