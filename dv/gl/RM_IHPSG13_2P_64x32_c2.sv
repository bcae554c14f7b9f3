// Four-state model of the 64 x 32 two-port macro for netlist simulation.
`timescale 1ns / 1ps
module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  localparam int unsigned WORDS = 64;
  localparam int unsigned BITS = 32;
  localparam int unsigned ADDR_W = 6;
  localparam int unsigned IN_W = 3 + ADDR_W + BITS;

  logic [BITS-1:0] mem[WORDS];  // every word starts unknown
  logic [BITS-1:0] dout[2];

  assign A_DOUT = dout[0];
  assign B_DOUT = dout[1];

  // INPUTS BEFORE THE EDGE
  // Netlist cells switch in zero time at the same edge, so the pins are taken as they stood at the end of
  // the previous time step.
  logic [IN_W-1:0] live[2];
  logic [IN_W-1:0] current[2];
  logic [IN_W-1:0] earlier[2];
  time changed[2] = '{0, 0};

  assign live[0] = {A_MEN, A_WEN, A_REN, A_ADDR, A_DIN};
  assign live[1] = {B_MEN, B_WEN, B_REN, B_ADDR, B_DIN};

  for (genvar p = 0; p < 2; p++) begin : g_port
    always @(live[p]) begin
      if ($time != changed[p]) begin
        earlier[p] = current[p];
        changed[p] = $time;
      end
      current[p] = live[p];
    end
  end

  // LAST OPERATION OF EACH PORT
  time               op_time [2] = '{-1, -1};
  logic [ADDR_W-1:0] op_addr [2];
  logic              op_write[2];
  logic              op_read [2];

  // ONE EDGE OF ONE PORT
  // The ports have no conflict handling: a write and an access of the same word by the other port in the
  // same cycle leave the word read, or the word written twice, unknown.
  task automatic port_edge(input int p);
    logic [IN_W-1:0] pins;
    logic men, wen, ren;
    logic [ADDR_W-1:0] addr;
    logic [BITS-1:0] din;
    int other;

    other = 1 - p;
    pins = (changed[p] == $time) ? earlier[p] : current[p];
    {men, wen, ren, addr, din} = pins;
    op_time[p] = $time;
    op_addr[p] = addr;
    op_write[p] = 1'b0;
    op_read[p] = 1'b0;

    if (men === 1'b0) begin
      return;
    end

    if (men !== 1'b1 || $isunknown(addr)) begin
      // unknown enable or address: any word may have been written
      if (wen !== 1'b0) for (int w = 0; w < WORDS; w++) mem[w] = 'x;
      if (ren !== 1'b0) dout[p] <= 'x;
      op_write[p] = (wen !== 1'b0);
      op_read[p]  = (ren !== 1'b0);
      op_addr[p]  = 'x;
      return;
    end

    if (wen !== 1'b0) begin
      mem[addr]   = (wen === 1'b1) ? din : (mem[addr] ^ (mem[addr] ^ din) & 'x);
      op_write[p] = 1'b1;
    end
    if (ren !== 1'b0) begin
      dout[p] <= (ren === 1'b1) ? mem[addr] : 'x;
      op_read[p] = 1'b1;
    end

    // the other port's access at the same edge
    if (op_time[other] == $time && (op_write[p] || op_write[other]) &&
        (op_addr[other] === addr || $isunknown(
            op_addr[other]
        ))) begin
      if (op_write[p] && op_write[other]) mem[addr] = 'x;
      if (op_read[p] && op_write[other]) dout[p] <= 'x;
      if (op_read[other] && op_write[p]) dout[other] <= 'x;
    end
  endtask

  always @(posedge A_CLK) port_edge(0);
  always @(posedge B_CLK) port_edge(1);

endmodule
