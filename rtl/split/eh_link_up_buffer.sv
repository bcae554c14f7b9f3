// Upstream buffer of one link split channel, shared by the slices and read oldest first per slice.
module eh_link_up_buffer
  import eh_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4   // the cluster's credits on this channel
) (
    input logic clk,
    input logic rst_n,
    input logic closed, // drop every entry and take none

    input logic               in_valid,
    input logic [  WIDTH-1:0] in_flit,
    input logic [SLICE_W-1:0] in_slice,

    input  logic [NUM_SLICES-1:0]            out_credited,  // a credit of that slice is held
    output logic [NUM_SLICES-1:0]            out_valid,
    output logic [NUM_SLICES-1:0][WIDTH-1:0] out_flit
);

  logic [     DEPTH-1:0][  WIDTH-1:0] entry_q;
  logic [     DEPTH-1:0]              valid_q;
  logic [     DEPTH-1:0][SLICE_W-1:0] slice_q;
  logic [     DEPTH-1:0]              enter;  // entry written this cycle
  logic [     DEPTH-1:0]              leave;
  logic [     DEPTH-1:0][  DEPTH-1:0] older;

  logic [NUM_SLICES-1:0][  DEPTH-1:0] mine;
  logic [NUM_SLICES-1:0][  DEPTH-1:0] oldest;

  // ARRIVAL ORDER
  assign enter = (in_valid && !closed) ? (~valid_q & (valid_q + 1'b1)) : '0;

  eh_age_matrix #(
      .NUM(DEPTH)
  ) u_age (
      .clk  (clk),
      .rst_n(rst_n),
      .enter(enter),
      .older(older)
  );

  // OLDEST ENTRY PER SLICE
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_pick
    always_comb begin
      for (int e = 0; e < DEPTH; e++) begin
        mine[s][e] = valid_q[e] && (slice_q[e] == SLICE_W'(s));
      end
    end

    eh_oldest_pick #(
        .NUM(DEPTH)
    ) u_pick (
        .request(mine[s]),
        .older  (older),
        .grant  (oldest[s])
    );

    always_comb begin
      out_flit[s] = '0;
      for (int e = 0; e < DEPTH; e++) begin
        if (oldest[s][e]) begin
          out_flit[s] = out_flit[s] | entry_q[e];
        end
      end
    end

    assign out_valid[s] = (mine[s] != '0) && out_credited[s] && !closed;
  end

  // ENTRIES
  always_comb begin
    leave = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (out_valid[s]) begin
        leave = leave | oldest[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (closed) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~leave) | enter;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < DEPTH; e++) begin
      if (enter[e]) begin
        entry_q[e] <= in_flit;
        slice_q[e] <= in_slice;
      end
    end
  end

endmodule
