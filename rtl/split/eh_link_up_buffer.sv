// Upstream buffer of one link split channel, shared by the slices and read oldest first per slice.
module eh_link_up_buffer
  import eh_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH  = 4,    // the cluster's credits on this channel
    parameter bit          BYPASS = 1'b0  // a flit with nothing of its slice ahead may pass at once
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
  logic [NUM_SLICES-1:0]              waiting;  // an entry of that slice is held
  logic [NUM_SLICES-1:0]              send;  // the oldest held entry of that slice leaves
  logic [NUM_SLICES-1:0]              pass;  // the arriving flit goes straight to that slice

  // BYPASS
  // The output mux is selected from registers, so the path from the input is only the slice compare and
  // the valid gate. Keep it that way, because the slice's ingress takes the flit in the same cycle.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_pass
    if (BYPASS) begin : g_on
      assign pass[s] = in_valid && !closed && (in_slice == SLICE_W'(s)) && out_credited[s] && !waiting[s];
    end else begin : g_off
      assign pass[s] = 1'b0;
    end
  end

  // ARRIVAL ORDER
  assign enter = (in_valid && !closed && pass == '0) ? (~valid_q & (valid_q + 1'b1)) : '0;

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

    logic [WIDTH-1:0] held;

    always_comb begin
      held = '0;
      for (int e = 0; e < DEPTH; e++) begin
        if (oldest[s][e]) begin
          held = held | entry_q[e];
        end
      end
    end

    assign waiting[s]   = mine[s] != '0;
    assign send[s]      = waiting[s] && out_credited[s] && !closed;
    assign out_flit[s]  = (BYPASS && !waiting[s]) ? in_flit : held;
    assign out_valid[s] = send[s] || pass[s];
  end

  // ENTRIES
  always_comb begin
    leave = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (send[s]) begin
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
