// Entry, credit and isolation checks on one upstream buffer of a link split.
module eh_link_up_buffer_sva
  import eh_pkg::*;
#(
    parameter int unsigned DEPTH  = 4,
    parameter bit          BYPASS = 1'b0
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             closed,
    input logic                             in_valid,
    input logic [   SLICE_W-1:0]            in_slice,
    input logic [NUM_SLICES-1:0]            out_credited,
    input logic [NUM_SLICES-1:0]            out_valid,
    input logic [NUM_SLICES-1:0]            send,
    input logic [NUM_SLICES-1:0]            pass,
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
      sent_q[s] <= send[s] ? oldest[s] : '0;
      kept_q[s] <= (send[s] || closed) ? '0 : mine[s];
    end
  end

  // RULES, ONE EXPRESSION EACH
  logic                  no_overflow;
  logic                  enter_free;
  logic                  slices_apart;
  logic                  arrival_kept;  // an open link takes every flit, passed or stored
  logic                  pass_or_enter;
  logic [NUM_SLICES-1:0] pass_rule;
  logic [NUM_SLICES-1:0] send_or_pass;
  logic [NUM_SLICES-1:0] send_credited;
  logic [NUM_SLICES-1:0] send_one;
  logic [NUM_SLICES-1:0] send_own;
  logic [NUM_SLICES-1:0] send_frees;
  logic [NUM_SLICES-1:0] held_until_sent;

  // A flit into a full buffer would be lost, because the cluster holds no credit for it.
  assign no_overflow = !in_valid || closed || valid_q != '1;
  assign enter_free  = $onehot0(enter) && (enter & valid_q) == '0;
  assign arrival_kept = !in_valid || closed || pass != '0 || enter != '0;
  assign pass_or_enter = $onehot0(pass) && (pass == '0 || enter == '0);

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
    assign send_one[s]        = !send[s] || $onehot(oldest[s]);
    assign send_or_pass[s]    = out_valid[s] == (send[s] || pass[s]) && !(send[s] && pass[s]);
    assign pass_rule[s]       = pass[s] == (BYPASS && in_valid && !closed && in_slice == SLICE_W'(s) &&
                                            out_credited[s] && mine[s] == '0);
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
  a_arrival_kept :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_kept)
  else failed("a_arrival_kept");
  a_pass_or_enter :
  assert property (@(posedge clk) disable iff (!rst_n) pass_or_enter)
  else failed("a_pass_or_enter");
  a_send_or_pass :
  assert property (@(posedge clk) disable iff (!rst_n) &send_or_pass)
  else failed("a_send_or_pass");
  a_pass_rule :
  assert property (@(posedge clk) disable iff (!rst_n) &pass_rule)
  else failed("a_pass_rule");

endmodule

bind eh_link_up_buffer eh_link_up_buffer_sva #(
    .DEPTH (DEPTH),
    .BYPASS(BYPASS)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .closed      (closed),
    .in_valid    (in_valid),
    .in_slice    (in_slice),
    .out_credited(out_credited),
    .out_valid   (out_valid),
    .send        (send),
    .pass        (pass),
    .valid_q     (valid_q),
    .enter       (enter),
    .mine        (mine),
    .oldest      (oldest)
);
