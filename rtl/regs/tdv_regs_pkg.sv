// =============================================================================
// tdv_regs_pkg.sv : register map, field layout and reset values
// =============================================================================
package tdv_regs_pkg;

  import tdv_pkg::*;

  // ---------------------------------------------------------------------------
  // APB widths
  // ---------------------------------------------------------------------------
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = 4;
  localparam int APB_PROT_W = 3;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  // ---------------------------------------------------------------------------
  // Register offsets
  // ---------------------------------------------------------------------------
  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_CTRL = 12'h004;
  localparam apb_addr_t ADDR_FRAME = 12'h008;
  localparam apb_addr_t ADDR_TR_CFG = 12'h00C;
  localparam apb_addr_t ADDR_TR_CLIP = 12'h010;
  localparam apb_addr_t ADDR_LIM_CLIP = 12'h014;
  localparam apb_addr_t ADDR_DPD_SWITCH = 12'h018;
  localparam apb_addr_t ADDR_SWITCH_TIMEOUT = 12'h01C;
  localparam apb_addr_t ADDR_STATUS = 12'h020;
  localparam apb_addr_t ADDR_IRQ_MASK = 12'h024;
  localparam apb_addr_t ADDR_IRQ_STATUS = 12'h028;
  localparam apb_addr_t ADDR_BUF_STATE = 12'h02C;
  localparam apb_addr_t ADDR_TIMESTAMP = 12'h030;
  localparam apb_addr_t ADDR_CNT_FIRST = 12'h040;
  localparam apb_addr_t ADDR_CNT_LAST = 12'h058;
  localparam apb_addr_t ADDR_TR_STAT0 = 12'h060;
  localparam apb_addr_t ADDR_TR_STAT1 = 12'h064;

  localparam int TR_STAT_PASSES_LSB = 0;
  localparam int TR_STAT_EXIT_LSB = 8;
  localparam int TR_STAT_PEAK_BEFORE_LSB = 0;
  localparam int TR_STAT_PEAK_AFTER_LSB = 16;
  localparam apb_addr_t ADDR_KADDR = 12'h080;
  localparam apb_addr_t ADDR_KDATA = 12'h084;
  localparam apb_addr_t ADDR_KSTATUS = 12'h088;
  localparam apb_addr_t ADDR_SLOT_FIRST = 12'h100;
  localparam apb_addr_t ADDR_SLOT_LAST = 12'h15C;
  localparam apb_addr_t ADDR_ADAPT_FIRST = 12'h200;
  localparam apb_addr_t ADDR_ADAPT_LAST = 12'h26C;

  // Bank windows sit at 0x400 + 0x200 b, so paddr[11:10] is 01 for both
  localparam int BANK_WINDOW_MSB = 11;
  localparam int BANK_WINDOW_LSB = 10;
  localparam int BANK_SELECT_BIT = 9;
  localparam int BANK_INDEX_LSB = 2;

  localparam apb_data_t ID_VALUE = 32'h5444_5631;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  typedef enum int {
    CNT_SYM_IN     = 0,
    CNT_SYM_OUT    = 1,
    CNT_EARLY_LAST = 2,
    CNT_LATE_BEATS = 3,
    CNT_BAD_CODE   = 4,
    CNT_UNDERFLOW  = 5,
    CNT_SWITCH     = 6
  } counter_e;

  localparam int NUM_COUNTERS = 7;
  localparam int COUNTER_W = 32;

  // ---------------------------------------------------------------------------
  // Field positions
  // ---------------------------------------------------------------------------
  localparam int CTRL_DPD_MODE_LSB = 0;
  localparam int CTRL_TR_EN_BIT = 2;
  localparam int CTRL_SB_OVERRIDE_BIT = 3;
  localparam int CTRL_LIM_BYPASS_BIT = 4;

  localparam int FRAME_SIZE_LSB = 0;
  localparam int FRAME_GUARD_LSB = 4;

  localparam int TR_CFG_PASSES_LSB = 0;
  localparam int TR_CFG_RESERVE_LSB = 8;
  localparam int TR_CFG_STEP_GAIN_LSB = 16;
  localparam int LEVEL_W = CLIP_W;

  localparam int SWITCH_REQ_BIT = 0;
  localparam int SWITCH_PENDING_BIT = 4;
  localparam int SWITCH_TRANSITION_BIT = 5;
  localparam int SWITCH_ACTIVE_BIT = 8;
  localparam int SWITCH_LOCKED_LSB = 12;
  localparam int SWITCH_MODE_LSB = 16;

  localparam int BUF_STATE_STRIDE = 4;
  localparam int BUF_FILL_PTR_LSB = 16;
  localparam int BUF_REDUCE_PTR_LSB = 20;
  localparam int BUF_DRAIN_PTR_LSB = 24;

  localparam int SLOT_BASE_LSB = 0;
  localparam int SLOT_BUSY_BIT = 30;
  localparam int SLOT_VALID_BIT = 31;

  localparam int KSTATUS_EMPTY_BIT = 0;

  // ---------------------------------------------------------------------------
  // Field limits
  // ---------------------------------------------------------------------------
  localparam logic [PASS_W-1:0] PASSES_MIN = 6'd1;
  localparam logic [PASS_W-1:0] PASSES_MAX = 6'(MAX_PASSES);
  localparam logic [RESERVE_W-1:0] RESERVE_MAX = 5'd16;
  localparam logic [SIZE_CODE_W-1:0] SIZE_MAX = FFT_32K;
  localparam logic [DPD_MODE_W-1:0] DPD_MODE_ILLEGAL = DPD_MODE_W'(3);
  localparam apb_data_t KADDR_MAX = apb_data_t'({KERNEL_ADDR_W{1'b1}});
  localparam logic [BANK_INDEX_W-1:0] SCALE_INDEX = 7'(BANK_SCALE_IDX);

  // ---------------------------------------------------------------------------
  // Register contents
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                  lim_bypass;
    logic                  sb_override;
    logic                  tr_en;
    logic [DPD_MODE_W-1:0] dpd_mode;
  } ctrl_t;

  typedef struct packed {
    logic [GUARD_CODE_W-1:0] guard;
    logic [SIZE_CODE_W-1:0]  size;
  } frame_t;

  typedef struct packed {
    logic [STEP_GAIN_W-1:0] step_gain;
    logic [RESERVE_W-1:0] reserve;
    logic [PASS_W-1:0]    passes;
  } tr_cfg_t;

  // ---------------------------------------------------------------------------
  // Reset values
  // ---------------------------------------------------------------------------
  localparam ctrl_t CTRL_RESET = '{
      lim_bypass: 1'b0,
      sb_override: 1'b0,
      tr_en: 1'b1,
      dpd_mode: DPD_BYPASS
  };
  localparam frame_t FRAME_RESET = '{guard: GUARD_1_8, size: FFT_8K};
  localparam tr_cfg_t TR_CFG_RESET = '{step_gain: 16'h8000, reserve: 5'd8, passes: 6'd16};
  localparam logic [LEVEL_W-1:0] TR_CLIP_RESET = 16'h4000;
  localparam apb_data_t SWITCH_TIMEOUT_RESET = 32'h0008_0000;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  localparam int REG_SEL_W = 5;

  typedef enum logic [REG_SEL_W-1:0] {
    SEL_NONE = 5'd0,
    SEL_ID = 5'd1,
    SEL_CTRL = 5'd2,
    SEL_FRAME = 5'd3,
    SEL_TR_CFG = 5'd4,
    SEL_TR_CLIP = 5'd5,
    SEL_LIM_CLIP = 5'd6,
    SEL_DPD_SWITCH = 5'd7,
    SEL_SWITCH_TIMEOUT = 5'd8,
    SEL_STATUS = 5'd9,
    SEL_IRQ_MASK = 5'd10,
    SEL_IRQ_STATUS = 5'd11,
    SEL_BUF_STATE = 5'd12,
    SEL_TIMESTAMP = 5'd13,
    SEL_COUNTER = 5'd14,
    SEL_TR_STAT = 5'd15,
    SEL_KADDR = 5'd16,
    SEL_KDATA = 5'd17,
    SEL_KSTATUS = 5'd18,
    SEL_SLOT = 5'd19,
    SEL_BANK = 5'd20,
    SEL_ADAPT = 5'd21
  } reg_sel_t;

  // ---------------------------------------------------------------------------
  // Adaptation registers, word index from 0x200
  // ---------------------------------------------------------------------------
  localparam int ADAPT_IDX_W = 5;

  typedef enum logic [ADAPT_IDX_W-1:0] {
    AREG_ADAPT_CTRL         = 5'd0,
    AREG_ADAPT_STATUS       = 5'd1,
    AREG_ADAPT_ROUNDS       = 5'd2,
    AREG_ADAPT_ITERS        = 5'd3,
    AREG_ADAPT_DAMPING      = 5'd4,
    AREG_ADAPT_LAMBDA       = 5'd5,
    AREG_ADAPT_EPSILON      = 5'd6,
    AREG_PIVOT_MIN          = 5'd7,
    AREG_NMSE_MARGIN        = 5'd8,
    AREG_CAP_LEN            = 5'd9,
    AREG_CORR_LEN           = 5'd10,
    AREG_COARSE_DELAY       = 5'd11,
    AREG_CLIP_LIMIT         = 5'd12,
    AREG_KNOT_MIN_COUNT     = 5'd13,
    AREG_KNOT_MIN_OCCUPIED  = 5'd14,
    AREG_CHECK_REJECT_LIMIT = 5'd15,
    AREG_SETTLE             = 5'd16,
    AREG_ERR_LO             = 5'd17,
    AREG_ERR_HI             = 5'd18,
    AREG_PWR_LO             = 5'd19,
    AREG_PWR_HI             = 5'd20,
    AREG_ALIGN              = 5'd21,
    AREG_GAIN               = 5'd22,
    AREG_CAP_STATUS         = 5'd23,
    AREG_CAP_ADDR           = 5'd24,
    AREG_CAP_X              = 5'd25,
    AREG_CAP_U              = 5'd26,
    AREG_CAP_Y              = 5'd27
  } adapt_reg_e;

  localparam int ADAPT_START_BIT = 0;
  localparam int ADAPT_STOP_BIT = 1;
  localparam int ADAPT_CAPTURE_BIT = 2;

  localparam int ADAPT_STATUS_STEP_LSB = 0;
  localparam int ADAPT_STATUS_PHASE_LSB = 4;
  localparam int ADAPT_STATUS_ROUND_LSB = 8;
  localparam int ADAPT_STATUS_BUSY_BIT = 16;
  localparam int ADAPT_STATUS_UNCHECKED_BIT = 17;
  localparam int ADAPT_STATUS_PREV_BANK_BIT = 18;

  localparam int ALIGN_DELAY_LSB = 0;
  localparam int ALIGN_FRAC_LSB = 16;
  localparam int GAIN_I_LSB = 0;
  localparam int GAIN_Q_LSB = 16;
  localparam int CAP_STATUS_CAUSE_LSB = 0;
  localparam int CAP_STATUS_BUSY_BIT = 7;
  localparam int CAP_STATUS_BANK_BIT = 8;
  localparam int CAP_STATUS_CLIP_LSB = 16;
  localparam int CAP_RD_SEL_W = 2;
  localparam logic [CAP_RD_SEL_W-1:0] CAP_SEL_X = 2'd0;
  localparam logic [CAP_RD_SEL_W-1:0] CAP_SEL_U = 2'd1;
  localparam logic [CAP_RD_SEL_W-1:0] CAP_SEL_Y = 2'd2;
  localparam int CAP_RD_LATENCY = 3;

  // ---------------------------------------------------------------------------
  // Defined status bits
  // ---------------------------------------------------------------------------
  localparam logic [STATUS_W-1:0] STATUS_DEFINED = 32'h01FF_03FF;

endpackage
