// Interrupt bits, error record layout and event counter sizes shared by the error manager and the registers.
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
    ERR_POISON  = 3'd4,
    ERR_LB_CE   = 3'd5,
    ERR_FENCE   = 3'd6,
    ERR_LOST    = 3'd7
  } err_kind_e;

  localparam int unsigned ERR_KINDS = 8;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned ERR_INFO_W = LINE_ADDR_W;  // set and way, tracker, cluster and cause, or line

  // SET fields of the register map keep the one-slice width, so WAY stays at bit 12 in every build.
  localparam int unsigned SET_FIELD_W = 12;

  typedef struct packed {
    logic                   valid;     // info holds the first error since the last clear
    logic                   overflow;  // more errors came after the first
    logic [ERR_COUNT_W-1:0] count;     // saturates
    logic [ERR_INFO_W-1:0]  info;
  } err_record_t;

  // EVENT COUNTERS
  localparam int unsigned NUM_COUNTERS = 8;
  localparam int unsigned COUNTER_W = 48;
  localparam int unsigned NUM_EVENTS = 32;
  localparam int unsigned EVENT_W = 5;
  localparam int unsigned EVENT_SLOTS = NUM_AGENTS;  // one bit per agent, or per occurrence

  typedef enum logic [EVENT_W-1:0] {
    EV_CYCLES           = 5'd0,
    EV_REQ_READ_SHARED  = 5'd1,
    EV_REQ_READ_UNIQUE  = 5'd2,
    EV_REQ_CLEAN_UNIQUE = 5'd3,
    EV_REQ_WRITE_BACK   = 5'd4,
    EV_REQ_EVICT        = 5'd5,
    EV_REQ_ATOMIC       = 5'd6,
    EV_REQ_IO_READ      = 5'd7,
    EV_REQ_IO_WRITE     = 5'd8,
    EV_RETRY            = 5'd9,
    EV_CREDIT_GRANT     = 5'd10,
    EV_SNP_INV          = 5'd11,
    EV_SNP_UNIQUE       = 5'd12,
    EV_SNP_SHARED       = 5'd13,
    EV_SNP_FWD_SHARED   = 5'd14,
    EV_SNP_FWD_UNIQUE   = 5'd15,
    EV_BACK_INVALIDATE  = 5'd16,
    EV_FORWARD          = 5'd17,
    EV_MEM_READ         = 5'd18,
    EV_MEM_WRITE        = 5'd19,
    EV_FILT_CE          = 5'd20,
    EV_FILT_UE          = 5'd21,
    EV_PLRU_ERR         = 5'd22,
    EV_SCRUB_ROW        = 5'd23,
    EV_BROADCAST        = 5'd24,
    EV_POISON_BEAT      = 5'd25,
    EV_MEM_POISON       = 5'd26,
    EV_LB_CE            = 5'd27,
    EV_LB_UE            = 5'd28,
    EV_FENCE            = 5'd29,
    EV_LOST             = 5'd30,
    EV_RECLAIM          = 5'd31
  } event_e;

  // events whose slots are agents, so the AGENTS filter of a counter applies
  localparam logic [NUM_EVENTS-1:0] AGENT_EVENTS = 32'h2200_FFFE;  // requests, retries, grants, snoops, poison, fences

endpackage
