// Assertions on the far-atomics unit's handshakes with the engine and its result queue.
module eh_atomic_unit_sva
  import eh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          eh_atomic_if.unit       atom,
    input logic                   result_push,
    input logic                   result_pop,
    input logic             [2:0] result_count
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
      taken_q <= (taken_q | atom.take) & ~atom.done;
    end
  end

  // TAKE AND DONE
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(atom.take))
  else failed("a_take_one");
  a_take_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (atom.take & ~atom.req) == '0)
  else failed("a_take_requested");
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) (atom.take & taken_q) == '0)
  else failed("a_take_once");
  a_done_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(atom.done))
  else failed("a_done_one");
  a_done_taken :
  assert property (@(posedge clk) disable iff (!rst_n) (atom.done & ~taken_q) == '0)
  else failed("a_done_taken");

  // RESULT QUEUE
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) result_push && !result_pop |-> result_count < 3'd4)
  else failed("a_no_overflow");
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) result_pop |-> result_count != '0)
  else failed("a_no_underflow");

  a_known_control :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({atom.take, atom.done, result_count}))
  else failed("a_known_control");

endmodule

bind eh_atomic_unit eh_atomic_unit_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .atom        (atom),
    .result_push (lbr.rvalid),
    .result_pop  (wr_fire),
    .result_count(fifo_count)
);
