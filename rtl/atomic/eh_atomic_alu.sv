// Far-atomic operation on the addressed 32 or 64 bits of one line buffer beat, in two stages.
module eh_atomic_alu
  import eh_pkg::*;
(
    input  logic                    clk,
    input  atomic_op_e              op,
    input  logic                    wide,       // 64-bit operand
    input  logic       [       1:0] word,       // 32-bit word of the beat, bit 1 picks the 64-bit half
    input  logic       [DATA_W-1:0] beat,
    input  logic       [DATA_W-1:0] operand,    // AtomicData beat as received
    output logic       [      63:0] old_value,  // one cycle after the inputs
    output logic       [DATA_W-1:0] new_beat
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = 64 / CHUNK_W;

  // ---------------------------------------------------------------------------
  // OPERANDS
  // ---------------------------------------------------------------------------
  logic [HALF_W-1:0] half;
  logic [      31:0] low32;
  logic [      63:0] old;
  logic [      63:0] arg;
  logic [      63:0] swap;

  assign half  = word[1] ? beat[DATA_W-1:HALF_W] : beat[HALF_W-1:0];
  assign low32 = word[0] ? half[63:32] : half[31:0];
  assign old   = wide ? half : {32'b0, low32};
  assign arg   = wide ? operand[63:0] : {32'b0, operand[31:0]};
  assign swap  = wide ? operand[127:64] : {32'b0, operand[95:64]};

  // ---------------------------------------------------------------------------
  // COMPARE AND ADD
  // ---------------------------------------------------------------------------
  // Signed order is taken as unsigned order with the sign bit inverted, so one comparator
  // serves both. A 32-bit value is sign-extended first.
  logic                              is_signed;
  logic [      63:0]                 arg_key;
  logic [      63:0]                 old_key;
  logic [CHUNKS-1:0][1:0][CHUNK_W:0] sum_chunk;  // by carry in, carry out on top
  logic [CHUNKS-1:0]                 less_chunk;
  logic [CHUNKS-1:0]                 greater_chunk;

  assign is_signed = (op == ATOM_SMIN) || (op == ATOM_SMAX);

  always_comb begin
    arg_key = arg;
    old_key = old;
    if (is_signed && !wide) begin
      arg_key[63:32] = {32{arg[31]}};
      old_key[63:32] = {32{old[31]}};
    end
    if (is_signed) begin
      arg_key[63] = !arg_key[63];
      old_key[63] = !old_key[63];
    end
  end

  // The add and the compare work on 16-bit chunks, each chunk summed for either carry in, and the chunks
  // are joined in the second stage. A carry chain of 32 bits or more behind the operand select did not
  // fit in the cycle.
  for (genvar k = 0; k < CHUNKS; k++) begin : g_chunk
    logic [CHUNK_W-1:0] old_part;
    logic [CHUNK_W-1:0] arg_part;
    logic [CHUNK_W-1:0] old_key_part;
    logic [CHUNK_W-1:0] arg_key_part;

    assign old_part     = old[k*CHUNK_W+:CHUNK_W];
    assign arg_part     = arg[k*CHUNK_W+:CHUNK_W];
    assign old_key_part = old_key[k*CHUNK_W+:CHUNK_W];
    assign arg_key_part = arg_key[k*CHUNK_W+:CHUNK_W];

    assign sum_chunk[k][0]  = {1'b0, old_part} + {1'b0, arg_part};
    assign sum_chunk[k][1]  = {1'b0, old_part} + {1'b0, arg_part} + (CHUNK_W + 1)'(1);
    assign less_chunk[k]    = arg_key_part < old_key_part;
    assign greater_chunk[k] = old_key_part < arg_key_part;
  end

  // ---------------------------------------------------------------------------
  // STAGE REGISTER
  // ---------------------------------------------------------------------------
  // The add and the compare fill the first cycle at the slow corner, so the choice of the result and
  // its merge into the beat go into the second.
  atomic_op_e                              op_q;
  logic                                    wide_q;
  logic       [       1:0]                 word_q;
  logic       [DATA_W-1:0]                 beat_q;
  logic       [      63:0]                 old_q;
  logic       [      63:0]                 arg_q;
  logic       [      63:0]                 swap_q;
  logic       [CHUNKS-1:0][1:0][CHUNK_W:0] sum_chunk_q;
  logic       [CHUNKS-1:0]                 less_chunk_q;
  logic       [CHUNKS-1:0]                 greater_chunk_q;
  logic                                    equal_q;

  always_ff @(posedge clk) begin
    op_q            <= op;
    wide_q          <= wide;
    word_q          <= word;
    beat_q          <= beat;
    old_q           <= old;
    arg_q           <= arg;
    swap_q          <= swap;
    sum_chunk_q     <= sum_chunk;
    less_chunk_q    <= less_chunk;
    greater_chunk_q <= greater_chunk;
    equal_q         <= old == arg;
  end

  // ---------------------------------------------------------------------------
  // CHUNKS JOINED
  // ---------------------------------------------------------------------------
  logic [63:0] sum;
  logic        less;
  logic        greater;

  always_comb begin
    logic carry;
    carry   = 1'b0;
    less    = 1'b0;
    greater = 1'b0;
    for (int k = 0; k < CHUNKS; k++) begin
      sum[k*CHUNK_W+:CHUNK_W] = sum_chunk_q[k][carry][CHUNK_W-1:0];
      carry   = sum_chunk_q[k][carry][CHUNK_W];
      less    = less_chunk_q[k] || (!greater_chunk_q[k] && less);
      greater = greater_chunk_q[k] || (!less_chunk_q[k] && greater);
    end
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  logic [63:0] result;

  always_comb begin
    case (op_q)
      ATOM_ADD:             result = wide_q ? sum : {32'b0, sum[31:0]};
      ATOM_SWAP:            result = arg_q;
      ATOM_CAS:             result = equal_q ? swap_q : old_q;
      ATOM_SMIN, ATOM_UMIN: result = less ? arg_q : old_q;
      ATOM_SMAX, ATOM_UMAX: result = greater ? arg_q : old_q;
      default:              result = old_q;
    endcase
  end

  always_comb begin
    new_beat = beat_q;
    if (wide_q) begin
      new_beat[word_q[1]*HALF_W+:HALF_W] = result;
    end else begin
      new_beat[word_q*32+:32] = result[31:0];
    end
  end

  assign old_value = old_q;

endmodule
