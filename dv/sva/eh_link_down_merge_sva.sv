// Credit, turn, drain and message checks on one downstream merge of a link split.
module eh_link_down_merge_sva
  import eh_pkg::*;
#(
    parameter int unsigned DEPTH = 4,
    parameter bit          WHOLE = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  closed,
    input logic [NUM_SLICES-1:0] empty,
    input logic [NUM_SLICES-1:0] allowed,
    input logic [NUM_SLICES-1:0] in_freed,
    input logic                  out_credited,
    input logic                  out_valid,
    input logic [   SLICE_W-1:0] out_slice,
    input logic                  out_last
);

  int unsigned failures = 0;  // read by the testbench for its verdict

  function automatic void failed(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // TURNS
  // A slice that may send its head is passed over at most once by each other slice.
  logic [NUM_SLICES-1:0]            requesting;
  logic [NUM_SLICES-1:0][SLICE_W:0] passed_q;

  assign requesting = ~empty & allowed;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_turn
    always_ff @(posedge clk) begin
      if (!rst_n || closed || empty[s]) begin
        passed_q[s] <= '0;
      end else if (out_valid && out_slice == SLICE_W'(s)) begin
        passed_q[s] <= '0;
      end else if (out_valid && requesting[s]) begin
        passed_q[s] <= passed_q[s] + 1'b1;
      end
    end

    a_turns :
    assert property (@(posedge clk) disable iff (!rst_n) passed_q[s] < NUM_SLICES)
    else failed("a_turns");
  end

  // RULES, ONE EXPRESSION EACH
  logic                  send_credited;
  logic                  send_head;
  logic [NUM_SLICES-1:0] sent_from;

  assign send_credited = !out_valid || (out_credited && !closed);
  assign send_head     = !out_valid || !empty[out_slice];
  assign sent_from     = out_valid ? NUM_SLICES'(1) << out_slice : '0;

  // ASSERTIONS
  a_send_credited :
  assert property (@(posedge clk) disable iff (!rst_n) send_credited)
  else failed("a_send_credited");
  a_send_head :
  assert property (@(posedge clk) disable iff (!rst_n) send_head)
  else failed("a_send_head");
  a_freed_is_sent :
  assert property (@(posedge clk) disable iff (!rst_n) in_freed == sent_from)
  else failed("a_freed_is_sent");
  // Pushes stop at the fence and one entry leaves a cycle, so DEPTH pops empty a full FIFO.
  a_closed_drains :
  assert property (@(posedge clk) disable iff (!rst_n) closed [* DEPTH + 1] |-> empty == '1)
  else failed("a_closed_drains");
  a_closed_takes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) closed && empty == '1 |=> empty == '1)
  else failed("a_closed_takes_nothing");

  // MESSAGES
  if (WHOLE) begin : g_whole
    logic               open_q;  // a message has started and not ended at the cluster
    logic [SLICE_W-1:0] owner_q;
    logic               message_whole;

    assign message_whole = !out_valid || !open_q || out_slice == owner_q;

    always_ff @(posedge clk) begin
      if (!rst_n || closed) begin
        open_q  <= 1'b0;
        owner_q <= '0;
      end else if (out_valid) begin
        open_q  <= !out_last;
        owner_q <= out_slice;
      end
    end

    a_message_whole :
    assert property (@(posedge clk) disable iff (!rst_n) message_whole)
    else failed("a_message_whole");
  end

endmodule

bind eh_link_down_merge eh_link_down_merge_sva #(
    .DEPTH(DEPTH),
    .WHOLE(WHOLE)
) u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .closed      (closed),
    .in_freed    (in_freed),
    .out_credited(out_credited),
    .out_last    (out_last),
    .out_valid   (out_valid),
    .out_slice   (out_slice),
    .empty       (empty),
    .allowed     (allowed)
);
