// =============================================================================
// tdv_pkg.sv : shared types, formats and constants
// =============================================================================
package tdv_pkg;

  // ---------------------------------------------------------------------------
  // Sample formats
  // ---------------------------------------------------------------------------
  localparam int SAMPLE_W = 16;  // I or Q, 15 fraction bits
  localparam int CSAMPLE_W = 32;  // Q in 31:16, I in 15:0
  localparam int SAMPLE_FRAC = 15;
  localparam int KERNEL_W = 16;  // kernel I or Q, 14 fraction bits
  localparam int KERNEL_FRAC = 14;
  localparam int COEF_W = 18;  // DPD coefficient I or Q, 16 fraction bits
  localparam int COEF_FRAC = 16;
  localparam int DPD_INT_W = 18;  // v and w, 15 fraction bits
  localparam int MAG_W = 18;  // |v|, 15 fraction bits
  localparam int KNOT_SCALE_W = 20;  // knot scale, 12 fraction bits
  localparam int KNOT_SCALE_FRAC = 12;
  localparam int HB_COEF_W = 18;  // half-band coefficient, 17 fraction bits
  localparam int HB_COEF_FRAC = 17;
  localparam int LIM_GAIN_W = 16;  // limiter gain 0 to 2^15

  // ---------------------------------------------------------------------------
  // Control field widths
  // ---------------------------------------------------------------------------
  localparam int CLIP_W = 16;
  localparam int STEP_GAIN_W = 16;
  localparam int RESERVE_W = 5;  // sixteenths of the symbol period
  localparam int PEAK_POWER_W = 32;
  localparam int SWITCH_TIMEOUT_W = 32;
  localparam int COEF_DATA_W = 32;
  localparam int DPD_MODE_W = 2;
  localparam int BUF_STATE_W = 3;
  localparam int GUARD_NUM_W = 7;

  typedef logic signed [SAMPLE_W-1:0] sample_t;

  typedef struct packed {
    sample_t q;
    sample_t i;
  } csample_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] q;
    logic signed [COEF_W-1:0] i;
  } ccoef_t;

  typedef struct packed {
    logic signed [DPD_INT_W-1:0] q;
    logic signed [DPD_INT_W-1:0] i;
  } cint_t;

  // ---------------------------------------------------------------------------
  // Symbol store geometry
  // ---------------------------------------------------------------------------
  localparam int NUM_BUFFERS = 3;
  localparam int BUF_IDX_W = 2;
  localparam int SAMPLES_PER_WORD = 8;
  localparam int WORD_W = SAMPLES_PER_WORD * CSAMPLE_W;  // 256
  localparam int BUF_WORDS = 4096;
  localparam int WORD_ADDR_W = 12;
  localparam int PAIR_ADDR_W = 11;
  localparam int ROW_BANKS = 4;
  localparam int MACROS_PER_ROW = 4;
  localparam int MACRO_DEPTH = 1024;
  localparam int MACRO_W = 64;
  localparam int ROW_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int STORE_RD_LATENCY = 5;  // request, macro read, output, return and read-data registers
  localparam int MAX_FFT = 32768;
  localparam int SAMPLE_IDX_W = 15;

  typedef csample_t [SAMPLES_PER_WORD-1:0] sample_word_t;

  // ---------------------------------------------------------------------------
  // Size and guard codes
  // ---------------------------------------------------------------------------
  localparam int SIZE_CODE_W = 3;
  localparam int GUARD_CODE_W = 3;
  localparam int SYM_TYPE_W = 2;

  typedef enum logic [SIZE_CODE_W-1:0] {
    FFT_1K  = 3'd0,
    FFT_2K  = 3'd1,
    FFT_4K  = 3'd2,
    FFT_8K  = 3'd3,
    FFT_16K = 3'd4,
    FFT_32K = 3'd5
  } fft_size_e;

  typedef enum logic [GUARD_CODE_W-1:0] {
    GUARD_1_128   = 3'd0,
    GUARD_1_32    = 3'd1,
    GUARD_1_16    = 3'd2,
    GUARD_19_256  = 3'd3,
    GUARD_1_8     = 3'd4,
    GUARD_19_128  = 3'd5,
    GUARD_1_4     = 3'd6,
    GUARD_INVALID = 3'd7
  } guard_e;

  // FFT size in samples, 1024 << code
  function automatic logic [SAMPLE_IDX_W:0] fft_points(input logic [SIZE_CODE_W-1:0] code);
    return (SAMPLE_IDX_W + 1)'(unsigned'(1024)) << code;
  endfunction

  // Guard length in samples: N * numerator / 256
  function automatic logic [SAMPLE_IDX_W-1:0] guard_points(input logic [SIZE_CODE_W-1:0] size,
                                                           input logic [GUARD_CODE_W-1:0] guard);
    logic [GUARD_NUM_W-1:0] num;
    case (guard_e'(guard))
      GUARD_1_128:  num = GUARD_NUM_W'(2);
      GUARD_1_32:   num = GUARD_NUM_W'(8);
      GUARD_1_16:   num = GUARD_NUM_W'(16);
      GUARD_19_256: num = GUARD_NUM_W'(19);
      GUARD_1_8:    num = GUARD_NUM_W'(32);
      GUARD_19_128: num = GUARD_NUM_W'(38);
      GUARD_1_4:    num = GUARD_NUM_W'(64);
      default:      num = '0;
    endcase
    return SAMPLE_IDX_W'((32'(num) << (32'(size) + 10)) >> 8);
  endfunction

  function automatic logic code_valid(input logic [SIZE_CODE_W-1:0] size,
                                      input logic [GUARD_CODE_W-1:0] guard);
    return (size <= FFT_32K) && (guard != GUARD_INVALID);
  endfunction

  // ---------------------------------------------------------------------------
  // Input sideband
  // ---------------------------------------------------------------------------
  localparam int IN_TUSER_W = 9;
  localparam int DAC_TUSER_W = 1;

  typedef struct packed {
    logic                    tr_en;
    logic [SYM_TYPE_W-1:0]   sym_type;
    logic [GUARD_CODE_W-1:0] guard;
    logic [SIZE_CODE_W-1:0]  size;
  } in_tuser_t;

  // ---------------------------------------------------------------------------
  // Kernel store and slots
  // ---------------------------------------------------------------------------
  localparam int NUM_SLOTS = 24;  // symbol type * 6 + size code
  localparam int SLOT_IDX_W = 5;
  localparam int KERNEL_ADDR_W = 16;  // 64K kernel samples
  localparam int KERNEL_BASE_W = 6;  // base in units of 1024 samples
  localparam int MAX_PASSES = 32;
  localparam int PASS_W = 6;
  localparam int TR_EXIT_W = 2;

  // TR exit reasons, as reported in TR_STAT0
  localparam logic [TR_EXIT_W-1:0] TR_EXIT_COUNT = TR_EXIT_W'(0);
  localparam logic [TR_EXIT_W-1:0] TR_EXIT_CLEAR = TR_EXIT_W'(1);
  localparam logic [TR_EXIT_W-1:0] TR_EXIT_DEADLINE = TR_EXIT_W'(2);
  localparam logic [TR_EXIT_W-1:0] TR_EXIT_SKIPPED = TR_EXIT_W'(3);
  localparam int TR_STEP_W = 18;  // TR step c, I or Q, 15 fraction bits

  function automatic logic [SLOT_IDX_W-1:0] slot_index(input logic [SYM_TYPE_W-1:0] sym_type,
                                                       input logic [SIZE_CODE_W-1:0] size);
    return SLOT_IDX_W'(sym_type) * SLOT_IDX_W'(unsigned'(6)) + SLOT_IDX_W'(size);
  endfunction

  // ---------------------------------------------------------------------------
  // Buffer states and descriptor
  // ---------------------------------------------------------------------------
  localparam int TIME_W = 32;

  typedef enum logic [BUF_STATE_W-1:0] {
    BUF_FREE     = 3'd0,
    BUF_FILL     = 3'd1,
    BUF_WAIT_TR  = 3'd2,
    BUF_TR       = 3'd3,
    BUF_WAIT_OUT = 3'd4,
    BUF_DRAIN    = 3'd5
  } buf_state_e;

  typedef struct packed {
    logic [SIZE_CODE_W-1:0]   size;
    logic [GUARD_CODE_W-1:0]  guard;
    logic [SYM_TYPE_W-1:0]    sym_type;
    logic                     tr_en;         // sideband and register enable
    logic                     kernel_valid;  // slot valid at the first beat
    logic [SLOT_IDX_W-1:0]    slot;
    logic [KERNEL_BASE_W-1:0] kernel_base;
    logic [PASS_W-1:0]        passes;
    logic [CLIP_W-1:0]        clip;
    logic [STEP_GAIN_W-1:0]   step_gain;
    logic [RESERVE_W-1:0]     reserve;
    logic                     early_last;
    logic                     late_last;
    logic [PEAK_POWER_W-1:0]  peak_power;    // I^2 + Q^2 of the first peak
    logic [SAMPLE_IDX_W-1:0]  peak_index;
    logic [TIME_W-1:0]        fill_done;     // timestamp on leaving FILL
  } sym_desc_t;

  // ---------------------------------------------------------------------------
  // Register-set configuration seen by the units
  // ---------------------------------------------------------------------------
  typedef enum logic [DPD_MODE_W-1:0] {
    DPD_BYPASS   = 2'd0,
    DPD_FROZEN   = 2'd1,
    DPD_ADAPTIVE = 2'd2
  } dpd_mode_e;

  typedef struct packed {
    logic                    sb_override;
    logic [SIZE_CODE_W-1:0]  size;
    logic [GUARD_CODE_W-1:0] guard;
    logic                    tr_en;
    logic [PASS_W-1:0]       passes;
    logic [CLIP_W-1:0]       clip;
    logic [STEP_GAIN_W-1:0]  step_gain;
    logic [RESERVE_W-1:0]    reserve;
  } intake_cfg_t;

  // ---------------------------------------------------------------------------
  // DPD coefficient bank
  // ---------------------------------------------------------------------------
  localparam int FIR_TAPS = 8;
  localparam int NUM_KNOTS = 32;
  localparam int BANK_WORDS = 97;  // 16 h_in, 64 knots, 16 h_out, scale
  localparam int BANK_INDEX_W = 7;
  localparam int BANK_HIN_BASE = 0;
  localparam int BANK_KNOT_BASE = 16;
  localparam int BANK_HOUT_BASE = 80;
  localparam int BANK_SCALE_IDX = 96;
  localparam int COEF_ONE = 1 << COEF_FRAC;
  localparam int KNOT_SCALE_RESET = 31 << KNOT_SCALE_FRAC;
  localparam int DPD_NUM_BANKS = 2;
  localparam int DPD_LATENCY = 35;  // input FIR 3, gain 28, output FIR 3, output register

  // ---------------------------------------------------------------------------
  // Final limiter
  // ---------------------------------------------------------------------------
  localparam int LIM_CLIP_W = 16;
  localparam logic [LIM_CLIP_W-1:0] LIM_CLIP_RESET = LIM_CLIP_W'('h7FFF);

  typedef struct packed {
    ccoef_t [FIR_TAPS-1:0]   h_in;
    ccoef_t [NUM_KNOTS-1:0]  knot;
    ccoef_t [FIR_TAPS-1:0]   h_out;
    logic [KNOT_SCALE_W-1:0] knot_scale;
  } dpd_bank_t;

  // ---------------------------------------------------------------------------
  // Status bits
  // ---------------------------------------------------------------------------
  localparam int STATUS_W = 32;

  typedef enum int {
    ST_IN_EARLY_LAST  = 0,
    ST_IN_LATE_LAST   = 1,
    ST_IN_BAD_CODE    = 2,
    ST_UNDERFLOW      = 3,
    ST_SIZE_CHANGE    = 4,
    ST_SWITCH_DONE    = 5,
    ST_SWITCH_TIMEOUT = 6,
    ST_KERNEL_INVALID = 7,
    ST_TR_DEADLINE    = 8,
    ST_KERNEL_REFUSED = 9,
    ST_CAPTURE_DONE   = 16,
    ST_CAPTURE_REJECT = 17,
    ST_KNOT_REJECT    = 18,
    ST_SOLVER_REJECT  = 19,
    ST_ROUND_DONE     = 20,
    ST_ROLLBACK       = 21,
    ST_ADAPT_DONE     = 22,
    ST_CHECK_FAILED   = 23,
    ST_ADAPT_TIMEOUT  = 24
  } status_bit_e;

endpackage
