// Event counter invariants: clear, freeze, bounded steps and wrap with overflow.
module eh_event_counters_sva
  import eh_pkg::*;
  import eh_csr_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eh_csr_if.counters csr
);

  // failures are counted so that a testbench can fold them into its verdict
  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  localparam logic [COUNTER_W-1:0] MAX_STEP = COUNTER_W'(EVENT_SLOTS);

  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
    a_clear_zeroes :
    assert property (@(posedge clk) disable iff (!rst_n) csr.cnt_clear[n] |=>
                     csr.cnt_value[n] == '0 && !csr.cnt_overflow[n])
    else failed("a_clear_zeroes");

    a_step_bounded :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && !csr.cnt_clear[n] && !$past(csr.cnt_clear[n]) |->
                     COUNTER_W'(csr.cnt_value[n] - $past(csr.cnt_value[n])) <= MAX_STEP)
    else failed("a_step_bounded");

    a_wrap_flags_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     $past(rst_n) && !$past(csr.cnt_clear[n]) && csr.cnt_value[n] < $past(csr.cnt_value[n]) |-> csr.cnt_overflow[n])
    else failed("a_wrap_flags_overflow");

    a_frozen_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (csr.cnt_freeze && !csr.cnt_clear[n]) [* 6] |-> $stable(csr.cnt_value[n]))
    else failed("a_frozen_stable");

    c_wrap :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(csr.cnt_overflow[n]));
  end

endmodule

bind eh_event_counters eh_event_counters_sva u_event_counters_sva (.*);
