// One cluster link as seen from the cluster model.
interface eh_tb_link_if
  import eh_pkg::*;
(
    input logic clk
);

  localparam int unsigned HTID_W = TRK_W + $clog2(NUM_SLICES);  // slice index on top

  // REQ
  logic                   req_valid;
  logic [            2:0] req_opcode;
  logic [      TXN_W-1:0] req_txn_id;
  logic [     ADDR_W-1:0] req_addr;
  logic                   req_allow_retry;
  logic [            2:0] req_atomic_op;
  logic                   req_atomic_size;
  logic                   req_credit;

  // SNP
  logic                   snp_valid;
  logic [            2:0] snp_opcode;
  logic [     HTID_W-1:0] snp_htid;
  logic [LINE_ADDR_W-1:0] snp_line;
  logic [    AGENT_W-1:0] snp_req_agent;
  logic [      TXN_W-1:0] snp_req_txn;
  logic                   snp_credit;

  // RSP UP
  logic                   rspu_valid;
  logic [            1:0] rspu_opcode;
  logic [     HTID_W-1:0] rspu_htid;
  logic                   rspu_held;
  logic                   rspu_dirty;
  logic                   rspu_fwd;
  logic                   rspu_shared;
  logic                   rspu_credit;

  // RSP DOWN
  logic                   rspd_valid;
  logic [            2:0] rspd_opcode;
  logic [      TXN_W-1:0] rspd_txn_id;
  logic [     HTID_W-1:0] rspd_htid;
  logic [  ACK_CNT_W-1:0] rspd_ack_count;
  logic [            1:0] rspd_state;
  logic                   rspd_credit;

  // DAT UP
  logic                   datu_valid;
  logic [            1:0] datu_opcode;
  logic [     HTID_W-1:0] datu_htid;
  logic [     BEAT_W-1:0] datu_beat;
  logic [            1:0] datu_state;
  logic                   datu_dirty;
  logic                   datu_shared;
  logic                   datu_still_valid;
  logic                   datu_poison;
  logic [     DATA_W-1:0] datu_data;
  logic                   datu_credit;

  // DAT DOWN
  logic                   datd_valid;
  logic                   datd_opcode;
  logic [      TXN_W-1:0] datd_txn_id;
  logic [     HTID_W-1:0] datd_htid;
  logic [     BEAT_W-1:0] datd_beat;
  logic [            1:0] datd_state;
  logic [  ACK_CNT_W-1:0] datd_ack_count;
  logic                   datd_err;
  logic                   datd_poison;
  logic [     DATA_W-1:0] datd_data;
  logic                   datd_credit;

endinterface
