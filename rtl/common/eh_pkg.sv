// Shared parameters, message formats and internal records of the home node.
package eh_pkg;

  // ---------------------------------------------------------------------------
  // SIZES
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_CLUSTERS = 8;  // presence vector width
  localparam int unsigned CLUSTER_INDEX_W = $clog2(MAX_CLUSTERS);
  localparam int unsigned NUM_AGENTS = 10;  // clusters plus I/O ports, both builds
  localparam int unsigned AGENT_W = 4;

  localparam int unsigned ADDR_W = 32;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;  // 26
  localparam int unsigned DATA_W = 128;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned BEATS = 4;
  localparam int unsigned BEAT_W = 2;

  // Each slice of the two-slice build holds half the filter, so both slices together keep 32,768 lines.
`ifdef EH_TWO_SLICE
  localparam int unsigned NUM_SLICES = 2;
  localparam int unsigned NUM_SETS = 2048;
  localparam int unsigned SET_W = 11;
`else
  localparam int unsigned NUM_SLICES = 1;
  localparam int unsigned NUM_SETS = 4096;
  localparam int unsigned SET_W = 12;
`endif
  localparam int unsigned NUM_WAYS = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned ROWS = NUM_SETS / NUM_BANKS;  // 1024, 512 a slice of two
  localparam int unsigned ROW_W = SET_W - BANK_W;
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;  // 14, 15 a slice of two
  localparam int unsigned PLRU_W = NUM_WAYS - 1;

  localparam int unsigned NUM_TRK = 32;
  localparam int unsigned TRK_W = 5;
  localparam int unsigned AGENT_TRK = 28;  // most trackers agent requests may hold
  localparam int unsigned INTERNAL_TRK = 4;  // kept for victims and reclaims
  localparam int unsigned IO_PORT_TRK = 8;  // most trackers one I/O port may hold

  localparam int unsigned TXN_W = 5;  // cluster transaction id
  localparam int unsigned ACK_CNT_W = 3;
  localparam int unsigned AXI_ID_W = 4;  // I/O port AXI IDs
  localparam int unsigned MEM_ID_W = TRK_W;

  // link buffers the home owns, returned as credits after reset
  localparam int unsigned REQ_CREDITS = 4;
  localparam int unsigned RSP_UP_CREDITS = 4;
  localparam int unsigned DAT_UP_CREDITS = 8;
  localparam int unsigned CREDIT_W = 4;  // downstream credit counters, 15 at most

  localparam int unsigned FILTER_ENTRY_W = TAG_W + 2 + MAX_CLUSTERS;  // 24
  localparam int unsigned FILTER_ECC_W = 6;
  localparam int unsigned FILTER_WORD_W = 32;  // entry, check bits, two spare
  localparam int unsigned LB_ECC_W = 8;  // per 64-bit half beat
  localparam int unsigned LB_BANKS = 2;  // line buffer banks on trk[0], one RAM read a bank a cycle

  localparam int unsigned TIMEOUT_W = 16;  // agent timer limit
  localparam int unsigned SCRUB_PERIOD_W = 10;
  localparam int unsigned FILTER_BIT_W = 5;  // bit of a stored filter word
  localparam int unsigned LB_BIT_W = 8;  // bit of a stored line buffer beat, data then check bits

  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;
  localparam int unsigned APB_PROT_W = 3;

  // AXI4 fields of the I/O and memory ports
  localparam int unsigned AXLEN_W = 8;
  localparam int unsigned AXSIZE_W = 3;
  localparam int unsigned AXBURST_W = 2;
  localparam int unsigned AXCACHE_W = 4;
  localparam int unsigned AXPROT_W = 3;
  localparam int unsigned XRESP_W = 2;

  localparam int unsigned FENCE_CAUSE_W = 3;  // snoop answer, tracker wait, link credit, register, peer slice

  // TWO-SLICE TOP
  // The slice index goes on top of the htid, the memory ID and the APB address there.
  localparam int unsigned SLICE_W = 1;
  localparam int unsigned HASH_LSB = 12;  // slice = parity of the 4 KiB page number
  localparam int unsigned TOP_HTID_W = TRK_W + SLICE_W;
  localparam int unsigned TOP_MEM_ID_W = MEM_ID_W + SLICE_W;
  localparam int unsigned TOP_APB_ADDR_W = APB_ADDR_W + SLICE_W;

  // ---------------------------------------------------------------------------
  // LINK MESSAGES
  // ---------------------------------------------------------------------------
  localparam int unsigned REQ_OP_W = 3;
  localparam int unsigned ATOMIC_OP_W = 3;
  localparam int unsigned SNP_OP_W = 3;
  localparam int unsigned RSP_UP_OP_W = 2;
  localparam int unsigned RSP_DN_OP_W = 3;
  localparam int unsigned DAT_UP_OP_W = 2;
  localparam int unsigned DAT_DN_OP_W = 1;
  localparam int unsigned STATE_W = 2;  // cache state on the links

  typedef enum logic [REQ_OP_W-1:0] {
    REQ_READ_SHARED  = 3'd0,
    REQ_READ_UNIQUE  = 3'd1,
    REQ_CLEAN_UNIQUE = 3'd2,
    REQ_WRITE_BACK   = 3'd3,
    REQ_EVICT        = 3'd4,
    REQ_ATOMIC       = 3'd5
  } req_op_e;

  typedef enum logic [ATOMIC_OP_W-1:0] {
    ATOM_ADD  = 3'd0,
    ATOM_SWAP = 3'd1,
    ATOM_CAS  = 3'd2,
    ATOM_SMIN = 3'd3,
    ATOM_SMAX = 3'd4,
    ATOM_UMIN = 3'd5,
    ATOM_UMAX = 3'd6
  } atomic_op_e;

  typedef enum logic [SNP_OP_W-1:0] {
    SNP_INV        = 3'd0,
    SNP_UNIQUE     = 3'd1,
    SNP_SHARED     = 3'd2,
    SNP_FWD_SHARED = 3'd3,
    SNP_FWD_UNIQUE = 3'd4
  } snp_op_e;

  typedef enum logic [RSP_UP_OP_W-1:0] {
    RSPU_SNP_RESP = 2'd0,
    RSPU_COMP_ACK = 2'd1,
    RSPU_INV_ACK  = 2'd2
  } rsp_up_op_e;

  typedef enum logic [RSP_DN_OP_W-1:0] {
    RSPD_COMP       = 3'd0,
    RSPD_DBID_RESP  = 3'd1,
    RSPD_RETRY_ACK  = 3'd2,
    RSPD_PCRD_GRANT = 3'd3,
    RSPD_INV_ACK    = 3'd4
  } rsp_dn_op_e;

  typedef enum logic [DAT_UP_OP_W-1:0] {
    DATU_SNP_RESP_DATA = 2'd0,
    DATU_WRITE_DATA    = 2'd1,
    DATU_ATOMIC_DATA   = 2'd2,
    DATU_FWD_DATA      = 2'd3
  } dat_up_op_e;

  typedef enum logic [DAT_DN_OP_W-1:0] {
    DATD_COMP_DATA   = 1'b0,
    DATD_ATOMIC_DATA = 1'b1
  } dat_dn_op_e;

  // cache state granted to, or kept by, a cluster
  typedef enum logic [STATE_W-1:0] {
    CST_I  = 2'd0,
    CST_SC = 2'd1,
    CST_UC = 2'd2,
    CST_UD = 2'd3
  } cache_state_e;

  typedef struct packed {
    req_op_e           opcode;
    logic [TXN_W-1:0]  txn_id;
    logic [ADDR_W-1:0] addr;         // byte address, line aligned but for Atomic
    logic              allow_retry;
    atomic_op_e        atomic_op;
    logic              atomic_size;  // 0: 32 bit, 1: 64 bit
  } req_flit_t;

  typedef struct packed {
    snp_op_e                opcode;
    logic [TRK_W-1:0]       htid;
    logic [LINE_ADDR_W-1:0] line;
    logic [AGENT_W-1:0]     req_agent;  // forwards and SnpInv
    logic [TXN_W-1:0]       req_txn;
  } snp_flit_t;

  typedef struct packed {
    rsp_up_op_e       opcode;
    logic [TRK_W-1:0] htid;
    logic             held;    // SnpResp, InvAck: a copy was held
    logic             dirty;   // SnpResp: the copy was dirty
    logic             fwd;     // SnpResp: the line went to the requester
    logic             shared;  // SnpResp: a clean copy is kept
  } rsp_up_flit_t;

  typedef struct packed {
    rsp_dn_op_e           opcode;
    logic [TXN_W-1:0]     txn_id;
    logic [TRK_W-1:0]     htid;
    logic [ACK_CNT_W-1:0] ack_count;
    cache_state_e         state;
  } rsp_dn_flit_t;

  typedef struct packed {
    dat_up_op_e        opcode;
    logic [TRK_W-1:0]  htid;
    logic [BEAT_W-1:0] beat;
    cache_state_e      state;        // FwdData: state for the requester
    logic              dirty;        // SnpRespData: the copy was dirty
    logic              shared;       // SnpRespData: a clean copy is kept
    logic              still_valid;  // WriteData: copy still dirty unique when sent
    logic              poison;
    logic [DATA_W-1:0] data;
  } dat_up_flit_t;

  typedef struct packed {
    dat_dn_op_e           opcode;
    logic [TXN_W-1:0]     txn_id;
    logic [TRK_W-1:0]     htid;
    logic [BEAT_W-1:0]    beat;
    cache_state_e         state;
    logic [ACK_CNT_W-1:0] ack_count;
    logic                 err;        // AtomicData: misaligned, nothing changed
    logic                 poison;
    logic [DATA_W-1:0]    data;
  } dat_dn_flit_t;

  // upstream data beat as reported to the protocol engine, the data itself is in the slot
  typedef struct packed {
    dat_up_op_e        opcode;
    logic [TRK_W-1:0]  htid;
    logic [BEAT_W-1:0] beat;
    cache_state_e      state;
    logic              dirty;
    logic              shared;
    logic              still_valid;
    logic              poison;
  } dat_up_hdr_t;

  // downstream message posted by the engine or the ingress, sent whole by the router
  typedef enum logic [2:0] {
    DN_COMP        = 3'd0,
    DN_DBID_RESP   = 3'd1,
    DN_INV_ACK     = 3'd2,
    DN_RETRY_ACK   = 3'd3,
    DN_PCRD_GRANT  = 3'd4,
    DN_COMP_DATA   = 3'd5,  // four beats from the tracker's slot, with their poison bits
    DN_ATOMIC_DATA = 3'd6   // one beat, old value in bits 63:0
  } dn_kind_e;

  typedef struct packed {
    dn_kind_e             kind;
    logic [TXN_W-1:0]     txn_id;
    logic [TRK_W-1:0]     trk;
    logic [ACK_CNT_W-1:0] ack_count;
    cache_state_e         state;
    logic                 err;
    logic                 poison;     // DN_ATOMIC_DATA
    logic [BEATS-1:0]     poison_beats;  // DN_COMP_DATA: beats sent poisoned whatever the slot holds
    logic [63:0]          value;      // DN_ATOMIC_DATA
  } dn_msg_t;

  localparam int unsigned LB_RD_LAT = 2;  // line buffer read grant to data, in cycles

  // ---------------------------------------------------------------------------
  // AXI4 CHANNELS OF THE SPLIT AND MERGE UNITS
  // ---------------------------------------------------------------------------
  // IDs and user bits travel beside these, because their widths differ between ports.
  typedef struct packed {
    logic [ADDR_W-1:0]    addr;
    logic [AXLEN_W-1:0]   len;
    logic [AXSIZE_W-1:0]  size;
    logic [AXBURST_W-1:0] burst;
    logic                 lock;
    logic [AXCACHE_W-1:0] cache;
    logic [AXPROT_W-1:0]  prot;
  } axi_ax_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } axi_w_t;

  typedef struct packed {
    logic [DATA_W-1:0]  data;
    logic [XRESP_W-1:0] resp;
    logic               last;
  } axi_r_t;

  // ---------------------------------------------------------------------------
  // SNOOP FILTER
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FST_I   = 2'd0,
    FST_S   = 2'd1,
    FST_U   = 2'd2,
    FST_ERR = 2'd3
  } filter_state_e;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    filter_state_e           state;
    logic [MAX_CLUSTERS-1:0] presence;
  } filter_entry_t;

  typedef enum logic [1:0] {
    F2_PROCEED = 2'd0,
    F2_CANCEL = 2'd1,  // chained behind an earlier tracker or a new victim, re-issued later
    F2_PARK = 2'd2  // no victim candidate or no internal tracker, re-issued on a close in the set
  } f2_outcome_e;

  // ---------------------------------------------------------------------------
  // TRACKED TRANSACTIONS
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    TOP_READ_SHARED  = 4'd0,
    TOP_READ_UNIQUE  = 4'd1,
    TOP_CLEAN_UNIQUE = 4'd2,
    TOP_WRITE_BACK   = 4'd3,
    TOP_EVICT        = 4'd4,
    TOP_ATOMIC       = 4'd5,
    TOP_IO_READ      = 4'd6,
    TOP_IO_WRITE     = 4'd7,
    TOP_VICTIM       = 4'd8,
    TOP_RECLAIM      = 4'd9
  } trk_op_e;

  // request record, written at allocation and carried down the filter pipeline
  typedef struct packed {
    trk_op_e            op;
    logic [AGENT_W-1:0] agent;
    logic [TXN_W-1:0]   txn_id;       // cluster transaction, or AXI ID of an I/O request
    logic [ADDR_W-1:0]  addr;
    logic               allow_retry;
    atomic_op_e         atomic_op;
    logic               atomic_size;
    logic               io_full;      // I/O write covers the whole line
  } trk_req_t;

  // one F2 lookup as the pipeline hands it to the decision table
  typedef struct packed {
    logic [TRK_W-1:0]    trk;
    trk_req_t            req;
    logic                hit;
    logic [WAY_W-1:0]    hit_way;
    filter_entry_t       hit_entry;
    logic [NUM_WAYS-1:0] err_ways;      // ERR now, including ways found uncorrectable in this read
    logic                free_valid;    // an I way exists
    logic [WAY_W-1:0]    free_way;
    logic                victim_valid;  // a PLRU choice among valid, not busy, not ERR ways
    logic [WAY_W-1:0]    victim_way;
    filter_entry_t       victim_entry;
  } f2_lookup_t;

  // ---------------------------------------------------------------------------
  // HELPERS
  // ---------------------------------------------------------------------------
  // lowest way set in a way mask, 0 for an empty mask
  function automatic logic [WAY_W-1:0] lowest_way(input logic [NUM_WAYS-1:0] ways);
    logic [WAY_W-1:0] way;
    way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (ways[w]) begin
        way = WAY_W'(w);
      end
    end
    return way;
  endfunction

  // Each helper takes a whole field and returns a slice of it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LINE_ADDR_W-1:0] line_of(input logic [ADDR_W-1:0] addr);
    return addr[ADDR_W-1:OFFSET_W];
  endfunction

  function automatic logic [SET_W-1:0] set_of(input logic [LINE_ADDR_W-1:0] line);
    return line[SET_W-1:0];
  endfunction

  function automatic logic [TAG_W-1:0] tag_of(input logic [LINE_ADDR_W-1:0] line);
    return line[LINE_ADDR_W-1:SET_W];
  endfunction

  function automatic logic [BANK_W-1:0] bank_of(input logic [SET_W-1:0] set);
    return set[BANK_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] row_of(input logic [SET_W-1:0] set);
    return set[SET_W-1:BANK_W];
  endfunction

  // home slice of a byte address
  function automatic logic [SLICE_W-1:0] slice_of(input logic [ADDR_W-1:0] addr);
    return ^addr[ADDR_W-1:HASH_LSB];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
