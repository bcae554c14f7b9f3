// Checker bound to the request ingress.
module eh_req_ingress_sva
  import eh_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2,
    parameter int unsigned PORT_CNT_W   = 4
) (
    input logic                                                      clk,
    input logic                                                      rst_n,
    input logic      [             NUM_CLUSTERS-1:0]                 cl_req_valid,
    input logic      [             NUM_CLUSTERS-1:0]                 cl_req_credit,
    input logic      [             NUM_CLUSTERS-1:0]                 push,
    input logic                                                      init_done,
    input logic                                                      alloc_valid,
    input logic                                                      alloc_fire,
    input logic      [                      TRK_W:0]                 agent_slots,
    input logic                                                      retry_valid,
    input logic      [                          2:0]                 retry_cluster,
    input dn_kind_e                                                  retry_kind,
    input logic      [             MAX_CLUSTERS-1:0]                 retry_room,
    input logic      [             NUM_IO_PORTS-1:0]                 io_req_ready,
    input logic      [             NUM_IO_PORTS-1:0]                 io_alloc_valid,
    input logic      [                      TRK_W:0]                 reserved_total,
    input logic      [NUM_CLUSTERS+NUM_IO_PORTS-1:0]                 reserved_used,
    input logic      [             NUM_IO_PORTS-1:0][PORT_CNT_W-1:0] port_held,
    input req_flit_t [             NUM_CLUSTERS-1:0]                 cl_req_flit,
    input trk_req_t                                                  alloc_req,
    input logic      [                    TXN_W-1:0]                 retry_txn,
    input logic      [NUM_CLUSTERS+NUM_IO_PORTS-1:0][       TXN_W:0] reserved,
    input logic      [             MAX_CLUSTERS-1:0]                 fenced
);

  localparam int unsigned LINK_W = $clog2(REQ_CREDITS + 2);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned failures = 0;  // read by the testbench for its verdict

  // LINK CREDITS HELD BY EACH CLUSTER
  // A flit sent without a credit uses none, because the link discards it.
  logic [NUM_CLUSTERS-1:0][LINK_W-1:0] link_credits;
  logic [NUM_CLUSTERS-1:0] credited;  // flit sent with a credit
  logic [NUM_CLUSTERS-1:0][TXN_W:0] unanswered;  // RetryAcks not yet answered by a PCrdGrant

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      credited[c] = cl_req_valid[c] && link_credits[c] != '0 && !fenced[c];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_credits <= '0;
      unanswered   <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        // a fenced cluster loses its credits and comes back holding none
        if (fenced[c]) begin
          link_credits[c] <= '0;
        end else begin
          link_credits[c] <= link_credits[c] + LINK_W'(cl_req_credit[c]) - LINK_W'(credited[c]);
        end
        if (fenced[c]) begin
          unanswered[c] <= '0;
        end else if (retry_valid && retry_cluster == 3'(c) && retry_kind == DN_RETRY_ACK) begin
          unanswered[c] <= unanswered[c] + 1'b1;
        end else if (retry_valid && retry_cluster == 3'(c) && retry_kind == DN_PCRD_GRANT) begin
          unanswered[c] <= unanswered[c] - 1'b1;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    credits_in_range :
    assert property (link_credits[c] <= LINK_W'(REQ_CREDITS))
    else begin
      failures++;
      $error("credits_in_range");
    end

    // a flit without a credit, or of a fenced cluster, is discarded at the link
    discard_without_credit :
    assert property (cl_req_valid[c] && !credited[c] |-> !push[c])
    else begin
      failures++;
      $error("discard_without_credit");
    end

    take_with_credit :
    assert property (credited[c] |-> push[c])
    else begin
      failures++;
      $error("take_with_credit");
    end

    credit_after_init :
    assert property (cl_req_credit[c] |-> init_done)
    else begin
      failures++;
      $error("credit_after_init");
    end

    grant_after_retry :
    assert property (retry_valid && retry_cluster == 3'(c) && retry_kind == DN_PCRD_GRANT |->
                     unanswered[c] != '0)
    else begin
      failures++;
      $error("grant_after_retry");
    end

    // FENCED CLUSTERS
    no_credit_while_fenced :
    assert property (cl_req_credit[c] |-> !fenced[c])
    else begin
      failures++;
      $error("no_credit_while_fenced");
    end

    no_answer_while_fenced :
    assert property (fenced[c] |-> !(alloc_fire && alloc_req.agent == AGENT_W'(c)) &&
                                   !(retry_valid && retry_cluster == 3'(c)))
    else begin
      failures++;
      $error("no_answer_while_fenced");
    end

    reservations_released :
    assert property (fenced[c] ##1 fenced[c] |-> reserved[c] == '0)
    else begin
      failures++;
      $error("reservations_released");
    end
  end

  // ALLOCATION
  offer_after_init :
  assert property (alloc_valid |-> init_done)
  else begin
    failures++;
    $error("offer_after_init");
  end

  offer_with_slot :
  assert property (alloc_valid |-> agent_slots != '0)
  else begin
    failures++;
    $error("offer_with_slot");
  end

  unreserved_beyond_reservations :
  assert property (alloc_fire && reserved_used == '0 |-> agent_slots > reserved_total)
  else begin
    failures++;
    $error("unreserved_beyond_reservations");
  end

  reservations_covered :
  assert property (reserved_total <= agent_slots)
  else begin
    failures++;
    $error("reservations_covered");
  end

  // RETRY PATH
  retry_with_room :
  assert property (retry_valid |-> retry_room[retry_cluster] && int'(retry_cluster) < NUM_CLUSTERS)
  else begin
    failures++;
    $error("retry_with_room");
  end

  retry_kind_known :
  assert property (retry_valid |-> retry_kind inside {DN_RETRY_ACK, DN_PCRD_GRANT})
  else begin
    failures++;
    $error("retry_kind_known");
  end

  retry_after_init :
  assert property (retry_valid |-> init_done)
  else begin
    failures++;
    $error("retry_after_init");
  end

  // I/O PORTS
  io_ready_after_init :
  assert property (io_req_ready != '0 |-> init_done)
  else begin
    failures++;
    $error("io_ready_after_init");
  end

  io_alloc_on_fire :
  assert property (io_alloc_valid != '0 |-> alloc_fire && $onehot(io_alloc_valid))
  else begin
    failures++;
    $error("io_alloc_on_fire");
  end

  for (genvar p = 0; p < NUM_IO_PORTS; p++) begin : g_port
    port_limit :
    assert property (port_held[p] <= PORT_CNT_W'(IO_PORT_TRK))
    else begin
      failures++;
      $error("port_limit");
    end
  end


  // ---------------------------------------------------------------------------
  // ANSWERS IN QUEUE ORDER
  // ---------------------------------------------------------------------------
  // A copy of each cluster queue holds allow_retry and txn_id of every request not yet answered. Each
  // answer, an allocation or a RetryAck, must name the oldest one, so none is lost or answered twice.
  localparam int unsigned QUEUE_W = $clog2(REQ_CREDITS + 1);

  logic [NUM_CLUSTERS-1:0][REQ_CREDITS-1:0][TXN_W:0] queue_copy;
  logic [NUM_CLUSTERS-1:0][QUEUE_W-1:0] queue_count;
  logic [NUM_CLUSTERS-1:0][TXN_W:0] reserved_copy;  // grants less re-sends allocated
  logic [NUM_CLUSTERS-1:0] allocated;
  logic [NUM_CLUSTERS-1:0] retried;
  logic [NUM_CLUSTERS-1:0] granted;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      allocated[c] = alloc_fire && alloc_req.agent == AGENT_W'(c);
      retried[c]   = retry_valid && retry_cluster == 3'(c) && retry_kind == DN_RETRY_ACK;
      granted[c]   = retry_valid && retry_cluster == 3'(c) && retry_kind == DN_PCRD_GRANT;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count   <= '0;
      reserved_copy <= '0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        // a fenced cluster's requests are dropped unanswered, with its reservations
        if (fenced[c]) begin
          queue_count[c]   <= '0;
          reserved_copy[c] <= '0;
        end else begin
          queue_count[c] <= queue_count[c] + QUEUE_W'(credited[c]) -
                            QUEUE_W'(allocated[c] || retried[c]);
          reserved_copy[c] <= reserved_copy[c] + (TXN_W + 1)'(granted[c]) -
                              (TXN_W + 1)'(allocated[c] && !alloc_req.allow_retry);
        end
        if (allocated[c] || retried[c]) begin
          for (int k = 0; k < REQ_CREDITS - 1; k++) begin
            queue_copy[c][k] <= queue_copy[c][k+1];
          end
        end
        if (credited[c]) begin
          queue_copy[c][queue_count[c]-QUEUE_W'(allocated[c]||retried[c])] <= {
            cl_req_flit[c].allow_retry, cl_req_flit[c].txn_id
          };
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_answer
    credit_for_freed :
    assert property (cl_req_credit[c] |->
                     int'(link_credits[c]) + int'(queue_count[c]) < REQ_CREDITS)
    else begin
      failures++;
      $error("credit_for_freed");
    end

    one_answer :
    assert property (!(allocated[c] && retried[c]))
    else begin
      failures++;
      $error("one_answer");
    end

    alloc_is_head :
    assert property (allocated[c] |->
                     queue_count[c] != '0 && queue_copy[c][0] == {alloc_req.allow_retry, alloc_req.txn_id})
    else begin
      failures++;
      $error("alloc_is_head");
    end

    retry_is_head :
    assert property (retried[c] |-> queue_count[c] != '0 && queue_copy[c][0] == {1'b1, retry_txn})
    else begin
      failures++;
      $error("retry_is_head");
    end

    reservation_count :
    assert property (reserved[c] == reserved_copy[c])
    else begin
      failures++;
      $error("reservation_count");
    end

    reservation_user :
    assert property (reserved_used[c] |-> !alloc_req.allow_retry)
    else begin
      failures++;
      $error("reservation_user");
    end
  end

endmodule

bind eh_req_ingress eh_req_ingress_sva #(
    .NUM_CLUSTERS(NUM_CLUSTERS),
    .NUM_IO_PORTS(NUM_IO_PORTS),
    .PORT_CNT_W  (PORT_CNT_W)
) u_req_ingress_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .cl_req_valid  (cl_req_valid),
    .cl_req_credit (cl_req_credit),
    .push          (push[NUM_CLUSTERS-1:0]),
    .init_done     (alloc.init_done),
    .alloc_valid   (alloc.valid),
    .alloc_fire    (alloc.fire),
    .agent_slots   (alloc.agent_slots),
    .retry_valid   (retry.valid),
    .retry_cluster (retry.cluster),
    .retry_kind    (retry.msg.kind),
    .retry_room    (retry.room),
    .io_req_ready  (io.req_ready),
    .io_alloc_valid(io.alloc_valid),
    .reserved_total(reserved_total_q),
    .reserved_used (reserved_used),
    .port_held     (port_held_q),
    .cl_req_flit   (cl_req_flit),
    .alloc_req     (alloc.req),
    .retry_txn     (retry.msg.txn_id),
    .reserved      (reserved_q),
    .fenced        (fence.fenced)
);
