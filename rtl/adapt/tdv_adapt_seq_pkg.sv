// =============================================================================
// tdv_adapt_seq_pkg.sv : sequencer states and sub-unit modes
// =============================================================================
package tdv_adapt_seq_pkg;

  // ---------------------------------------------------------------------------
  // Round control
  // ---------------------------------------------------------------------------
  localparam int SEQ_STATE_W = 5;

  typedef enum logic [SEQ_STATE_W-1:0] {
    SEQ_IDLE          = 5'd0,
    SEQ_SETTLE        = 5'd1,
    SEQ_CAP_START     = 5'd2,
    SEQ_CAP_WAIT      = 5'd3,
    SEQ_CHECK_START   = 5'd4,
    SEQ_CHECK_WAIT    = 5'd5,
    SEQ_ROLLBACK_REQ  = 5'd6,
    SEQ_ROLLBACK_WAIT = 5'd7,
    SEQ_COPY          = 5'd8,
    SEQ_REGRESS       = 5'd9,
    SEQ_SOLVE         = 5'd10,
    SEQ_UPDATE        = 5'd11,
    SEQ_DAMP          = 5'd12,
    SEQ_WRITE         = 5'd13,
    SEQ_SWITCH_REQ    = 5'd14,
    SEQ_SWITCH_WAIT   = 5'd15
  } seq_state_e;

  // Loop settling after a switch: DPD latency is added from tdv_pkg, the
  // Farrow filter spans four observed samples
  localparam int FARROW_SPAN = 4;
  localparam int SETTLE_COUNT_W = 34;

  // Watchdog on the capture, regression and solver waits. The limit,
  // 2^23 - 1 cycles (115 ms), is twice the largest specified wait, the
  // regression of a whole round at 4,000,000 cycles.
  localparam int WATCHDOG_W = 23;

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    COMPARE_IDLE    = 2'd0,
    COMPARE_PRODUCT = 2'd1,
    COMPARE_SCALE   = 2'd2,
    COMPARE_DECIDE  = 2'd3
  } compare_phase_e;

  // ---------------------------------------------------------------------------
  // Working coefficients
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    MODE_IDLE   = 3'd0,
    MODE_UPDATE = 3'd1,
    MODE_FIND   = 3'd2,
    MODE_EXTEND = 3'd3,
    MODE_DAMP   = 3'd4
  } coef_mode_e;

  // The working set is held as complex pairs. Words 2p and 2p + 1 of the
  // bank are the I and Q parts of pair p.
  localparam int COEF_PAIRS = tdv_pkg::BANK_SCALE_IDX / 2;
  localparam int PAIR_IDX_W = 6;
  localparam int HIN_PAIR_BASE = tdv_pkg::BANK_HIN_BASE / 2;
  localparam int KNOT_PAIR_BASE = tdv_pkg::BANK_KNOT_BASE / 2;
  localparam int HOUT_PAIR_BASE = tdv_pkg::BANK_HOUT_BASE / 2;
  localparam int KNOT_IDX_W = 5;

  typedef logic [PAIR_IDX_W-1:0] pair_idx_t;

  typedef struct packed {
    logic q;
    logic i;
  } pair_mask_t;

  // The I and Q planes of the working set are laid out as separate parts.
  // Plane entry p is the I or Q part of pair p.
  localparam int NUM_PLANES = 2;
  localparam int PLANE_I = 0;
  localparam int PLANE_Q = 1;

  typedef logic signed [tdv_pkg::COEF_W-1:0] coef_t;
  typedef coef_t [COEF_PAIRS-1:0] coef_plane_t;

endpackage
