// Probe of the filter walker's reads, writes and held lookups for the scrub measurement.
module eh_tb_walk_probe (
    input logic clk,
    input logic rst_n,
    input logic reissue_valid,
    input logic reissue_lookup_free,
    input logic alloc_valid,
    input logic alloc_lookup_free,
    input logic f0_fire,
    input logic walk_write,
    input logic scrub_row,
    input logic scrub_pass
);
  import eh_tb_walk_pkg::*;

  logic would_enter;
  logic held;
  int   slice;

  assign would_enter = (reissue_valid && reissue_lookup_free) || (alloc_valid && alloc_lookup_free);
  assign held        = would_enter && !f0_fire;

  // The tags register at time 0, so the slice is looked up one step later.
  initial begin
    slice = 0;
    #1 slice = slice_at($sformatf("%m"));
  end

  always @(posedge clk) begin
    // Slice 0 keeps the common time base.
    if (!rst_n) begin
      if (slice == 0) now = 0;
      row_count[slice] = 0;
      pass_cycle[slice].delete();
      pass_rows[slice].delete();
    end else begin
      if (slice == 0) now++;
      if (scrub_row) row_count[slice]++;
      if (scrub_pass) begin
        pass_cycle[slice].push_back(now);
        pass_rows[slice].push_back(row_count[slice]);
        row_count[slice] = 0;
      end
      if (measuring) begin
        cycles[slice]++;
        if (walk_write) walk_writes[slice]++;
        if (held) blocked[slice]++;
        if (held || walk_write) taken[slice]++;
        if (would_enter) offered[slice]++;
      end
    end
  end

endmodule

// Each slice's home node records its own scope and slice index for the probes inside it.
module eh_tb_slice_tag #(
    parameter int unsigned SLICE = 0
);
  string path;
  int    cut;

  initial begin
    path = $sformatf("%m");
    cut  = path.len() - 1;
    while (cut > 0 && path[cut] != ".") cut--;
    eh_tb_walk_pkg::slice_of_scope[path.substr(0, cut-1)] = SLICE;
  end
endmodule

`ifndef EH_GATE_LEVEL
// The netlist keeps no filter pipeline to bind to.
bind eh_filter_pipe eh_tb_walk_probe u_walk_probe (
    .clk                (clk),
    .rst_n              (rst_n),
    .reissue_valid      (reissue.valid),
    .reissue_lookup_free(reissue_lookup_free),
    .alloc_valid        (alloc.valid),
    .alloc_lookup_free  (alloc_lookup_free),
    .f0_fire            (f0_fire),
    .walk_write         (walk_wr_entry_en || walk_wr_plru_en),
    .scrub_row          (walk.scrub_row),
    .scrub_pass         (walk.scrub_pass)
);

`ifdef EH_TWO_SLICE
bind eh_home_node eh_tb_slice_tag #(.SLICE(SLICE)) u_slice_tag ();
`endif
`endif
