// Synchronous FIFO in flops, with an optional head register in front of the storage.
module eh_fifo #(
    parameter int unsigned WIDTH    = 8,
    parameter int unsigned DEPTH    = 4,
    // head in a register, DEPTH entries behind it
    parameter bit          HEAD_REG = 1'b0,
    parameter int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] wdata,
    input  logic               pop,    // head taken or dropped
    output logic [  WIDTH-1:0] rdata,
    output logic               empty,
    output logic               full,   // storage full, the head register not counted
    output logic [COUNT_W-1:0] count   // entries in storage
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem         [DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             store_push;
  logic             store_pop;
  logic             store_empty;
  logic [WIDTH-1:0] store_head;

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // POINTERS AND COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (store_push) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (store_pop) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
      count <= count + COUNT_W'(store_push) - COUNT_W'(store_pop);
    end
  end

  // STORAGE
  // Every push writes the slot at the write pointer, also when its entry goes straight to the head
  // register. Only the pointers then wait for the pop, which arrives late in the cycle.
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr] <= wdata;
    end
  end

  // A depth that is not a power of two leaves pointer values without a slot. Those reads give slot 0,
  // so the read stays defined in the netlist.
  if ((1 << PTR_W) == DEPTH) begin : g_read_full
    assign store_head = mem[rd_ptr];
  end else begin : g_read_part
    always_comb begin
      store_head = mem[0];
      for (int i = 1; i < DEPTH; i++) begin
        if (rd_ptr == PTR_W'(i)) begin
          store_head = mem[i];
        end
      end
    end
  end

  assign store_empty = (count == '0);
  assign full        = (count == COUNT_W'(DEPTH));

  // HEAD
  if (HEAD_REG) begin : g_head_reg
    logic head_free;

    assign head_free  = empty || pop;
    assign store_push = push && !(head_free && store_empty);
    assign store_pop  = head_free && !store_empty;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        empty <= 1'b1;
      end else if (head_free) begin
        empty <= store_empty && !push;
      end
    end

    always_ff @(posedge clk) begin
      if (head_free) begin
        rdata <= store_empty ? wdata : store_head;
      end
    end
  end else begin : g_head_mux
    assign store_push = push;
    assign store_pop  = pop;
    assign rdata      = store_head;
    assign empty      = store_empty;
  end

endmodule
