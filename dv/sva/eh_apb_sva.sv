// APB4 protocol checks on the register port.
module eh_apb_sva #(
    parameter int unsigned ADDR_W = 12,
    parameter int unsigned DATA_W = 32
) (
    input logic              clk,
    input logic              rst_n,
    input logic              psel,
    input logic              penable,
    input logic              pwrite,
    input logic [ADDR_W-1:0] paddr,
    input logic [DATA_W-1:0] pwdata,
    input logic [       3:0] pstrb,
    input logic [       2:0] pprot,
    input logic [DATA_W-1:0] prdata,
    input logic              pready,
    input logic              pslverr
);

  logic access_done;

  assign access_done = psel && penable && pready;

  // ---------------------------------------------------------------------------
  // NO X AFTER RESET
  // ---------------------------------------------------------------------------
  a_select_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(psel))
  else $error("APB: PSEL is X");

  a_request_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown(
      {penable, pwrite, paddr, pprot}
  ))
  else $error("APB: request fields X while PSEL is high");

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && pwrite |-> !$isunknown(
      {pwdata, pstrb}
  ))
  else $error("APB: write data or strobe X");

  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("APB: PREADY is X in the access phase");

  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |-> !$isunknown(
      pslverr
  ) && (pwrite || !$isunknown(
      prdata
  )))
  else $error("APB: PSLVERR or read data X at the end of a transfer");

  // ---------------------------------------------------------------------------
  // PHASES
  // ---------------------------------------------------------------------------
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("APB: PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else $error("APB: setup phase not followed by the access phase");

  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(
      {pwrite, paddr, pwdata, pstrb, pprot}
  ))
  else $error("APB: request changed while the slave was not ready");

  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |=> !penable)
  else $error("APB: PENABLE still high after a completed transfer");

  a_read_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !pwrite |-> pstrb == '0)
  else $error("APB: PSTRB not zero on a read");

endmodule
