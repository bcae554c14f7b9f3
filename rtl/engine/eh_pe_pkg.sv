// Records passed between the protocol engine's decision table and its tracker flows.
package eh_pe_pkg;
  import eh_pkg::*;

  // everything a tracker's flow needs from its F2 decision, loaded one cycle after F2
  typedef struct packed {
    trk_op_e flow;
    logic                    snp;          // a snoop is to be posted
    snp_op_e                 snp_op;
    logic [MAX_CLUSTERS-1:0] snp_targets;
    logic                    fwd;          // owner forwards the line, its SnpResp picks the source
    logic                    fwd_write;    // a dirty forwarded line is also written to memory
    logic                    mem_rd;       // memory read issued in F2
    logic                    dn_now;       // first downstream message is posted at once
    logic                    dn_on_data;   // CompData is posted once the line is in the slot
    dn_kind_e                dn_kind;
    cache_state_e            dn_state;
    logic [ACK_CNT_W-1:0]    dn_ack;
    logic                    inv_relay;    // InvAcks are relayed to the requester
    logic                    comp_ack;
    logic                    wb_data;
    logic                    operand;
    logic                    io_read;
    logic                    io_write;
    logic                    io_partial;
    logic                    bcast;        // broadcast pass of an ERR set, looked up again when answered
    logic                    snp_owner;    // the snoop goes to the U owner, a proxy answer loses the line
    logic                    lost;         // the line is lost: poisoned write, poisoned CompData, logged
    logic                    wb_lost;      // a WriteBack whose data never comes writes poison
    logic                    atomic;       // aligned atomic: snoops and memory read follow the operand
    logic                    atomic_rd;    // the atomic's line is read from memory, no owner to snoop
  } pe_launch_t;

  // ---------------------------------------------------------------------------
  // ROUND-ROBIN PICK
  // ---------------------------------------------------------------------------
  // The prefix ORs are written as doubling shifts, so the pick is five OR levels deep rather than
  // the ripple of a subtract across all trackers.
  function automatic logic [NUM_TRK-1:0] spread_up(input logic [NUM_TRK-1:0] bits);
    logic [NUM_TRK-1:0] spread;
    spread = bits;
    for (int span = 1; span < NUM_TRK; span = span * 2) begin
      spread = spread | (spread << span);
    end
    return spread;
  endfunction

  function automatic logic [NUM_TRK-1:0] lowest_one(input logic [NUM_TRK-1:0] bits);
    return bits & ~spread_up(bits << 1);
  endfunction

  // lowest requester above the last one served, else the lowest of all
  function automatic logic [NUM_TRK-1:0] rr_pick(input logic [NUM_TRK-1:0] req,
                                                 input logic [NUM_TRK-1:0] after_last);
    logic [NUM_TRK-1:0] upper;
    upper = req & after_last;
    return (upper != '0) ? lowest_one(upper) : lowest_one(req);
  endfunction

  function automatic logic [TRK_W-1:0] index_of(input logic [NUM_TRK-1:0] one_hot);
    logic [TRK_W-1:0] index;
    index = '0;
    for (int t = 0; t < NUM_TRK; t++) begin
      index = index | (one_hot[t] ? TRK_W'(t) : '0);
    end
    return index;
  endfunction

endpackage
