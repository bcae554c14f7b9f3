// Tag compare, free way, error ways and victim choice over a decoded filter row.
module eh_filter_lookup
  import eh_pkg::*;
(
    input filter_entry_t [NUM_WAYS-1:0] entry,
    input logic          [NUM_WAYS-1:0] ue,
    input logic          [   TAG_W-1:0] tag,
    input logic          [NUM_WAYS-1:0] busy_ways,
    input logic          [  PLRU_W-1:0] tree,

    output logic                         hit,
    output logic          [   WAY_W-1:0] hit_way,
    output filter_entry_t                hit_entry,
    output logic          [NUM_WAYS-1:0] err_ways,
    output logic                         free_valid,
    output logic          [   WAY_W-1:0] free_way,
    output logic                         victim_valid,
    output logic          [   WAY_W-1:0] victim_way,
    output filter_entry_t                victim_entry
);

  logic [NUM_WAYS-1:0] valid_ways;
  logic [NUM_WAYS-1:0] invalid_ways;
  logic [NUM_WAYS-1:0] match;

  // WAY CLASSES
  // A way with an uncorrectable error is neither valid nor free, whatever its decoded state says.
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    assign valid_ways[w]   = !ue[w] && (entry[w].state == FST_S || entry[w].state == FST_U);
    assign invalid_ways[w] = !ue[w] && entry[w].state == FST_I;
    assign err_ways[w]     = ue[w] || entry[w].state == FST_ERR;
    assign match[w]        = valid_ways[w] && entry[w].tag == tag;
  end

  // HIT
  // Tags of valid ways are unique in a set, so the way and entry are ORed over the match lines.
  always_comb begin
    hit_way   = '0;
    hit_entry = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (match[w]) begin
        hit_way   = hit_way | WAY_W'(w);
        hit_entry = hit_entry | entry[w];
      end
    end
  end

  assign hit = |match;

  // FREE WAY
  assign free_way   = lowest_way(invalid_ways);
  assign free_valid = |invalid_ways;

  // VICTIM
  eh_filter_plru_victim u_victim (
      .tree     (tree),
      .candidate(valid_ways & ~busy_ways),
      .valid    (victim_valid),
      .way      (victim_way)
  );

  assign victim_entry = entry[victim_way];

endmodule
