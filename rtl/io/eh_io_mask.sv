// Byte mask per tracker slot, written with the I/O write beats and read for the memory write.
module eh_io_mask
  import eh_pkg::*;
(
    input logic              clk,
    input logic              wr_valid,
    input logic [ TRK_W-1:0] wr_trk,
    input logic [BEAT_W-1:0] wr_beat,
    input logic [STRB_W-1:0] wr_strb,
          eh_mask_if.store   rd
);

  // No reset: every beat of a slot is written before its memory write can read it.
  logic [STRB_W-1:0] mask_q[NUM_TRK][BEATS];

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      mask_q[wr_trk][wr_beat] <= wr_strb;
    end
  end

  assign rd.strb = mask_q[rd.trk][rd.beat];

endmodule
