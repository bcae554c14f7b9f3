// Interrupt bits and error record layout shared by the error manager and the registers.
package eh_csr_pkg;
  import eh_pkg::*;

  // INTERRUPTS
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned IRQ_CE = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_FENCE = 2;

  // ERROR RECORDS
  typedef enum logic [2:0] {
    ERR_FILT_CE = 3'd0,
    ERR_FILT_UE = 3'd1,
    ERR_PLRU    = 3'd2,
    ERR_LB_UE   = 3'd3,
    ERR_POISON  = 3'd4
  } err_kind_e;

  localparam int unsigned ERR_KINDS = 5;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned ERR_INFO_W = SET_W + WAY_W;  // set and way, or a tracker in the low bits

  typedef struct packed {
    logic                   valid;     // info holds the first error since the last clear
    logic                   overflow;  // more errors came after the first
    logic [ERR_COUNT_W-1:0] count;     // saturates
    logic [ERR_INFO_W-1:0]  info;
  } err_record_t;

endpackage
