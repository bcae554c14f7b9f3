// Error records and interrupt status from the error events of the home node.
module eh_err_mgr
  import eh_pkg::*;
  import eh_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    eh_err_if.mgr err,
    eh_csr_if.mgr csr,
    output logic irq_ce,
    output logic irq_ue,
    output logic irq_fence
);

  logic        [ERR_KINDS-1:0]                 event_q;
  logic        [ERR_KINDS-1:0][ERR_INFO_W-1:0] info_q;
  err_record_t [ERR_KINDS-1:0]                 record_q;
  logic        [    IRQ_W-1:0]                 status_q;
  logic        [    IRQ_W-1:0]                 status_set;
  logic        [    IRQ_W-1:0]                 irq_q;

  // EVENT CAPTURE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_q <= '0;
    end else begin
      event_q[ERR_FILT_CE] <= err.filt_ce;
      event_q[ERR_FILT_UE] <= err.filt_ue;
      event_q[ERR_PLRU]    <= err.plru_err;
      event_q[ERR_LB_UE]   <= err.lb_ue;
      event_q[ERR_POISON]  <= err.mem_poison;
    end
  end

  always_ff @(posedge clk) begin
    info_q[ERR_FILT_CE] <= {err.filt_ce_way, err.filt_ce_set};
    info_q[ERR_FILT_UE] <= {err.filt_ue_way, err.filt_ue_set};
    info_q[ERR_PLRU]    <= ERR_INFO_W'(err.plru_err_set);
    info_q[ERR_LB_UE]   <= ERR_INFO_W'(err.lb_ue_trk);
    info_q[ERR_POISON]  <= ERR_INFO_W'(err.mem_poison_trk);
  end

  // RECORDS
  // An event that arrives with a clear of its record starts the new record, so no error goes uncounted.
  for (genvar k = 0; k < ERR_KINDS; k++) begin : g_record
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        record_q[k] <= '0;
      end else if (csr.err_clear[k]) begin
        record_q[k]       <= '0;
        record_q[k].valid <= event_q[k];
        record_q[k].count <= ERR_COUNT_W'(event_q[k]);
        record_q[k].info  <= event_q[k] ? info_q[k] : '0;
      end else if (event_q[k]) begin
        if (!record_q[k].valid) begin
          record_q[k].valid <= 1'b1;
          record_q[k].info  <= info_q[k];
        end else begin
          record_q[k].overflow <= 1'b1;
        end
        if (record_q[k].count != '1) begin
          record_q[k].count <= record_q[k].count + 1'b1;
        end
      end
    end
  end

  // INTERRUPT STATUS
  always_comb begin
    status_set            = '0;
    status_set[IRQ_CE]    = event_q[ERR_FILT_CE] || event_q[ERR_PLRU];
    status_set[IRQ_UE]    = event_q[ERR_FILT_UE] || event_q[ERR_LB_UE] || event_q[ERR_POISON];
    status_set[IRQ_FENCE] = 1'b0;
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
  assign irq_ce         = irq_q[IRQ_CE];
  assign irq_ue         = irq_q[IRQ_UE];
  assign irq_fence      = irq_q[IRQ_FENCE];

endmodule
