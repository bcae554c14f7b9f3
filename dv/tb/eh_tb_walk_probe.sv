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

  assign would_enter = (reissue_valid && reissue_lookup_free) || (alloc_valid && alloc_lookup_free);
  assign held        = would_enter && !f0_fire;

  always @(posedge clk) begin
    if (!rst_n) begin
      now       = 0;
      row_count = 0;
      pass_cycle.delete();
      pass_rows.delete();
    end else begin
      now++;
      if (scrub_row) row_count++;
      if (scrub_pass) begin
        pass_cycle.push_back(now);
        pass_rows.push_back(row_count);
        row_count = 0;
      end
      if (measuring) begin
        cycles++;
        if (walk_write) walk_writes++;
        if (held) blocked++;
        if (held || walk_write) taken++;
        if (would_enter) offered++;
      end
    end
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
`endif
