// Assertions on the far-atomics unit's handshakes with the engine and its result queue.
module eh_atomic_unit_sva
  import eh_pkg::*;
#(
    parameter int unsigned DEPTH = 8
) (
    input logic                                   clk,
    input logic                                   rst_n,
          eh_atomic_if.unit                       atomic,
    input logic                                   result_push,
    input logic                                   result_pop,
    input logic             [$clog2(DEPTH+1)-1:0] result_count
);

  // failures are counted so that a testbench can fold them into its verdict
  int unsigned failures = 0;

  function automatic void failed(input string name);
    failures++;
    $error("%s failed", name);
  endfunction

  logic [NUM_TRK-1:0] taken_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= (taken_q | atomic.take) & ~atomic.done;
    end
  end

  // TAKE AND DONE
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(atomic.take))
  else failed("a_take_one");
  a_take_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (atomic.take & ~atomic.req) == '0)
  else failed("a_take_requested");
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) (atomic.take & taken_q) == '0)
  else failed("a_take_once");
  a_done_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(atomic.done))
  else failed("a_done_one");
  a_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (atomic.done & ~taken_q) == '0)
  else failed("a_done_taken");

  // RESULT QUEUE
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) result_push && !result_pop |-> result_count < DEPTH)
  else failed("a_no_overflow");
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) result_pop |-> result_count != '0)
  else failed("a_no_underflow");

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({atomic.take, atomic.done, result_count}))
  else failed("a_known_control");

endmodule

bind eh_atomic_unit eh_atomic_unit_sva #(
    .DEPTH(FIFO_DEPTH)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .atomic      (atomic),
    .result_push (alu_valid_q),
    .result_pop  (wr_fire),
    .result_count(fifo_count)
);
