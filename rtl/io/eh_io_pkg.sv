// AXI constants, command records and burst address arithmetic of the I/O coherence bridge.
package eh_io_pkg;
  import eh_pkg::*;

  // AXI FIELDS
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;

  localparam logic [AXI_BURST_W-1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = 3'd4;  // 16 bytes, the full data width
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;

  // ADDRESS ARITHMETIC
  localparam int unsigned PAGE_W = 12;  // no INCR burst crosses 4 KiB
  localparam int unsigned LANE_W = 4;  // byte lane of a 16-byte beat
  localparam int unsigned COUNT_W = AXI_LEN_W + 1;  // beats, up to 256

  // QUEUE SIZES
  localparam int unsigned CMD_DEPTH = 4;  // address commands per channel and port
  localparam int unsigned CMD_PTR_W = 3;  // one wrap bit
  localparam int unsigned LINE_DEPTH = IO_PORT_TRK;  // line requests per channel and port
  localparam int unsigned LINE_PTR_W = 4;  // one wrap bit
  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned RBUF_DEPTH = 4;  // R beats, covers the line buffer read latency
  localparam int unsigned STAGE_DEPTH = 2;  // write lines held in the bridge per port
  localparam int unsigned STAGE_PTR_W = 2;  // one wrap bit

  // one AXI address command after decoding
  // The split fields are worked out at the address handshake, to keep them off the split's own path.
  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic                   legal;      // a shape the bridge serves, else answered SLVERR
    logic [ADDR_W-1:0]      addr;
    logic [AXI_LEN_W-1:0]   len;        // beats less one
    logic [COUNT_W-1:0]     count;      // beats
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic [PAGE_W-1:0]      wrap_mask;  // bytes spanned by a WRAP burst, less one
    logic                   one_span;   // the whole burst is one line request
  } io_cmd_t;

  // HELPERS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PAGE_W-1:0] size_mask(input logic [AXI_SIZE_W-1:0] size);
    return PAGE_W'((1 << size) - 1);
  endfunction

  // address of the beat after the one at addr
  function automatic logic [PAGE_W-1:0] next_beat(input io_cmd_t cmd, input logic [PAGE_W-1:0] addr);
    logic [PAGE_W-1:0] aligned;
    logic [PAGE_W-1:0] step;
    aligned = addr & ~size_mask(cmd.size);
    step    = aligned + (PAGE_W'(1) << cmd.size);
    case (cmd.burst)
      AXI_BURST_FIXED: return addr;
      AXI_BURST_WRAP:  return (addr & ~cmd.wrap_mask) | (step & cmd.wrap_mask);
      default:         return step;
    endcase
  endfunction

  // Beats from addr to the end of its line request. A WRAP burst of one line or less stays in one
  // request, and a FIXED burst never leaves its line.
  function automatic logic [COUNT_W-1:0] span_beats(input io_cmd_t cmd, input logic [PAGE_W-1:0] addr);
    logic [OFFSET_W:0] room;
    room = (OFFSET_W + 1)'(1 << OFFSET_W) - (OFFSET_W + 1)'(addr[OFFSET_W-1:0] & ~size_mask(cmd.size));
    return cmd.one_span ? cmd.count : COUNT_W'(room >> cmd.size);
  endfunction

  // first byte of the next line request after the one that starts at addr
  function automatic logic [PAGE_W-1:0] next_span(input io_cmd_t cmd, input logic [PAGE_W-1:0] addr);
    logic [PAGE_W-1:0] line_end;
    line_end = {addr[PAGE_W-1:OFFSET_W], OFFSET_W'(0)} + PAGE_W'(1 << OFFSET_W);
    if (cmd.burst == AXI_BURST_WRAP) begin
      return (addr & ~cmd.wrap_mask) | (line_end & cmd.wrap_mask);
    end
    return line_end;
  endfunction

  // byte lanes carried by the beat at addr
  function automatic logic [STRB_W-1:0] lanes_of(input io_cmd_t cmd, input logic [PAGE_W-1:0] addr);
    logic [LANE_W-1:0] first;
    logic [LANE_W-1:0] last;
    logic [STRB_W-1:0] lanes;
    first = addr[LANE_W-1:0];
    last  = addr[LANE_W-1:0] | LANE_W'(size_mask(cmd.size));
    for (int l = 0; l < STRB_W; l++) begin
      lanes[l] = (LANE_W'(l) >= first) && (LANE_W'(l) <= last);
    end
    return lanes;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
