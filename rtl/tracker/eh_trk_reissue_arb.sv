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
  logic [NUM_TRK-1:0] choice;
  logic [NUM_TRK-1:0] above;  // entries above the pick
  logic [NUM_TRK-1:0] pick;
  logic [  TRK_W-1:0] pick_trk;
  logic               load;

  function automatic logic [NUM_TRK-1:0] spread_up(input logic [NUM_TRK-1:0] bits);
    logic [NUM_TRK-1:0] spread;
    spread = bits;
    for (int span = 1; span < NUM_TRK; span = span * 2) begin
      spread = spread | (spread << span);
    end
    return spread;
  endfunction

  // ROUND ROBIN
  // The choice is made a cycle ahead into an offer register, so F0 sees the entry from flops. The entry
  // on offer is left out of the next choice, because its ready bit is still set in the cycle it is taken.
  assign open   = ready & ~offer_pick_q;
  assign upper  = open & after_q;
  assign choice = (upper != '0) ? upper : open;
  assign above  = spread_up(choice << 1);
  assign pick   = choice & ~above;

  always_comb begin
    pick_trk = '0;
    for (int i = 0; i < NUM_TRK; i++) begin
      pick_trk = pick_trk | (pick[i] ? TRK_W'(i) : '0);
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
        offer_q       <= open != '0;
        offer_pick_q  <= pick;
        offer_after_q <= above;
        offer_trk_q   <= pick_trk;
      end
    end
  end

endmodule
