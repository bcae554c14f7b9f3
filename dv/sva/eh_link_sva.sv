// Credit and X checks on the six channels of one cluster link.
module eh_link_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned CLUSTER      = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLUSTERS-1:0]             cl_req_valid,
    input logic [NUM_CLUSTERS-1:0][       2:0] cl_req_opcode,
    input logic [NUM_CLUSTERS-1:0][ TXN_W-1:0] cl_req_txn_id,
    input logic [NUM_CLUSTERS-1:0][ADDR_W-1:0] cl_req_addr,
    input logic [NUM_CLUSTERS-1:0]             cl_req_credit,

    input logic [NUM_CLUSTERS-1:0]                  cl_snp_valid,
    input logic [NUM_CLUSTERS-1:0][            2:0] cl_snp_opcode,
    input logic [NUM_CLUSTERS-1:0][      TRK_W-1:0] cl_snp_htid,
    input logic [NUM_CLUSTERS-1:0][LINE_ADDR_W-1:0] cl_snp_line,
    input logic [NUM_CLUSTERS-1:0]                  cl_snp_credit,

    input logic [NUM_CLUSTERS-1:0]            cl_rspu_valid,
    input logic [NUM_CLUSTERS-1:0][      1:0] cl_rspu_opcode,
    input logic [NUM_CLUSTERS-1:0][TRK_W-1:0] cl_rspu_htid,
    input logic [NUM_CLUSTERS-1:0]            cl_rspu_credit,

    input logic [NUM_CLUSTERS-1:0]            cl_rspd_valid,
    input logic [NUM_CLUSTERS-1:0][      2:0] cl_rspd_opcode,
    input logic [NUM_CLUSTERS-1:0][TXN_W-1:0] cl_rspd_txn_id,
    input logic [NUM_CLUSTERS-1:0][TRK_W-1:0] cl_rspd_htid,
    input logic [NUM_CLUSTERS-1:0]            cl_rspd_credit,

    input logic [NUM_CLUSTERS-1:0]             cl_datu_valid,
    input logic [NUM_CLUSTERS-1:0][       1:0] cl_datu_opcode,
    input logic [NUM_CLUSTERS-1:0][ TRK_W-1:0] cl_datu_htid,
    input logic [NUM_CLUSTERS-1:0][BEAT_W-1:0] cl_datu_beat,
    input logic [NUM_CLUSTERS-1:0]             cl_datu_poison,
    input logic [NUM_CLUSTERS-1:0]             cl_datu_credit,

    input logic [NUM_CLUSTERS-1:0]             cl_datd_valid,
    input logic [NUM_CLUSTERS-1:0]             cl_datd_opcode,
    input logic [NUM_CLUSTERS-1:0][ TXN_W-1:0] cl_datd_txn_id,
    input logic [NUM_CLUSTERS-1:0][ TRK_W-1:0] cl_datd_htid,
    input logic [NUM_CLUSTERS-1:0][BEAT_W-1:0] cl_datd_beat,
    input logic [NUM_CLUSTERS-1:0]             cl_datd_poison,
    input logic [NUM_CLUSTERS-1:0]             cl_datd_credit,

    input logic [MAX_CLUSTERS-1:0] fenced,
    input logic [MAX_CLUSTERS-1:0] readmit
);

  // Link counts: credits returned by the receiver less flits sent, so the number the sender holds.
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned DOWN_CREDIT_MAX = (1 << CREDIT_W) - 1;

  if (CLUSTER < NUM_CLUSTERS) begin : g_link

    // ---------------------------------------------------------------------------
    // CREDITS HELD BY EACH SENDER
    // ---------------------------------------------------------------------------
    logic [COUNT_W-1:0] req_held;
    logic [COUNT_W-1:0] rspu_held;
    logic [COUNT_W-1:0] datu_held;
    logic [COUNT_W-1:0] snp_held;
    logic [COUNT_W-1:0] rspd_held;
    logic [COUNT_W-1:0] datd_held;
    logic               req_credited;  // a REQ flit sent with a credit; the home discards the others

    assign req_credited = (cl_req_valid[CLUSTER] === 1'b1) && (req_held != '0);

    function automatic logic [COUNT_W-1:0] next_count(input logic [COUNT_W-1:0] count,
                                                      input logic credit, input logic valid);
      return count + COUNT_W'(credit === 1'b1) - COUNT_W'(valid === 1'b1);
    endfunction

    // A re-admitted cluster starts again as after reset, with no credit held on either side.
    logic fenced_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fenced_q <= 1'b0;
      end else begin
        fenced_q <= fenced[CLUSTER];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || readmit[CLUSTER]) begin
        req_held  <= '0;
        rspu_held <= '0;
        datu_held <= '0;
        snp_held  <= '0;
        rspd_held <= '0;
        datd_held <= '0;
      end else begin
        req_held  <= next_count(req_held, cl_req_credit[CLUSTER], req_credited);
        rspu_held <= next_count(rspu_held, cl_rspu_credit[CLUSTER], cl_rspu_valid[CLUSTER]);
        datu_held <= next_count(datu_held, cl_datu_credit[CLUSTER], cl_datu_valid[CLUSTER]);
        snp_held  <= next_count(snp_held, cl_snp_credit[CLUSTER], cl_snp_valid[CLUSTER]);
        rspd_held <= next_count(rspd_held, cl_rspd_credit[CLUSTER], cl_rspd_valid[CLUSTER]);
        datd_held <= next_count(datd_held, cl_datd_credit[CLUSTER], cl_datd_valid[CLUSTER]);
      end
    end

    // ---------------------------------------------------------------------------
    // NO X AFTER RESET
    // ---------------------------------------------------------------------------
    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {
          cl_req_valid[CLUSTER],
          cl_snp_valid[CLUSTER],
          cl_rspu_valid[CLUSTER],
          cl_rspd_valid[CLUSTER],
          cl_datu_valid[CLUSTER],
          cl_datd_valid[CLUSTER]
        }
    ))
    else $error("link %0d: a channel valid is X", CLUSTER);

    a_credit_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {
          cl_req_credit[CLUSTER],
          cl_snp_credit[CLUSTER],
          cl_rspu_credit[CLUSTER],
          cl_rspd_credit[CLUSTER],
          cl_datu_credit[CLUSTER],
          cl_datd_credit[CLUSTER]
        }
    ))
    else $error("link %0d: a credit return is X", CLUSTER);

    a_req_fields_known :
    assert property (@(posedge clk) disable iff (!rst_n) cl_req_valid[CLUSTER] |-> !$isunknown(
        {cl_req_opcode[CLUSTER], cl_req_txn_id[CLUSTER], cl_req_addr[CLUSTER]}
    ))
    else $error("link %0d: REQ flit has X fields", CLUSTER);

    a_snp_fields_known :
    assert property (@(posedge clk) disable iff (!rst_n) cl_snp_valid[CLUSTER] |-> !$isunknown(
        {cl_snp_opcode[CLUSTER], cl_snp_htid[CLUSTER], cl_snp_line[CLUSTER]}
    ))
    else $error("link %0d: SNP flit has X fields", CLUSTER);

    a_rspu_fields_known :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspu_valid[CLUSTER] |-> !$isunknown(
        {cl_rspu_opcode[CLUSTER], cl_rspu_htid[CLUSTER]}
    ))
    else $error("link %0d: RSP up flit has X fields", CLUSTER);

    a_rspd_fields_known :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspd_valid[CLUSTER] |-> !$isunknown(
        {cl_rspd_opcode[CLUSTER], cl_rspd_txn_id[CLUSTER], cl_rspd_htid[CLUSTER]}
    ))
    else $error("link %0d: RSP down flit has X fields", CLUSTER);

    a_datu_fields_known :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datu_valid[CLUSTER] |-> !$isunknown(
        {
          cl_datu_opcode[CLUSTER],
          cl_datu_htid[CLUSTER],
          cl_datu_beat[CLUSTER],
          cl_datu_poison[CLUSTER]
        }
    ))
    else $error("link %0d: DAT up flit has X fields", CLUSTER);

    a_datd_fields_known :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datd_valid[CLUSTER] |-> !$isunknown(
        {
          cl_datd_opcode[CLUSTER],
          cl_datd_txn_id[CLUSTER],
          cl_datd_htid[CLUSTER],
          cl_datd_beat[CLUSTER],
          cl_datd_poison[CLUSTER]
        }
    ))
    else $error("link %0d: DAT down flit has X fields", CLUSTER);

    // ---------------------------------------------------------------------------
    // HOME BUFFERS: NEVER MORE CREDITS OUT THAN ENTRIES
    // ---------------------------------------------------------------------------
    a_req_buffers :
    assert property (@(posedge clk) disable iff (!rst_n) req_held <= COUNT_W'(REQ_CREDITS))
    else $error("link %0d: home returned more than %0d REQ credits", CLUSTER, REQ_CREDITS);

    a_rspu_buffers :
    assert property (@(posedge clk) disable iff (!rst_n) rspu_held <= COUNT_W'(RSP_UP_CREDITS))
    else $error("link %0d: home returned more than %0d RSP up credits", CLUSTER, RSP_UP_CREDITS);

    a_datu_buffers :
    assert property (@(posedge clk) disable iff (!rst_n) datu_held <= COUNT_W'(DAT_UP_CREDITS))
    else $error("link %0d: home returned more than %0d DAT up credits", CLUSTER, DAT_UP_CREDITS);

    // ---------------------------------------------------------------------------
    // ONE FLIT PER CREDIT HELD
    // ---------------------------------------------------------------------------
    a_fenced_quiet :
    assert property (@(posedge clk) disable iff (!rst_n) fenced_q |->
      !cl_snp_valid[CLUSTER] && !cl_rspd_valid[CLUSTER] && !cl_datd_valid[CLUSTER] &&
      !cl_req_credit[CLUSTER] && !cl_rspu_credit[CLUSTER] && !cl_datu_credit[CLUSTER])
    else $error("link %0d: home sent a flit or credit to a fenced cluster", CLUSTER);

    a_snp_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_snp_valid[CLUSTER] |-> snp_held != '0)
    else $error("link %0d: home sent a snoop without a credit", CLUSTER);

    a_rspd_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspd_valid[CLUSTER] |-> rspd_held != '0)
    else $error("link %0d: home sent on RSP down without a credit", CLUSTER);

    a_datd_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datd_valid[CLUSTER] |-> datd_held != '0)
    else $error("link %0d: home sent on DAT down without a credit", CLUSTER);

    a_rspu_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_rspu_valid[CLUSTER] |-> rspu_held != '0)
    else $error("link %0d: cluster sent on RSP up without a credit", CLUSTER);

    a_datu_credit :
    assert property (@(posedge clk) disable iff (!rst_n) cl_datu_valid[CLUSTER] |-> datu_held != '0)
    else $error("link %0d: cluster sent on DAT up without a credit", CLUSTER);

    // The home counts downstream credits in CREDIT_W bits, so a cluster must not return more.
    a_down_counts :
    assert property (@(posedge clk) disable iff (!rst_n)
      snp_held <= COUNT_W'(DOWN_CREDIT_MAX) && rspd_held <= COUNT_W'(DOWN_CREDIT_MAX) &&
      datd_held <= COUNT_W'(DOWN_CREDIT_MAX))
    else
      $error("link %0d: cluster returned more downstream credits than the home can count", CLUSTER);

  end

endmodule
