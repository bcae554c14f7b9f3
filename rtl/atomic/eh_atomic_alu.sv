// Far-atomic operation on the addressed 32 or 64 bits of one line buffer beat, in three stages.
module eh_atomic_alu
  import eh_pkg::*;
(
    input  logic                    clk,
    input  atomic_op_e              op,
    input  logic                    wide,       // 64-bit operand
    input  logic       [       1:0] word,       // 32-bit word of the beat, bit 1 picks the 64-bit half
    input  logic       [DATA_W-1:0] beat,
    input  logic       [DATA_W-1:0] operand,    // AtomicData beat as received
    output logic       [      63:0] old_value,  // two cycles after the inputs
    output logic       [DATA_W-1:0] new_beat
);

  localparam int unsigned HALF_W = DATA_W / 2;
  localparam int unsigned BLOCK_W = 8;
  localparam int unsigned BLOCKS = 64 / BLOCK_W;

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

  // OPERAND REGISTER
  // The word selects fan out to every bit and arrive late, so the chosen values are registered before
  // the add and the compare.
  atomic_op_e              op_in_q;
  logic                    wide_in_q;
  logic       [       1:0] word_in_q;
  logic       [DATA_W-1:0] beat_in_q;
  logic       [      63:0] old_in_q;
  logic       [      63:0] arg_in_q;
  logic       [      63:0] swap_in_q;

  always_ff @(posedge clk) begin
    op_in_q   <= op;
    wide_in_q <= wide;
    word_in_q <= word;
    beat_in_q <= beat;
    old_in_q  <= old;
    arg_in_q  <= arg;
    swap_in_q <= swap;
  end

  // ---------------------------------------------------------------------------
  // COMPARE AND ADD
  // ---------------------------------------------------------------------------
  // Signed order is taken as unsigned order with the sign bit inverted, so one comparator
  // serves both. A 32-bit value is sign-extended first.
  logic        is_signed;
  logic [63:0] arg_key;
  logic [63:0] old_key;
  logic        less;
  logic        greater;

  assign is_signed = (op_in_q == ATOM_SMIN) || (op_in_q == ATOM_SMAX);

  always_comb begin
    arg_key = arg_in_q;
    old_key = old_in_q;
    if (is_signed && !wide_in_q) begin
      arg_key[63:32] = {32{arg_in_q[31]}};
      old_key[63:32] = {32{old_in_q[31]}};
    end
    if (is_signed) begin
      arg_key[63] = !arg_key[63];
      old_key[63] = !old_key[63];
    end
  end

  assign less    = arg_key < old_key;
  assign greater = old_key < arg_key;

  // Synthesis maps a wide add to a ripple carry, even when it is written as carry select, and that
  // misses the clock at the slow corner. The 8-bit blocks are therefore summed for both carries in here,
  // and the block carries are chained in the next stage.
  logic [BLOCKS-1:0][BLOCK_W:0] block_sum0;
  logic [BLOCKS-1:0][BLOCK_W:0] block_sum1;

  always_comb begin
    for (int k = 0; k < BLOCKS; k++) begin
      block_sum0[k] = {1'b0, old_in_q[k*BLOCK_W+:BLOCK_W]} + {1'b0, arg_in_q[k*BLOCK_W+:BLOCK_W]};
      block_sum1[k] = {1'b0, old_in_q[k*BLOCK_W+:BLOCK_W]} + {1'b0, arg_in_q[k*BLOCK_W+:BLOCK_W]} +
                      (BLOCK_W + 1)'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // STAGE REGISTER
  // ---------------------------------------------------------------------------
  // The compare and the block sums fill this cycle at the slow corner, so the block carries, the choice
  // of the result and its merge into the beat go into the next.
  atomic_op_e                         op_q;
  logic                               wide_q;
  logic       [       1:0]            word_q;
  logic       [DATA_W-1:0]            beat_q;
  logic       [      63:0]            old_q;
  logic       [      63:0]            arg_q;
  logic       [      63:0]            swap_q;
  logic       [BLOCKS-1:0][BLOCK_W:0] block_sum0_q;
  logic       [BLOCKS-1:0][BLOCK_W:0] block_sum1_q;
  logic                               less_q;
  logic                               greater_q;
  logic                               equal_q;

  always_ff @(posedge clk) begin
    op_q         <= op_in_q;
    wide_q       <= wide_in_q;
    word_q       <= word_in_q;
    beat_q       <= beat_in_q;
    old_q        <= old_in_q;
    arg_q        <= arg_in_q;
    swap_q       <= swap_in_q;
    block_sum0_q <= block_sum0;
    block_sum1_q <= block_sum1;
    less_q       <= less;
    greater_q    <= greater;
    equal_q      <= old_in_q == arg_in_q;
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  // BLOCK CARRIES
  logic [63:0] sum;

  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int k = 0; k < BLOCKS; k++) begin
      sum[k*BLOCK_W+:BLOCK_W] = carry ? block_sum1_q[k][BLOCK_W-1:0] : block_sum0_q[k][BLOCK_W-1:0];
      carry = carry ? block_sum1_q[k][BLOCK_W] : block_sum0_q[k][BLOCK_W];
    end
  end

  logic [63:0] result;

  always_comb begin
    case (op_q)
      ATOM_ADD:             result = wide_q ? sum : {32'b0, sum[31:0]};
      ATOM_SWAP:            result = arg_q;
      ATOM_CAS:             result = equal_q ? swap_q : old_q;
      ATOM_SMIN, ATOM_UMIN: result = less_q ? arg_q : old_q;
      ATOM_SMAX, ATOM_UMAX: result = greater_q ? arg_q : old_q;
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
