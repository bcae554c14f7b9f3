// Assertions on the two-port RAM wrapper.
module eh_sram_2p_sva #(
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // failures are counted so that a testbench can fold them into its verdict
  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // NO READ OF THE ROW BEING WRITTEN
  // The behavioural array returns the old word here but the SRAM macro returns X, and the equivalence
  // check compares the macros only at their pins, so the case must never arise.
  a_no_read_during_write :
  assert property (@(posedge clk) wr_en && rd_en |-> wr_addr != rd_addr)
  else failed("a_no_read_during_write");

endmodule

bind eh_sram_2p eh_sram_2p_sva #(
    .ADDR_W(ADDR_W)
) u_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
