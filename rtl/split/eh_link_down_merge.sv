// Downstream merge of one link split channel, with a FIFO per slice whose heads take turns.
module eh_link_down_merge
  import eh_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter bit          WHOLE = 1'b0  // a message of several flits leaves without a break
) (
    input logic clk,
    input logic rst_n,
    input logic closed, // take nothing, send nothing and drain the FIFOs

    input  logic [NUM_SLICES-1:0]            in_valid,
    input  logic [NUM_SLICES-1:0][WIDTH-1:0] in_flit,
    output logic [NUM_SLICES-1:0]            in_freed,  // that slice's head went to the cluster

    input  logic               out_credited,  // a credit of the cluster is held
    input  logic               out_last,      // the flit shown ends its message
    output logic               out_valid,
    output logic [  WIDTH-1:0] out_flit,
    output logic [SLICE_W-1:0] out_slice
);

  logic [NUM_SLICES-1:0]            empty;
  logic [NUM_SLICES-1:0][WIDTH-1:0] head;
  logic [NUM_SLICES-1:0]            allowed;  // may start or go on with a message
  logic [NUM_SLICES-1:0]            turn;
  logic                             any;
  logic [   SLICE_W-1:0]            index;

  // SLICE FIFOS
  // A closed link empties its FIFOs one entry a cycle, long before any re-admission can follow.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_fifo
    eh_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (in_valid[s] && !closed),
        .wdata(in_flit[s]),
        .pop  (in_freed[s] || (closed && !empty[s])),
        .rdata(head[s]),
        .empty(empty[s]),
        .full (),
        .count()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // TURNS
  eh_rr_arb #(
      .N(NUM_SLICES)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .req   (~empty & allowed),
      .accept(out_valid),
      .any   (any),
      .grant (turn),
      .index (index)
  );

  assign out_valid = any && out_credited && !closed;
  assign out_flit  = head[index];
  assign out_slice = index;
  assign in_freed  = out_valid ? turn : '0;

  // MESSAGE LOCK
  if (WHOLE) begin : g_whole
    logic               busy_q;  // a message is part sent
    logic [SLICE_W-1:0] owner_q;

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_allowed
      assign allowed[s] = !busy_q || (owner_q == SLICE_W'(s));
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy_q  <= 1'b0;
        owner_q <= '0;
      end else if (closed) begin
        busy_q <= 1'b0;
      end else if (out_valid) begin
        busy_q  <= !out_last;
        owner_q <= index;
      end
    end
  end else begin : g_single
    assign allowed = '1;

    logic unused_last;
    assign unused_last = out_last;
  end

endmodule
