// Event counters: events taken from the unit interfaces, each counter selecting one event and a set of agents.
module eh_event_counters
  import eh_pkg::*;
  import eh_csr_pkg::*;
#(
    parameter int unsigned NUM_CLUSTERS = 8,
    parameter int unsigned NUM_IO_PORTS = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    eh_csr_if.counters             csr,
    eh_alloc_if.monitor            alloc,
    eh_trk_ctl_if.monitor          trk,
    eh_snp_if.monitor              snp,
    eh_dnmsg_if.monitor            retry,
    eh_upev_if.sink                up,
    eh_memreq_if.monitor           mem,
    eh_err_if.mgr                  err,
    eh_walk_if.monitor             walk,
    eh_fence_if.monitor            fence,
    input logic [NUM_CLUSTERS-1:0] datd_poison,  // a poisoned DAT down beat leaves on that link
    input logic [NUM_IO_PORTS-1:0] io_poison     // an R beat with SLVERR is taken on that port
);

  localparam int unsigned INC_W = $clog2(EVENT_SLOTS + 1);
  localparam int unsigned HALF_W = COUNTER_W / 2;

  typedef logic [EVENT_SLOTS-1:0] slots_t;

  logic   [NUM_EVENTS-1:0][EVENT_SLOTS-1:0] events;
  logic   [NUM_EVENTS-1:0][EVENT_SLOTS-1:0] events_q;
  logic                                     snoop_taken;
  logic                                     retry_taken;
  slots_t                                   snoop_slots;
  slots_t                                   request_slot;
  slots_t                                   retry_slot;
  slots_t                                   poison_slots;
  slots_t                                   forward_slots;

  // a cluster mask in agent slots, clusters beyond the build dropped
  function automatic slots_t cluster_slots(input logic [MAX_CLUSTERS-1:0] clusters);
    slots_t slots = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) slots[c] = clusters[c];
    return slots;
  endfunction

  function automatic slots_t agent_slot(input logic [AGENT_W-1:0] agent);
    return slots_t'(1) << agent;
  endfunction

  function automatic slots_t occurrences(input logic first, input logic second);
    return slots_t'({second, first});
  endfunction

  // EVENTS
  assign snoop_taken  = snp.valid && (snp.targets & ~snp.room) == '0;
  assign snoop_slots  = cluster_slots(snp.targets & ~fence.fenced);
  assign retry_taken  = retry.valid && retry.room[retry.cluster] && !fence.fenced[retry.cluster];
  assign retry_slot   = agent_slot(AGENT_W'(retry.cluster));
  assign request_slot = agent_slot(alloc.req.agent);

  always_comb begin
    poison_slots = cluster_slots(MAX_CLUSTERS'(datd_poison));
    for (int p = 0; p < NUM_IO_PORTS; p++) poison_slots[NUM_CLUSTERS+p] = io_poison[p];
  end

  always_comb begin
    forward_slots = '0;
    for (int l = 0; l < up.LANES; l++) begin
      forward_slots[l] = up.dat_valid[l] && up.dat_hdr[l].opcode == DATU_FWD_DATA &&
                         up.dat_hdr[l].beat == BEAT_W'(BEATS - 1);
    end
  end

  always_comb begin
    events = '0;

    events[EV_CYCLES] = slots_t'(1);

    if (alloc.fire) begin
      unique case (alloc.req.op)
        TOP_READ_SHARED:  events[EV_REQ_READ_SHARED] = request_slot;
        TOP_READ_UNIQUE:  events[EV_REQ_READ_UNIQUE] = request_slot;
        TOP_CLEAN_UNIQUE: events[EV_REQ_CLEAN_UNIQUE] = request_slot;
        TOP_WRITE_BACK:   events[EV_REQ_WRITE_BACK] = request_slot;
        TOP_EVICT:        events[EV_REQ_EVICT] = request_slot;
        TOP_ATOMIC:       events[EV_REQ_ATOMIC] = request_slot;
        TOP_IO_READ:      events[EV_REQ_IO_READ] = request_slot;
        TOP_IO_WRITE:     events[EV_REQ_IO_WRITE] = request_slot;
        default:          ;
      endcase
    end

    if (retry_taken && retry.msg.kind == DN_RETRY_ACK) events[EV_RETRY] = retry_slot;
    if (retry_taken && retry.msg.kind == DN_PCRD_GRANT) events[EV_CREDIT_GRANT] = retry_slot;

    if (snoop_taken) begin
      unique case (snp.opcode)
        SNP_INV:        events[EV_SNP_INV] = snoop_slots;
        SNP_UNIQUE:     events[EV_SNP_UNIQUE] = snoop_slots;
        SNP_SHARED:     events[EV_SNP_SHARED] = snoop_slots;
        SNP_FWD_SHARED: events[EV_SNP_FWD_SHARED] = snoop_slots;
        SNP_FWD_UNIQUE: events[EV_SNP_FWD_UNIQUE] = snoop_slots;
        default:        ;
      endcase
    end

    events[EV_BACK_INVALIDATE] = slots_t'(trk.victim_valid);
    events[EV_FORWARD]         = forward_slots;
    events[EV_MEM_READ]        = slots_t'(mem.rd_valid);
    events[EV_MEM_WRITE]       = slots_t'(mem.wr_valid && mem.wr_ready);
    events[EV_FILT_CE]         = occurrences(err.filt_ce, err.scrub_ce);
    events[EV_FILT_UE]         = occurrences(err.filt_ue, err.scrub_ue);
    events[EV_PLRU_ERR]        = occurrences(err.plru_err, err.scrub_plru_err);
    events[EV_SCRUB_ROW]       = slots_t'(walk.scrub_row);
    events[EV_BROADCAST]       = slots_t'(err.broadcast);
    events[EV_POISON_BEAT]     = poison_slots;
    events[EV_MEM_POISON]      = slots_t'(err.mem_poison);
    events[EV_LB_CE]           = slots_t'(err.lb_ce);
    events[EV_LB_UE]           = slots_t'(err.lb_ue);
    events[EV_FENCE]           = err.fence ? agent_slot(AGENT_W'(err.fence_cluster)) : '0;
    events[EV_LOST]            = slots_t'(err.lost);
    events[EV_RECLAIM]         = slots_t'(trk.reclaim_valid);
  end

  // Every event is registered before any counter looks at it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  // COUNTERS
  // A clear also drops the increment in flight, so a clear keeps exactly the events of its own cycle on.
  // The 48-bit sum is split in two halves with a registered carry, because one carry chain misses the
  // clock. The low half seen by the registers is delayed by a cycle to stay in step with the high half.
  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
    slots_t                 chosen;
    logic   [    INC_W-1:0] hits;
    logic   [    INC_W-1:0] inc_q;
    logic   [   HALF_W-1:0] low_q;
    logic   [   HALF_W-1:0] low_seen_q;
    logic   [   HALF_W-1:0] high_q;
    logic                   carry_q;
    logic                   overflow_q;
    logic   [     HALF_W:0] low_sum;
    logic   [     HALF_W:0] high_sum;

    assign chosen = events_q[csr.cnt_event[n]] & (AGENT_EVENTS[csr.cnt_event[n]] ? csr.cnt_agents[n] : '1);

    always_comb begin
      hits = '0;
      for (int s = 0; s < EVENT_SLOTS; s++) hits += INC_W'(chosen[s]);
    end

    assign low_sum  = {1'b0, low_q} + (HALF_W + 1)'(inc_q);
    assign high_sum = {1'b0, high_q} + (HALF_W + 1)'(carry_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inc_q      <= '0;
        low_q      <= '0;
        low_seen_q <= '0;
        high_q     <= '0;
        carry_q    <= 1'b0;
        overflow_q <= 1'b0;
      end else begin
        inc_q <= (csr.cnt_enable[n] && !csr.cnt_freeze && !csr.cnt_clear[n]) ? hits : '0;
        if (csr.cnt_clear[n]) begin
          low_q      <= '0;
          low_seen_q <= '0;
          high_q     <= '0;
          carry_q    <= 1'b0;
          overflow_q <= 1'b0;
        end else begin
          low_q      <= low_sum[HALF_W-1:0];
          carry_q    <= low_sum[HALF_W];
          low_seen_q <= low_q;
          high_q     <= high_sum[HALF_W-1:0];
          overflow_q <= (overflow_q && !csr.cnt_overflow_clear[n]) || high_sum[HALF_W];
        end
      end
    end

    assign csr.cnt_value[n]    = {high_q, low_seen_q};
    assign csr.cnt_overflow[n] = overflow_q;
  end

endmodule
