// Round-robin choice among entries queued for re-issue, held until F0 takes it.
module eh_trk_reissue_arb
  import eh_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic [NUM_TRK-1:0] ready,
    input  logic               take,
    output logic               valid,
    output logic [  TRK_W-1:0] trk
);

  logic [NUM_TRK-1:0] after_q;  // entries above the last one taken
  logic               offer_q;
  logic [NUM_TRK-1:0] offer_pick_q;
  logic [NUM_TRK-1:0] offer_after_q;  // entries above the one on offer
  logic [  TRK_W-1:0] offer_trk_q;
  logic [NUM_TRK-1:0] open;
  logic [NUM_TRK-1:0] upper;
  logic [  TRK_W-1:0] upper_trk;
  logic [  TRK_W-1:0] open_trk;
  logic               upper_any;
  logic               open_any;
  logic [NUM_TRK-1:0] above;  // entries above the pick
  logic [NUM_TRK-1:0] pick;
  logic [  TRK_W-1:0] pick_trk;
  logic               load;

  // Lowest set bit as an index, found by halves. The tree keeps the search log deep, where a spread of
  // the bits was mapped as a chain through all 32 entries.
  function automatic logic [TRK_W:0] first_of(input logic [NUM_TRK-1:0] bits);
    logic [NUM_TRK-1:0]            any;
    logic [NUM_TRK-1:0][TRK_W-1:0] index;
    any   = bits;
    index = '0;
    for (int level = 0; level < TRK_W; level++) begin
      for (int b = 0; b < (NUM_TRK >> (level + 1)); b++) begin
        index[b] = any[2*b] ? index[2*b] : (index[2*b+1] | TRK_W'(1 << level));
        any[b]   = any[2*b] || any[2*b+1];
      end
    end
    return {any[0], index[0]};
  endfunction

  // ROUND ROBIN
  // The choice is made a cycle ahead into an offer register, so F0 sees the entry from flops. The entry
  // on offer is left out of the next choice, because its ready bit is still set in the cycle it is taken.
  // Both searches run at once and the wrap only selects between them.
  assign open  = ready & ~offer_pick_q;
  assign upper = open & after_q;

  assign {upper_any, upper_trk} = first_of(upper);
  assign {open_any, open_trk}   = first_of(open);
  assign pick_trk               = upper_any ? upper_trk : open_trk;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      pick[i]  = open_any && (pick_trk == TRK_W'(i));
      above[i] = open_any && (TRK_W'(i) > pick_trk);
    end
  end

  // OFFER
  // The entries above the offer are registered with it, because take comes late from F0 and reset, and
  // a spread behind it would be a long chain.
  assign valid = offer_q && ((offer_pick_q & ready) != '0);
  assign trk   = offer_trk_q;
  assign load  = !valid || take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_q       <= '0;
      offer_q       <= 1'b0;
      offer_pick_q  <= '0;
      offer_after_q <= '0;
      offer_trk_q   <= '0;
    end else begin
      if (valid && take) begin
        after_q <= offer_after_q;
      end
      if (load) begin
        offer_q       <= open_any;
        offer_pick_q  <= pick;
        offer_after_q <= above;
        offer_trk_q   <= pick_trk;
      end
    end
  end

endmodule
