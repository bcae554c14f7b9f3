// Error records and interrupt status from the error events of the home node.
module eh_err_mgr
  import eh_pkg::*;
  import eh_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    eh_err_if.mgr err,
    eh_csr_if.mgr csr,
    input logic err_parked,  // a lookup waits on a set whose free ways are all ERR
    output logic irq_ce,
    output logic irq_ue,
    output logic irq_fence
);

  // A lookup and a scrub read can report the same kind together, and so can both line buffer banks.
  localparam int unsigned NEW_W = 2;

  logic        [ERR_KINDS-1:0][     NEW_W-1:0] new_q;
  logic        [ERR_KINDS-1:0][ERR_INFO_W-1:0] info_q;
  logic        [LINE_ADDR_W-1:0]               fence_line_q;
  logic                                        parked_q;
  logic                                        parked_rise_q;
  err_record_t [ERR_KINDS-1:0]                 record_q;
  logic        [LINE_ADDR_W-1:0]               first_fence_line_q;
  logic        [ERR_KINDS-1:0]                 seen;
  logic        [    IRQ_W-1:0]                 status_q;
  logic        [    IRQ_W-1:0]                 status_set;
  logic        [    IRQ_W-1:0]                 irq_q;

  // EVENT CAPTURE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      new_q         <= '0;
      parked_q      <= 1'b0;
      parked_rise_q <= 1'b0;
    end else begin
      new_q[ERR_FILT_CE] <= NEW_W'(err.filt_ce) + NEW_W'(err.scrub_ce);
      new_q[ERR_FILT_UE] <= NEW_W'(err.filt_ue) + NEW_W'(err.scrub_ue);
      new_q[ERR_PLRU]    <= NEW_W'(err.plru_err) + NEW_W'(err.scrub_plru_err);
      new_q[ERR_LB_UE]   <= NEW_W'($countones(err.lb_ue));
      new_q[ERR_POISON]  <= NEW_W'(err.mem_poison);
      new_q[ERR_LB_CE]   <= NEW_W'($countones(err.lb_ce));
      new_q[ERR_FENCE]   <= NEW_W'(err.fence);
      new_q[ERR_LOST]    <= NEW_W'(err.lost);
      parked_q           <= err_parked;
      parked_rise_q      <= err_parked && !parked_q;
    end
  end

  // The lookup's error is the first when a scrub read reports the same kind in the same cycle, and bank
  // 0 is the first of two line buffer reports.
  always_ff @(posedge clk) begin
    info_q[ERR_FILT_CE] <= err.filt_ce ? ERR_INFO_W'({err.filt_ce_way, SET_FIELD_W'(err.filt_ce_set)})
                                       : ERR_INFO_W'({err.scrub_ce_way, SET_FIELD_W'(err.scrub_ce_set)});
    info_q[ERR_FILT_UE] <= err.filt_ue ? ERR_INFO_W'({err.filt_ue_way, SET_FIELD_W'(err.filt_ue_set)})
                                       : ERR_INFO_W'({err.scrub_ue_way, SET_FIELD_W'(err.scrub_ue_set)});
    info_q[ERR_PLRU]    <= err.plru_err ? ERR_INFO_W'(err.plru_err_set) : ERR_INFO_W'(err.scrub_plru_err_set);
    info_q[ERR_LB_UE]   <= err.lb_ue[0] ? ERR_INFO_W'(err.lb_ue_trk[0]) : ERR_INFO_W'(err.lb_ue_trk[1]);
    info_q[ERR_POISON]  <= ERR_INFO_W'(err.mem_poison_trk);
    info_q[ERR_LB_CE]   <= err.lb_ce[0] ? ERR_INFO_W'(err.lb_ce_trk[0]) : ERR_INFO_W'(err.lb_ce_trk[1]);
    info_q[ERR_FENCE]   <= ERR_INFO_W'({err.fence_cause, 1'b0, err.fence_cluster});
    info_q[ERR_LOST]    <= ERR_INFO_W'(err.lost_line);
    fence_line_q        <= err.fence_line;
  end

  // RECORDS
  // An event that arrives with a clear of its record starts the new record, so no error goes uncounted.
  for (genvar k = 0; k < ERR_KINDS; k++) begin : g_record
    logic [ERR_COUNT_W:0] sum;

    assign seen[k] = new_q[k] != '0;
    assign sum     = {1'b0, record_q[k].count} + (ERR_COUNT_W + 1)'(new_q[k]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record_q[k] <= '0;
      end else if (csr.err_clear[k]) begin
        record_q[k].valid    <= seen[k];
        record_q[k].overflow <= new_q[k] > NEW_W'(1);
        record_q[k].count    <= ERR_COUNT_W'(new_q[k]);
        record_q[k].info     <= seen[k] ? info_q[k] : '0;
      end else if (seen[k]) begin
        record_q[k].valid <= 1'b1;
        if (!record_q[k].valid) begin
          record_q[k].info <= info_q[k];
        end
        if (record_q[k].valid || new_q[k] > NEW_W'(1)) begin
          record_q[k].overflow <= 1'b1;
        end
        record_q[k].count <= sum[ERR_COUNT_W] ? '1 : sum[ERR_COUNT_W-1:0];
      end
    end
  end

  // the fence record's line is kept with its FIRST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_fence_line_q <= '0;
    end else if (csr.err_clear[ERR_FENCE] || (seen[ERR_FENCE] && !record_q[ERR_FENCE].valid)) begin
      first_fence_line_q <= seen[ERR_FENCE] ? fence_line_q : '0;
    end
  end

  // INTERRUPT STATUS
  always_comb begin
    status_set            = '0;
    status_set[IRQ_CE]    = seen[ERR_FILT_CE] || seen[ERR_PLRU] || seen[ERR_LB_CE];
    status_set[IRQ_UE]    = seen[ERR_FILT_UE] || seen[ERR_LB_UE] || seen[ERR_POISON] || seen[ERR_LOST] ||
                            parked_rise_q;
    status_set[IRQ_FENCE] = seen[ERR_FENCE];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= '0;
    end else begin
      status_q <= (status_q & ~csr.irq_clear) | status_set;
      irq_q    <= status_q & csr.irq_enable;
    end
  end

  // OUTPUTS
  assign csr.irq_status = status_q;
  assign csr.record     = record_q;
  assign csr.fence_line = first_fence_line_q;
  assign irq_ce         = irq_q[IRQ_CE];
  assign irq_ue         = irq_q[IRQ_UE];
  assign irq_fence      = irq_q[IRQ_FENCE];

endmodule
