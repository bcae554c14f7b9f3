// Pseudo-LRU tree update that makes one way the most recently used.
module eh_filter_plru_update
  import eh_pkg::*;
  import eh_filter_pkg::*;
(
    input  logic [PLRU_W-1:0] tree,
    input  logic              touch,
    input  logic [ WAY_W-1:0] way,
    output logic [PLRU_W-1:0] tree_next
);

  // Each node on the path of the touched way is turned to point away from it.
  always_comb begin
    tree_next = tree;
    if (touch) begin
      tree_next[0]                       = !way[2];
      tree_next[HALF_NODE+32'(way[2])]   = !way[1];
      tree_next[PAIR_NODE+32'(way[2:1])] = !way[0];
    end
  end

endmodule
