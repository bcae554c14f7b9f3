// Decodes an AXI address command into the lines the bridge requests for it.
module eh_io_burst
  import eh_pkg::*;
  import eh_io_pkg::*;
(
    input  logic    [   AXI_ID_W-1:0] id,
    input  logic    [     ADDR_W-1:0] addr,
    input  logic    [  AXI_LEN_W-1:0] len,
    input  logic    [ AXI_SIZE_W-1:0] size,
    input  logic    [AXI_BURST_W-1:0] burst,
    output io_cmd_t                   cmd
);

  // Only whole-line INCR bursts are served. WRAP, FIXED, narrow, unaligned and part-line shapes are
  // answered SLVERR and never reach the home.
  assign cmd.id = id;
  assign cmd.legal    = (burst == AXI_BURST_INCR) && (size == AXI_SIZE_BEAT) && (addr[OFFSET_W-1:0] == '0)
                        && (len[BEAT_W-1:0] == BEAT_W'(BEATS - 1));
  assign cmd.line = line_of(addr);
  assign cmd.lines_m1 = len[AXI_LEN_W-1:BEAT_W];
  assign cmd.len = len;

endmodule
