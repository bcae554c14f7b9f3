// AXI4 port with user bits, used for the I/O ports and the memory port.
interface eh_tb_axi_if (
    input logic clk
);

  localparam int unsigned ID_W = 6;  // memory IDs of the two-slice top, the I/O ports use the low four bits

  // WRITE ADDRESS
  logic [ID_W-1:0] awid;
  logic [    31:0] awaddr;
  logic [     7:0] awlen;
  logic [     2:0] awsize;
  logic [     1:0] awburst;
  logic            awlock;
  logic [     3:0] awcache;
  logic [     2:0] awprot;
  logic            awvalid;
  logic            awready;

  // WRITE DATA
  logic [   127:0] wdata;
  logic [    15:0] wstrb;
  logic            wlast;
  logic            wuser;
  logic            wvalid;
  logic            wready;

  // WRITE RESPONSE
  logic [ID_W-1:0] bid;
  logic [     1:0] bresp;
  logic            bvalid;
  logic            bready;

  // READ ADDRESS
  logic [ID_W-1:0] arid;
  logic [    31:0] araddr;
  logic [     7:0] arlen;
  logic [     2:0] arsize;
  logic [     1:0] arburst;
  logic            arlock;
  logic [     3:0] arcache;
  logic [     2:0] arprot;
  logic            arvalid;
  logic            arready;

  // READ DATA
  logic [ID_W-1:0] rid;
  logic [   127:0] rdata;
  logic [     1:0] rresp;
  logic            rlast;
  logic            ruser;
  logic            rvalid;
  logic            rready;

endinterface
