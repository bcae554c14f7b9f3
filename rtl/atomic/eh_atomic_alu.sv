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
  logic        is_signed;
  logic [63:0] arg_key;
  logic [63:0] old_key;
  logic        less;
  logic        greater;
  logic [63:0] sum;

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

  assign less    = arg_key < old_key;
  assign greater = old_key < arg_key;
  assign sum     = old + arg;

  // ---------------------------------------------------------------------------
  // STAGE REGISTER
  // ---------------------------------------------------------------------------
  // The add and the compare fill the first cycle at the slow corner, so the choice of the result and
  // its merge into the beat go into the second.
  atomic_op_e              op_q;
  logic                    wide_q;
  logic       [       1:0] word_q;
  logic       [DATA_W-1:0] beat_q;
  logic       [      63:0] old_q;
  logic       [      63:0] arg_q;
  logic       [      63:0] swap_q;
  logic       [      63:0] sum_q;
  logic                    less_q;
  logic                    greater_q;
  logic                    equal_q;

  always_ff @(posedge clk) begin
    op_q      <= op;
    wide_q    <= wide;
    word_q    <= word;
    beat_q    <= beat;
    old_q     <= old;
    arg_q     <= arg;
    swap_q    <= swap;
    sum_q     <= sum;
    less_q    <= less;
    greater_q <= greater;
    equal_q   <= old == arg;
  end

  // ---------------------------------------------------------------------------
  // RESULT
  // ---------------------------------------------------------------------------
  logic [63:0] result;

  always_comb begin
    case (op_q)
      ATOM_ADD:             result = wide_q ? sum_q : {32'b0, sum_q[31:0]};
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
