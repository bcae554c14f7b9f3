// Reset, APB and status signals shared by tb_eh and the test sequences.
interface eh_tb_ctl_if (
    input logic clk
);

  logic               rst_n;

  // APB
  logic               psel;
  logic               penable;
  logic               pwrite;
  logic        [11:0] paddr;
  logic               pslice;  // PADDR[12] at the two-slice top
  logic        [31:0] pwdata;
  logic        [ 3:0] pstrb;
  logic        [ 2:0] pprot;
  logic        [31:0] prdata;
  logic               pready;
  logic               pslverr;

  // STATUS
  logic               init_done;  // a credit or READY was seen since the last reset
  int unsigned        init_cycles;  // reset release to that first credit or READY
  logic               irq_ce;  // interrupt outputs, each the OR of the slices at the two-slice top
  logic               irq_ue;
  logic               irq_fence;

endinterface
