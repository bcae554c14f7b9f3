// AXI constants and command records of the I/O coherence bridge.
package eh_io_pkg;
  import eh_pkg::*;

  // AXI FIELDS
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;

  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_BEAT = 3'd4;  // 16 bytes, the full data width
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [AXI_RESP_W-1:0] AXI_RESP_SLVERR = 2'b10;

  // QUEUE SIZES
  localparam int unsigned BURST_LINES_W = 6;  // a 4 KiB burst spans 64 lines
  localparam int unsigned CMD_DEPTH = 4;  // address commands per channel and port
  localparam int unsigned CMD_PTR_W = 3;  // one wrap bit
  localparam int unsigned LINE_DEPTH = IO_PORT_TRK;  // line requests per channel and port
  localparam int unsigned LINE_PTR_W = 4;  // one wrap bit
  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned RBUF_DEPTH = 4;  // R beats, covers the line buffer read latency

  // one AXI address command after decoding
  typedef struct packed {
    logic [AXI_ID_W-1:0]      id;
    logic                     legal;     // a shape the bridge serves, else answered SLVERR
    logic [LINE_ADDR_W-1:0]   line;      // first line
    logic [BURST_LINES_W-1:0] lines_m1;  // lines in the burst, less one
    logic [AXI_LEN_W-1:0]     len;       // beats less one
  } io_cmd_t;

endpackage
