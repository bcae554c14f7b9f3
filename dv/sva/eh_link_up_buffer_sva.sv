// Entry, credit and isolation checks on one upstream buffer of a link split.
module eh_link_up_buffer_sva
  import eh_pkg::*;
#(
    parameter int unsigned DEPTH = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             closed,
    input logic                             in_valid,
    input logic [NUM_SLICES-1:0]            out_credited,
    input logic [NUM_SLICES-1:0]            out_valid,
    input logic [     DEPTH-1:0]            valid_q,
    input logic [     DEPTH-1:0]            enter,
    input logic [NUM_SLICES-1:0][DEPTH-1:0] mine,
    input logic [NUM_SLICES-1:0][DEPTH-1:0] oldest
);

  int unsigned failures = 0;  // read by the testbench for its verdict

  function automatic void failed(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // ENTRIES OF THE LAST CYCLE
  logic [NUM_SLICES-1:0][DEPTH-1:0] sent_q;  // entry each slice took
  logic [NUM_SLICES-1:0][DEPTH-1:0] kept_q;  // entries of a slice that took none, link open

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      sent_q[s] <= out_valid[s] ? oldest[s] : '0;
      kept_q[s] <= (out_valid[s] || closed) ? '0 : mine[s];
    end
  end

  // RULES, ONE EXPRESSION EACH
  logic                  no_overflow;
  logic                  enter_free;
  logic                  slices_apart;
  logic [NUM_SLICES-1:0] send_credited;
  logic [NUM_SLICES-1:0] send_one;
  logic [NUM_SLICES-1:0] send_own;
  logic [NUM_SLICES-1:0] send_frees;
  logic [NUM_SLICES-1:0] held_until_sent;

  // A flit into a full buffer would be lost, because the cluster holds no credit for it.
  assign no_overflow = !in_valid || closed || valid_q != '1;
  assign enter_free  = $onehot0(enter) && (enter & valid_q) == '0;

  always_comb begin
    slices_apart = 1'b1;
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int t = s + 1; t < NUM_SLICES; t++) begin
        if ((mine[s] & mine[t]) != '0) slices_apart = 1'b0;
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rule
    assign send_credited[s]   = !out_valid[s] || (out_credited[s] && !closed);
    assign send_one[s]        = !out_valid[s] || $onehot(oldest[s]);
    assign send_own[s]        = (oldest[s] & ~mine[s]) == '0;
    assign send_frees[s]      = (valid_q & sent_q[s]) == '0;
    assign held_until_sent[s] = (valid_q & kept_q[s]) == kept_q[s];
  end

  // ASSERTIONS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) no_overflow)
  else failed("a_no_overflow");
  a_enter_free :
  assert property (@(posedge clk) disable iff (!rst_n) enter_free)
  else failed("a_enter_free");
  a_closed_empties :
  assert property (@(posedge clk) disable iff (!rst_n) closed |=> valid_q == '0)
  else failed("a_closed_empties");
  a_send_credited :
  assert property (@(posedge clk) disable iff (!rst_n) &send_credited)
  else failed("a_send_credited");
  a_send_one :
  assert property (@(posedge clk) disable iff (!rst_n) &send_one)
  else failed("a_send_one");
  a_send_own :
  assert property (@(posedge clk) disable iff (!rst_n) &send_own)
  else failed("a_send_own");
  a_send_frees :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> &send_frees)
  else failed("a_send_frees");
  a_held_until_sent :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> &held_until_sent)
  else failed("a_held_until_sent");
  a_slices_apart :
  assert property (@(posedge clk) disable iff (!rst_n) slices_apart)
  else failed("a_slices_apart");

endmodule

bind eh_link_up_buffer eh_link_up_buffer_sva #(
    .DEPTH(DEPTH)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .closed      (closed),
    .in_valid    (in_valid),
    .out_credited(out_credited),
    .out_valid   (out_valid),
    .valid_q     (valid_q),
    .enter       (enter),
    .mine        (mine),
    .oldest      (oldest)
);
