// APB4 protocol and response timing of the register block.
module eh_regs_sva
  import eh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,
    input logic [APB_DATA_W-1:0] apb_prdata,
    input logic                  apb_pready,
    input logic                  apb_pslverr,
          eh_walk_if.regs        walk,
          eh_fence_if.regs       fence,
          eh_inject_if.regs      inject
);

  // failures are counted so that a testbench can fold them into its verdict
  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  logic access;
  logic setup;

  assign setup  = apb_psel && !apb_penable;
  assign access = apb_psel && apb_penable;

  // MASTER
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> access)
  else failed("a_setup_then_access");

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!rst_n) access |-> $past(apb_psel))

  else failed("a_access_after_setup");

  a_stable_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) setup || (access && !apb_pready) |=> $stable(
      apb_paddr
  ) && $stable(
      apb_pwrite
  ) && $stable(
      apb_pwdata
  ) && $stable(
      apb_pstrb
  ))

  else failed("a_stable_in_transfer");

  a_no_strobe_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && !apb_pwrite |-> apb_pstrb == '0)

  else failed("a_no_strobe_on_read");

  // SLAVE
  a_not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready)
  else failed("a_not_ready_in_reset");

  a_no_wait_states :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> apb_pready)

  else failed("a_no_wait_states");

  a_read_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) access && !apb_pwrite && !apb_pready |=> $stable(
      apb_prdata
  ))

  else failed("a_read_data_stable");

  a_known_response :
  assert property (@(posedge clk) disable iff (!rst_n) access && apb_pready |-> !$isunknown(
      {apb_pslverr, apb_prdata}
  ))

  else failed("a_known_response");

  // UNIT CONTROLS
  // An APB write takes two cycles, so a pulse to a unit never lasts two.
  a_pulses_single :
  assert property (@(posedge clk) disable iff (!rst_n) walk.clear_start || fence.force_fence != '0 ||
                   fence.readmit_req != '0 |=> !walk.clear_start && fence.force_fence == '0 &&
                   fence.readmit_req == '0)
  else failed("a_pulses_single");

  a_readmit_fenced :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(rst_n, 2) |->
                   (fence.readmit_req & ~$past(fence.fenced, 2)) == '0)
  else failed("a_readmit_fenced");

  a_filt_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n) inject.filt_arm && !inject.filt_done |=> inject.filt_arm)
  else failed("a_filt_arm_held");

  a_lb_arm_held :
  assert property (@(posedge clk) disable iff (!rst_n) inject.lb_arm && !inject.lb_done |=> inject.lb_arm)
  else failed("a_lb_arm_held");

  a_limits :
  assert property (@(posedge clk) disable iff (!rst_n) fence.limit >= TIMEOUT_W'(16) &&
                   walk.scrub_period >= SCRUB_PERIOD_W'(8))
  else failed("a_limits");

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) access && apb_pready && apb_pslverr);

endmodule

bind eh_regs eh_regs_sva u_regs_sva (.*);
