// =============================================================================
// tdv_solver_pkg.sv : solver number formats, operations and states
// =============================================================================
package tdv_solver_pkg;

  import tdv_adapt_pkg::*;

  // ---------------------------------------------------------------------------
  // Number formats
  // ---------------------------------------------------------------------------
  localparam int MANT_W = 40;  // L entries and vector mantissas, 38 fraction bits
  localparam int MANT_FRAC = 38;
  localparam int ACC_W = 64;  // accumulator, 56 fraction bits
  localparam int ACC_FRAC = 56;
  localparam int PROD_FRAC = 2 * MANT_FRAC;
  localparam int EXP_W = 12;  // vector and pivot exponents, signed
  localparam int RMANT_W = 41;  // reciprocal square root, 38 fraction bits
  localparam int NORM_W = 40;  // unsigned normalized pivot, 40 fraction bits
  localparam int SCALE_W = 7;  // diagonal scaling exponent e_j, signed
  localparam int SHIFT_W = 7;  // alignment shift, saturating
  localparam int MULT_IN_W = 42;  // operand width of the partial-product multiplier
  localparam int MULT_OUT_W = 2 * MULT_IN_W;
  localparam int TERM_CYCLES = 4;  // cycles per complex product term
  localparam int TERM_GAP_W = $clog2(TERM_CYCLES);
  localparam int DIAG_W = GRAM_W;
  localparam int SUM_W = GRAM_W + UNKNOWN_IDX_W;  // sum of up to 32 diagonals
  localparam int LE_W = 2 * LAMBDA_W;  // lambda * epsilon, 32 fraction bits
  localparam int RECIP_W = 46;  // 1/n, 45 fraction bits
  localparam int RECIP_FRAC = 45;
  localparam int LER_W = LE_W + RECIP_W;  // lambda * epsilon / n
  localparam int FLOOR_W = LER_W + SUM_W;  // lambda * epsilon * mean(D), 77 fraction bits
  localparam int FLOOR_FRAC = 2 * LAMBDA_W + RECIP_FRAC;
  localparam int BOOST_W = LAMBDA_W + 1;  // 1 + lambda, 16 fraction bits
  localparam int XDIAG_W = DIAG_W + BOOST_W;  // (1 + lambda) m_jj, 16 fraction bits
  localparam int NUM_ENTRIES = MAX_UNKNOWNS * (MAX_UNKNOWNS + 1) / 2;
  localparam int RAM_DEPTH = 1024;
  localparam int RAM_ADDR_W = 10;
  localparam int RAM_W = 64;
  localparam int RHS_BASE = NUM_ENTRIES;  // cross vector follows the upper triangle
  localparam int LOWER_ENTRIES = MAX_UNKNOWNS * (MAX_UNKNOWNS - 1) / 2;
  localparam int DIAG_BASE = LOWER_ENTRIES;  // regularized diagonal after the factor
  localparam int RECIP_BASE = DIAG_BASE + MAX_UNKNOWNS;  // pivot reciprocals

  localparam int LEAD_W = FLOOR_W;  // widest leading-one operand
  localparam int LEAD_POS_W = $clog2(LEAD_W);

  localparam logic signed [EXP_W-1:0] EXP_MIN = -(2 ** (EXP_W - 1));

  typedef logic signed [MANT_W-1:0] mant_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [EXP_W-1:0] exp_t;

  typedef struct packed {
    mant_t q;
    mant_t i;
  } cmant_t;

  typedef struct packed {
    acc_t q;
    acc_t i;
  } cacc_t;

  // Vector element: (i + j q) x 2^(exp - 38), the larger part in [1, 2)
  typedef struct packed {
    exp_t   exp;
    cmant_t mant;
  } cfloat_t;

  // One bit per unknown, for array reads without a wide index mux
  typedef logic [MAX_UNKNOWNS-1:0] select_t;

  // Reciprocal square root: mant x 2^(exp - 38), mant in [1, 2]
  typedef struct packed {
    exp_t                       exp;
    logic signed [RMANT_W-1:0] mant;
  } rfloat_t;

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    OP_RHS    = 3'd0,  // cross vector into floating point
    OP_DIAG   = 3'd1,  // pivot of column j
    OP_COLUMN = 3'd2,  // L(i, j) below the pivot
    OP_FWD    = 3'd3,  // forward substitution row i
    OP_BACK   = 3'd4   // back substitution row i
  } solver_op_e;

  // One product term as issued, followed down to the gather stage
  typedef struct packed {
    logic                     valid;
    solver_op_e               op;
    logic [UNKNOWN_IDX_W-1:0] row;
    logic [UNKNOWN_IDX_W-1:0] term;
    logic                     first;
    logic                     last;
    logic                     zero;
  } issue_t;

  // One product term of a dot product and its result routing
  typedef struct packed {
    solver_op_e                 op;
    logic [UNKNOWN_IDX_W-1:0]   row;
    logic                       conj_a;
    logic                       conj_b;
    logic                       zero;
    logic [SHIFT_W-1:0]         shift;
    logic                       first;
    logic                       last;
    exp_t                       exp;  // accumulator exponent
    rfloat_t                    scale;
  } term_tag_t;

  // A finished dot product
  typedef struct packed {
    solver_op_e               op;
    logic [UNKNOWN_IDX_W-1:0] row;
    exp_t                     exp;
    rfloat_t                  scale;
  } result_tag_t;

  // Where a scaled result goes
  typedef struct packed {
    solver_op_e               op;
    logic [UNKNOWN_IDX_W-1:0] row;
  } dest_t;

  // ---------------------------------------------------------------------------
  // Control states
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ST_IDLE       = 4'd0,
    ST_PREP       = 4'd1,
    ST_RHS        = 4'd2,
    ST_DIAG       = 4'd3,
    ST_PIVOT      = 4'd4,
    ST_COLUMN     = 4'd5,
    ST_DRAIN      = 4'd6,
    ST_FWD_START  = 4'd7,
    ST_FWD        = 4'd8,
    ST_FWD_WAIT   = 4'd9,
    ST_BACK_START = 4'd10,
    ST_BACK       = 4'd11,
    ST_BACK_WAIT  = 4'd12,
    ST_CHECK      = 4'd13,
    ST_COMMIT     = 4'd14,
    ST_DONE       = 4'd15
  } solver_state_e;

  typedef enum logic [2:0] {
    RS_IDLE  = 3'd0,
    RS_COUNT = 3'd1,
    RS_NORM  = 3'd2,
    RS_STEP  = 3'd3,
    RS_DONE  = 3'd4
  } rsqrt_state_e;

  typedef enum logic [2:0] {
    PR_IDLE   = 3'd0,
    PR_SUM    = 3'd1,
    PR_RATIO  = 3'd2,
    PR_FLOOR  = 3'd3,
    PR_DIAG   = 3'd4,
    PR_DONE   = 3'd5
  } prep_state_e;

  // ---------------------------------------------------------------------------
  // Constant tables
  // ---------------------------------------------------------------------------
  function automatic select_t one_hot(input logic [UNKNOWN_IDX_W-1:0] index);
    return select_t'(1) << index;
  endfunction

  // Row start of the packed strict lower triangle, i (i - 1) / 2
  function automatic logic [RAM_ADDR_W-1:0] lower_base(input logic [UNKNOWN_IDX_W-1:0] row);
    logic [RAM_ADDR_W-1:0] base;
    base = '0;
    for (int index = 1; index < MAX_UNKNOWNS; index++) begin
      if (int'(row) == index) base = RAM_ADDR_W'(unsigned'(index * (index - 1) / 2));
    end
    return base;
  endfunction

  // Column start of the packed upper triangle, c (c + 1) / 2
  function automatic logic [RAM_ADDR_W-1:0] upper_base(input logic [UNKNOWN_IDX_W-1:0] col);
    logic [RAM_ADDR_W-1:0] base;
    base = '0;
    for (int index = 1; index < MAX_UNKNOWNS; index++) begin
      if (int'(col) == index) base = RAM_ADDR_W'(unsigned'(index * (index + 1) / 2));
    end
    return base;
  endfunction

  // round(2^45 / n) for n = 1 to 32
  function automatic logic [RECIP_W-1:0] recip_table(input logic [UNKNOWN_CNT_W-1:0] size);
    logic [RECIP_W-1:0] value;
    value = '0;
    for (int count = 1; count <= MAX_UNKNOWNS; count++) begin
      if (int'(size) == count) begin
        value = RECIP_W'(((64'd1 << (RECIP_FRAC + 1)) / 64'(unsigned'(count)) + 64'd1) >> 1);
      end
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Leading one
  // ---------------------------------------------------------------------------
  // Highest set bit, zero for zero. The OR of the higher bits is a prefix of
  // log2 steps and each position bit a reduction, so the depth stays
  // logarithmic in the width, where a priority chain missed the clock.
  function automatic logic [LEAD_POS_W-1:0] leading_one(input logic [LEAD_W-1:0] value);
    logic [    LEAD_W-1:0] above;
    logic [    LEAD_W-1:0] highest;
    logic [    LEAD_W-1:0] mask;
    logic [LEAD_POS_W-1:0] pos;
    above = value >> 1;
    for (int span = 1; span < LEAD_W; span = span * 2) begin
      above = above | (above >> span);
    end
    highest = value & ~above;
    for (int pos_bit = 0; pos_bit < LEAD_POS_W; pos_bit++) begin
      for (int bit_index = 0; bit_index < LEAD_W; bit_index++) begin
        mask[bit_index] = bit_index[pos_bit];
      end
      pos[pos_bit] = |(highest & mask);
    end
    return pos;
  endfunction

endpackage
