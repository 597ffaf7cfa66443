// =============================================================================
// tdv_adapt_pkg.sv : adaptation path types and formats
// =============================================================================
package tdv_adapt_pkg;

  import tdv_pkg::*;

  // ---------------------------------------------------------------------------
  // Capture geometry
  // ---------------------------------------------------------------------------
  localparam int CAP_MAX = 16384;
  localparam int CAP_LEN_W = 15;  // 64 to 16384
  localparam int CAP_IDX_W = 14;  // x and u index
  localparam int Y_EXTRA = 72;  // y from COARSE_DELAY - 4 to COARSE_DELAY + CAP_LEN + 67
  localparam int Y_LEAD = 4;
  localparam int Y_IDX_W = 15;  // y memory index, 0 to CAP_MAX + Y_EXTRA - 1
  localparam int COARSE_W = 16;
  localparam int NUM_LAGS = 64;
  localparam int LAG_W = 6;
  localparam int FRAC_W = 16;  // fractional delay, signed, 16 fraction bits
  localparam int CLIP_COUNT_W = 15;

  // ---------------------------------------------------------------------------
  // Replay stream
  // ---------------------------------------------------------------------------
  // z = y / G, signed with 15 fraction bits
  localparam int Z_W = 18;
  localparam int Z_FRAC = 15;

  typedef struct packed {
    logic signed [Z_W-1:0] q;
    logic signed [Z_W-1:0] i;
  } zsample_t;

  typedef struct packed {
    zsample_t z;
    csample_t x;
    csample_t u;
    logic     first;
    logic     last;
  } replay_t;

  // Complex gain G, signed with 14 fraction bits in the register view
  localparam int GAIN_W = 16;
  localparam int GAIN_FRAC = 14;

  typedef struct packed {
    logic signed [GAIN_W-1:0] q;
    logic signed [GAIN_W-1:0] i;
  } cgain_t;

  // Error and power sums, units of 2^-30
  localparam int EP_W = 48;

  // ---------------------------------------------------------------------------
  // Capture result
  // ---------------------------------------------------------------------------
  localparam int CAUSE_W = 4;
  localparam int CAUSE_GAP = 0;
  localparam int CAUSE_STALL = 1;
  localparam int CAUSE_CLIP = 2;
  localparam int CAUSE_BANK = 3;

  typedef struct packed {
    logic [CAUSE_W-1:0]      cause;       // zero for an accepted capture
    logic                    bank;        // bank at the first sample
    logic [LAG_W-1:0]        delay;       // d0
    logic signed [FRAC_W-1:0] frac;       // -0.5 to 0.5
    cgain_t                  gain;
    logic [EP_W-1:0]         err;         // E
    logic [EP_W-1:0]         pwr;         // P
    logic [CLIP_COUNT_W-1:0] clip_count;
  } capture_result_t;

  // ---------------------------------------------------------------------------
  // Regression problems
  // ---------------------------------------------------------------------------
  localparam int MAX_UNKNOWNS = 32;
  localparam int UNKNOWN_IDX_W = 5;
  localparam int UNKNOWN_CNT_W = 6;
  localparam int GRAM_W = 48;  // Gram and cross mantissas, signed
  localparam int BFP_EXP_W = 8;  // block exponents, signed
  localparam int HISTORY = 14;  // leading replay samples left out of every sum

  typedef enum logic [1:0] {
    PROB_KNOTS = 2'd0,
    PROB_HOUT  = 2'd1,
    PROB_HIN   = 2'd2
  } problem_e;

  typedef struct packed {
    logic signed [GRAM_W-1:0] q;
    logic signed [GRAM_W-1:0] i;
  } cgram_t;

  // ---------------------------------------------------------------------------
  // Solver result
  // ---------------------------------------------------------------------------
  // Unknown j is (re + j im) x 2^exp
  localparam int SOL_MANT_W = 32;
  localparam int SOL_EXP_W = 8;

  typedef struct packed {
    logic signed [SOL_EXP_W-1:0]  exp;
    logic signed [SOL_MANT_W-1:0] q;
    logic signed [SOL_MANT_W-1:0] i;
  } csolution_t;

  // ---------------------------------------------------------------------------
  // Register settings
  // ---------------------------------------------------------------------------
  localparam int ROUNDS_W = 8;
  localparam int ITERS_W = 4;
  localparam int DAMPING_W = 16;
  localparam int LAMBDA_W = 16;
  localparam int PIVOT_W = 32;
  localparam int MARGIN_W = 16;
  localparam int MARGIN_FRAC = 11;  // NMSE_MARGIN fraction bits
  localparam int KNOT_COUNT_W = 15;
  localparam int SETTLE_W = 32;
  localparam int STEP_W = 4;

  typedef struct packed {
    logic [CAP_LEN_W-1:0]    cap_len;
    logic [CAP_LEN_W-1:0]    corr_len;
    logic [COARSE_W-1:0]     coarse_delay;
    logic [CLIP_COUNT_W-1:0] clip_limit;
  } capture_cfg_t;

  typedef struct packed {
    logic [ROUNDS_W-1:0]      rounds;
    logic [ITERS_W-1:0]       iters;
    logic [DAMPING_W-1:0]     damping;
    logic [LAMBDA_W-1:0]      lambda;
    logic [LAMBDA_W-1:0]      epsilon;
    logic [PIVOT_W-1:0]       pivot_min;
    logic [MARGIN_W-1:0]      nmse_margin;
    logic [KNOT_COUNT_W-1:0]  knot_min_count;
    logic [UNKNOWN_CNT_W-1:0] knot_min_occupied;
    logic [ITERS_W-1:0]       check_reject_limit;
    logic [SETTLE_W-1:0]      settle;
  } adapt_cfg_t;

  // Sequencer step, as read in ADAPT_STATUS
  typedef enum logic [STEP_W-1:0] {
    STEP_IDLE     = 4'd0,
    STEP_SETTLE   = 4'd1,
    STEP_CAPTURE  = 4'd2,
    STEP_CHECK    = 4'd3,
    STEP_ROLLBACK = 4'd4,
    STEP_KNOTS    = 4'd5,
    STEP_HOUT     = 4'd6,
    STEP_HIN      = 4'd7,
    STEP_DAMP     = 4'd8,
    STEP_WRITE    = 4'd9,
    STEP_SWITCH   = 4'd10
  } adapt_step_e;

  // Sequencer phase within its step, as read in ADAPT_STATUS
  localparam int ADAPT_PHASE_W = 4;

  typedef enum logic [ADAPT_PHASE_W-1:0] {
    PHASE_IDLE    = 4'd0,
    PHASE_SETTLE  = 4'd1,
    PHASE_CAPTURE = 4'd2,
    PHASE_ALIGN   = 4'd3,
    PHASE_REGRESS = 4'd4,
    PHASE_SOLVE   = 4'd5,
    PHASE_UPDATE  = 4'd6,
    PHASE_WRITE   = 4'd7,
    PHASE_CHECK   = 4'd8
  } adapt_phase_e;

endpackage
