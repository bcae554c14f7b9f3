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
  } pe_launch_t;

endpackage
