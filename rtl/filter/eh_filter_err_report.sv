// Error events of one decoded filter read, registered for the error manager.
module eh_filter_err_report
  import eh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DECODED READ
    input logic                valid,
    input logic [   SET_W-1:0] set,
    input logic [NUM_WAYS-1:0] ce,
    input logic [NUM_WAYS-1:0] ue,
    input logic                plru_bad,

    // EVENTS
    output logic             ce_event,
    output logic [SET_W-1:0] ce_set,
    output logic [WAY_W-1:0] ce_way,
    output logic             ue_event,
    output logic [SET_W-1:0] ue_set,
    output logic [WAY_W-1:0] ue_way,
    output logic             plru_event,
    output logic [SET_W-1:0] plru_set
);

  logic [SET_W-1:0] set_q;

  // One event of each kind per read, naming the lowest way, however many ways were hit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ce_event   <= 1'b0;
      ue_event   <= 1'b0;
      plru_event <= 1'b0;
    end else begin
      ce_event   <= valid && |ce;
      ue_event   <= valid && |ue;
      plru_event <= valid && plru_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (valid) begin
      set_q  <= set;
      ce_way <= lowest_way(ce);
      ue_way <= lowest_way(ue);
    end
  end

  assign ce_set   = set_q;
  assign ue_set   = set_q;
  assign plru_set = set_q;

endmodule
