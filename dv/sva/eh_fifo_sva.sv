// Checker bound to every flop FIFO, with the head checks of a FIFO that keeps its head in a register.
module eh_fifo_sva #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned DEPTH    = 4,
    parameter bit          HEAD_REG = 1'b0,
    parameter int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic [  WIDTH-1:0] wdata,
    input logic               pop,
    input logic [  WIDTH-1:0] rdata,
    input logic               empty,
    input logic               full,
    input logic [COUNT_W-1:0] count,
    input logic               store_push,
    input logic               store_pop,
    input logic               store_empty,
    input logic [  WIDTH-1:0] store_head
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned failures = 0;  // read by the testbench for its verdict

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  // HANDSHAKE
  // A push into full storage would also overwrite its oldest entry, because every push writes a slot.
  no_overflow :
  assert property (push && full |-> pop)
  else failed("no_overflow");

  no_underflow :
  assert property (pop |-> !empty)
  else failed("no_underflow");

  // FLAGS
  count_in_range :
  assert property (count <= COUNT_W'(DEPTH))
  else failed("count_in_range");

  full_flag :
  assert property (full == (count == COUNT_W'(DEPTH)))
  else failed("full_flag");

  if (!HEAD_REG) begin : g_empty_flag
    empty_flag :
    assert property (empty == (count == '0))
    else failed("empty_flag");
  end

  // HEAD REGISTER
  // Data is compared with === because the links leave fields that a flit does not use unknown.
  if (HEAD_REG) begin : g_head_reg
    store_only_behind_head :
    assert property (!store_empty |-> !empty)
    else failed("store_only_behind_head");

    store_push_only_when_head_busy :
    assert property (store_push |-> !empty || !store_empty)
    else failed("store_push_only_when_head_busy");

    push_to_empty_reaches_head :
    assert property (empty && push |=> !empty && rdata === $past(wdata))
    else failed("push_to_empty_reaches_head");

    head_held_until_pop :
    assert property (!empty && !pop |=> !empty && $stable(rdata))
    else failed("head_held_until_pop");

    pop_loads_oldest :
    assert property (pop && store_pop |=> !empty && rdata === $past(store_head))
    else failed("pop_loads_oldest");

    pop_last_takes_push :
    assert property (pop && store_empty |=> empty == !$past(push))
    else failed("pop_last_takes_push");

    pop_last_loads_push :
    assert property (pop && store_empty && push |=> rdata === $past(wdata))
    else failed("pop_last_loads_push");
  end

endmodule

bind eh_fifo eh_fifo_sva #(
    .WIDTH   (WIDTH),
    .DEPTH   (DEPTH),
    .HEAD_REG(HEAD_REG),
    .COUNT_W (COUNT_W)
) u_fifo_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .wdata      (wdata),
    .pop        (pop),
    .rdata      (rdata),
    .empty      (empty),
    .full       (full),
    .count      (count),
    .store_push (store_push),
    .store_pop  (store_pop),
    .store_empty(store_empty),
    .store_head (store_head)
);
