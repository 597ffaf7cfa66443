// =============================================================================
// tdv_align_pkg.sv : observation alignment widths, states and helpers
// =============================================================================
package tdv_align_pkg;

  import tdv_pkg::*;
  import tdv_adapt_pkg::*;

  // ---------------------------------------------------------------------------
  // Capture memories
  // ---------------------------------------------------------------------------
  localparam int MEM_W = 64;
  localparam int HOST_W = MEM_W / 2;  // host read word, one sample
  localparam int BANK_DEPTH = 2048;
  localparam int BANK_ROW_W = 11;
  localparam int XU_BANKS = 8;
  localparam int XU_ADDR_W = 14;
  localparam int Y_BANKS = 5;
  localparam int Y_LAST_DEPTH = 1024;  // words 8192 to 8227 of y
  localparam int Y_ADDR_W = 14;  // y word address, two samples a word
  localparam int MEM_LATENCY = 3;  // request register, macro, wrapper register
  localparam int WIN_W = 18;  // signed window cycle, up to 65535 + 16384 + 67

  typedef struct packed {
    csample_t u;
    csample_t x;
  } xu_word_t;

  // ---------------------------------------------------------------------------
  // Correlator
  // ---------------------------------------------------------------------------
  localparam int LANES = 8;
  localparam int CORR_PASSES = 9;
  localparam int PASS_IDX_W = 4;
  localparam int FIRST_LAG = -4;
  localparam int LAG_TAG_W = 8;  // signed lag, -4 to 67
  localparam int CORR_PROD_W = 2 * SAMPLE_W;  // 32
  localparam int CORR_SUM_W = CORR_PROD_W + 1;
  localparam int CORR_ACC_W = 47;  // 16384 sums of 2^31
  localparam int RT_SHIFT = 16;
  localparam int RT_W = CORR_ACC_W - RT_SHIFT;  // 31, signed
  localparam int RT_MAG_W = RT_W;  // |Rt| up to 2^30
  localparam int HALF_W = 16;
  localparam int MAG2_W = 2 * RT_MAG_W;  // 62
  localparam int ROOT_W = RT_MAG_W;  // 31

  // ---------------------------------------------------------------------------
  // Fit, reciprocal and Farrow coefficients
  // ---------------------------------------------------------------------------
  localparam int MANT_W = 18;  // unsigned mantissa, 17 fraction bits, [1, 2)
  localparam int MANT_FRAC = 17;
  localparam int RECIP_LATENCY = 8;
  localparam int FIT_DIFF_W = ROOT_W + 2;  // c - a
  localparam int FIT_DEN_W = ROOT_W + 4;  // 2 (2b - a - c)
  localparam int MU_W = 16;
  localparam int FARROW_TAPS = 4;
  localparam int H_W = 18;  // Farrow coefficient, signed, 16 fraction bits
  localparam int H_FRAC = 16;
  localparam int POLY_W = 19;  // polynomial factors, signed, 16 fraction bits
  localparam int SIXTH_FRAC = 18;
  localparam int SIXTH = 43691;  // 2^18 / 6, rounded
  localparam int SHIFT_OFFSET_W = 8;  // signed, m from -1 to 63

  // ---------------------------------------------------------------------------
  // Delay refinement
  // ---------------------------------------------------------------------------
  // Three trials half a sample apart around delta_f, three trials 1/16
  // sample apart around delta_1, then the final delay. A trial offset is a
  // multiple of 2^TRIAL_SHIFT or 2^FINE_TRIAL_SHIFT in mu units.
  localparam int TRIALS = 3;
  localparam int TRIAL_IDX_W = 2;
  localparam int TRIAL_SHIFT = MU_W - 1;
  localparam int FINE_TRIAL_SHIFT = MU_W - 4;
  localparam int FINE_RATIO_SHIFT = 3;  // w = v / 8 for the same three errors
  localparam int FINE_LIMIT = 1 << (FRAC_W - FINE_RATIO_SHIFT);  // 1/8
  localparam int ERR_PAD_W = MAG2_W - EP_W;  // E placed at the top of a square

  // ---------------------------------------------------------------------------
  // Shared products of the fit and the gain solution
  // ---------------------------------------------------------------------------
  localparam int SHARED_W = 19;
  localparam int SHARED_PROD_W = 2 * SHARED_W;

  typedef struct packed {
    logic signed [SHARED_W-1:0] a1;
    logic signed [SHARED_W-1:0] b1;
    logic signed [SHARED_W-1:0] a0;
    logic signed [SHARED_W-1:0] b0;
  } mul_ops_t;

  typedef struct packed {
    logic signed [SHARED_PROD_W-1:0] p1;
    logic signed [SHARED_PROD_W-1:0] p0;
  } mul_products_t;

  // ---------------------------------------------------------------------------
  // Streaming passes and gain
  // ---------------------------------------------------------------------------
  localparam int YR_W = 18;  // resampled y, signed, 15 fraction bits
  localparam int FARROW_PROD_W = SAMPLE_W + H_W;  // 34
  localparam int FARROW_SUM_W = FARROW_PROD_W + 2;
  localparam int NUM_ACC_W = 50;
  localparam int INV_W = 18;  // 1/G mantissa, signed
  localparam int ZSHIFT_W = 6;  // z = (yr x 1/G mantissa) >> shift, 1 to 63
  localparam int DIFF_W = 17;
  localparam int SQUARE_W = 2 * DIFF_W;
  localparam int REPLAY_DEPTH = 16;
  localparam int LZ_W = 7;

  // Stream stages, counted in registers after the memory data: window, Farrow
  // products, pair sums, total, yr, products, sums, z shift, z, difference,
  // squares and error term
  localparam int STAGE_YR = 4;
  localparam int STAGE_SUMS = 6;
  localparam int STAGE_Z = 8;
  localparam int STAGE_TERM = 11;
  localparam int STREAM_STAGES = STAGE_TERM + 1;

  typedef enum logic [1:0] {
    MODE_GAIN   = 2'd0,
    MODE_ALIGN  = 2'd1,
    MODE_REPLAY = 2'd2
  } stream_mode_e;

  typedef enum logic [2:0] {
    ALIGN_IDLE       = 3'd0,
    ALIGN_CAPTURE    = 3'd1,
    ALIGN_CORRELATE  = 3'd2,
    ALIGN_FIT        = 3'd3,
    ALIGN_GAIN_PASS  = 3'd4,
    ALIGN_GAIN_SOLVE = 3'd5,
    ALIGN_ERROR_PASS = 3'd6,
    ALIGN_REPLAY     = 3'd7
  } align_state_e;

  // Delay from the correlation, first or second vertex of the trial errors,
  // or coefficients only for a new trial offset
  typedef enum logic [1:0] {
    FIT_MODE_CORR   = 2'd0,
    FIT_MODE_VERTEX = 2'd1,
    FIT_MODE_COEF   = 2'd2,
    FIT_MODE_REFINE = 2'd3
  } fit_mode_e;

  typedef logic signed [H_W-1:0] farrow_coef_t[FARROW_TAPS];

  // Leading zeros of a left-aligned 64-bit value, 64 for zero
  function automatic logic [LZ_W-1:0] leading_zeros(input logic [63:0] value);
    logic [LZ_W-1:0] count;
    logic            found;
    count = LZ_W'(64);
    found = 1'b0;
    for (int bit_index = 63; bit_index >= 0; bit_index--) begin
      if (!found && value[bit_index]) begin
        count = LZ_W'(unsigned'(63 - bit_index));
        found = 1'b1;
      end
    end
    return count;
  endfunction

endpackage
