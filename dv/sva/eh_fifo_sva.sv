// Checker bound to every flop FIFO.
module eh_fifo_sva #(
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned failures = 0;  // read by the testbench for its verdict

  // HANDSHAKE
  no_overflow :
  assert property (push |-> !full || pop)
  else begin
    failures++;
    $error("no_overflow");
  end

  no_underflow :
  assert property (pop |-> !empty)
  else begin
    failures++;
    $error("no_underflow");
  end

  // FLAGS
  count_in_range :
  assert property (count <= COUNT_W'(DEPTH))
  else begin
    failures++;
    $error("count_in_range");
  end

  empty_flag :
  assert property (empty == (count == '0))
  else begin
    failures++;
    $error("empty_flag");
  end

  full_flag :
  assert property (full == (count == COUNT_W'(DEPTH)))
  else begin
    failures++;
    $error("full_flag");
  end

endmodule

bind eh_fifo eh_fifo_sva #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
