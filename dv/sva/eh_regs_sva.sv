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
    input logic                  apb_pslverr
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

  c_error_response :
  cover property (@(posedge clk) disable iff (!rst_n) access && apb_pready && apb_pslverr);

endmodule

bind eh_regs eh_regs_sva u_regs_sva (.*);
