// Checks that a home slice only sees its own lines and keeps its fence in step with the other slice.
module eh_slice_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2,
    parameter int unsigned SLICE        = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLUSTERS-1:0]             cl_req_valid,
    input logic [NUM_CLUSTERS-1:0][ADDR_W-1:0] cl_req_addr,

    input logic [NUM_IO_PORTS-1:0]             io_arvalid,
    input logic [NUM_IO_PORTS-1:0][ADDR_W-1:0] io_araddr,
    input logic [NUM_IO_PORTS-1:0]             io_awvalid,
    input logic [NUM_IO_PORTS-1:0][ADDR_W-1:0] io_awaddr,

    input logic [NUM_CLUSTERS-1:0] cl_fenced,
    input logic [NUM_CLUSTERS-1:0] peer_fenced,
    input logic [NUM_CLUSTERS-1:0] readmit_armed,
    input logic [NUM_CLUSTERS-1:0] peer_readmit_armed
);

  localparam logic [SLICE_W-1:0] HOME = SLICE_W'(SLICE);

  // ---------------------------------------------------------------------------
  // HASH
  // ---------------------------------------------------------------------------
  if (NUM_SLICES > 1) begin : g_hash
    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      a_req_in_slice :
      assert property (@(posedge clk) disable iff (!rst_n)
          cl_req_valid[c] |-> slice_of(cl_req_addr[c]) == HOME)
      else $error("slice %0d: cluster %0d sent a request for %h", SLICE, c, cl_req_addr[c]);
    end

    for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_port
      a_ar_in_slice :
      assert property (@(posedge clk) disable iff (!rst_n)
          io_arvalid[p] |-> slice_of(io_araddr[p]) == HOME)
      else $error("slice %0d: I/O port %0d read burst at %h", SLICE, p, io_araddr[p]);

      a_aw_in_slice :
      assert property (@(posedge clk) disable iff (!rst_n)
          io_awvalid[p] |-> slice_of(io_awaddr[p]) == HOME)
      else $error("slice %0d: I/O port %0d write burst at %h", SLICE, p, io_awaddr[p]);
    end
  end

  // ---------------------------------------------------------------------------
  // FENCE AND RE-ADMISSION
  // ---------------------------------------------------------------------------
  // A reset leaves the sampled history of $fell and $past in place, so a re-admission is judged only
  // when the edge before it saw rst_n high.
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_fence
    a_armed_only_fenced :
    assert property (@(posedge clk) disable iff (!rst_n)
        readmit_armed[c] |-> cl_fenced[c])
    else $error("slice %0d: cluster %0d armed for re-admission while not fenced", SLICE, c);

    a_peer_fence_next_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        peer_fenced[c] && !cl_fenced[c] |=> cl_fenced[c])
    else $error("slice %0d: cluster %0d fenced by the other slice but not here", SLICE, c);

    a_readmit_when_both_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
        readmit_armed[c] && peer_readmit_armed[c] |=> !cl_fenced[c] && !readmit_armed[c])
    else $error("slice %0d: cluster %0d armed in both slices but not re-admitted", SLICE, c);

    a_readmit_only_when_both_armed :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $fell(cl_fenced[c]) |-> $past(readmit_armed[c] && peer_readmit_armed[c]))
    else $error("slice %0d: cluster %0d re-admitted without both arms", SLICE, c);

    a_readmit_with_peer :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) && $fell(cl_fenced[c]) |-> !peer_fenced[c])
    else $error("slice %0d: cluster %0d re-admitted while the other slice keeps it fenced", SLICE, c);
  end

  // ---------------------------------------------------------------------------
  // COVERAGE
  // ---------------------------------------------------------------------------
  if (NUM_SLICES > 1) begin : g_joint
    c_armed_alone :
    cover property (@(posedge clk) disable iff (!rst_n) (readmit_armed & ~peer_readmit_armed) != '0);
    c_joint_readmit :
    cover property (@(posedge clk) disable iff (!rst_n) (readmit_armed & peer_readmit_armed) != '0);
  end

endmodule
