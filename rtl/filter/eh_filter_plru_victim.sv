// Pseudo-LRU victim choice over the candidate ways of one set.
module eh_filter_plru_victim
  import eh_pkg::*;
  import eh_filter_pkg::*;
(
    input  logic [  PLRU_W-1:0] tree,
    input  logic [NUM_WAYS-1:0] candidate,
    output logic                valid,
    output logic [   WAY_W-1:0] way
);

  localparam int unsigned PAIRS = NUM_WAYS / 2;
  localparam int unsigned HALVES = NUM_WAYS / 4;

  logic [ PAIRS-1:0] pair_any;
  logic [HALVES-1:0] half_any;
  logic [ PAIRS-1:0] pair_pick;
  logic [HALVES-1:0] half_pick;
  logic              root_pick;
  logic              half_choice;
  logic              pair_choice;

  // Every node decides in parallel and steps aside from a subtree without a candidate, so the descent
  // below is only three levels of muxes.
  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    assign pair_any[p]  = candidate[2*p] || candidate[2*p+1];
    assign pair_pick[p] = candidate[2*p+1] && (tree[PAIR_NODE+p] || !candidate[2*p]);
  end

  for (genvar h = 0; h < HALVES; h++) begin : g_half
    assign half_any[h]  = pair_any[2*h] || pair_any[2*h+1];
    assign half_pick[h] = pair_any[2*h+1] && (tree[HALF_NODE+h] || !pair_any[2*h]);
  end

  assign root_pick = half_any[1] && (tree[0] || !half_any[0]);

  // DESCENT
  assign half_choice = half_pick[root_pick];
  assign pair_choice = pair_pick[{root_pick, half_choice}];

  assign valid = |half_any;
  assign way = {root_pick, half_choice, pair_choice};

endmodule
