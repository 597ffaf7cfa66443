// =============================================================================
// tdv_regs_adapt.sv : adaptation settings, results and capture readback
// =============================================================================
module tdv_regs_adapt
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Decoded access
    // Only the word index of the address is decoded here
    /* verilator lint_off UNUSEDSIGNAL */
    input logic      [APB_ADDR_W-1:0] i_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [APB_DATA_W-1:0] i_wdata,
    input logic                       i_wr_commit,
    input logic                       i_rd_commit,
    input dpd_mode_e                  i_dpd_mode,

    output logic                  o_readonly,
    output logic                  o_range_error,
    output logic                  o_cap_read,
    output logic                  o_cap_error,
    output logic [APB_DATA_W-1:0] o_read_value,

    // Settings and commands
    output adapt_cfg_t   o_cfg,
    output capture_cfg_t o_capture_cfg,
    output logic         o_cmd_start,
    output logic         o_cmd_stop,
    output logic         o_cmd_capture,

    // Sequencer state
    input adapt_step_e                 i_step,
    input logic         [ROUNDS_W-1:0] i_round_count,
    input logic                        i_busy,
    input logic                        i_unchecked,
    input logic                        i_prev_bank,
    input adapt_phase_e                i_phase,

    // Capture results and readback index
    input  logic                               i_capture_busy,
    input  logic                               i_capture_done,
    input  capture_result_t                    i_capture_result,
    output logic            [CAP_RD_SEL_W-1:0] o_cap_rd_sel,
    output logic            [     Y_IDX_W-1:0] o_cap_rd_addr
);

  // ---------------------------------------------------------------------------
  // Limits
  // ---------------------------------------------------------------------------
  localparam int DATA_HI_W = EP_W - APB_DATA_W;
  localparam logic [ROUNDS_W-1:0] ROUNDS_RESET = 8'd8;
  localparam logic [ROUNDS_W-1:0] ROUNDS_MAX = '1;
  localparam logic [ITERS_W-1:0] ITERS_RESET = 4'd1;
  localparam logic [ITERS_W-1:0] ITERS_MAX = '1;
  localparam logic [DAMPING_W-1:0] DAMPING_RESET = 16'h6000;
  localparam logic [DAMPING_W-1:0] DAMPING_MAX = 16'h8000;
  localparam logic [LAMBDA_W-1:0] LAMBDA_RESET = 16'h0010;
  localparam logic [LAMBDA_W-1:0] EPSILON_RESET = 16'h0100;
  localparam logic [PIVOT_W-1:0] PIVOT_RESET = 32'h0000_0040;
  localparam logic [MARGIN_W-1:0] MARGIN_RESET = 16'hA000;
  localparam logic [CAP_LEN_W-1:0] CAP_LEN_RESET = 15'd16384;
  localparam logic [CAP_LEN_W-1:0] CAP_LEN_MIN = 15'd64;
  localparam logic [CAP_LEN_W-1:0] CAP_LEN_MAX = 15'(CAP_MAX);
  localparam logic [CAP_LEN_W-1:0] CORR_LEN_RESET = 15'd4096;
  localparam logic [COARSE_W-1:0] COARSE_RESET = 16'd16;
  localparam logic [COARSE_W-1:0] COARSE_MIN = 16'd4;
  localparam logic [COARSE_W-1:0] COARSE_MAX = '1;
  localparam logic [KNOT_COUNT_W-1:0] KNOT_COUNT_RESET = 15'd16;
  localparam logic [UNKNOWN_CNT_W-1:0] OCCUPIED_RESET = 6'd8;
  localparam logic [UNKNOWN_CNT_W-1:0] OCCUPIED_MIN = 6'd2;
  localparam logic [UNKNOWN_CNT_W-1:0] OCCUPIED_MAX = 6'(NUM_KNOTS);
  localparam logic [ITERS_W-1:0] REJECT_LIMIT_RESET = 4'd2;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  // The block starts at 0x200, so the word index is the address below bit 7
  adapt_reg_e which;

  assign which = adapt_reg_e'(i_addr[BANK_INDEX_LSB+:ADAPT_IDX_W]);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  adapt_cfg_t                       cfg_r;
  adapt_cfg_t                       cfg_nxt;
  capture_cfg_t                     capture_cfg_r;
  capture_cfg_t                     capture_cfg_nxt;
  logic         [      Y_IDX_W-1:0] cap_addr_r;
  logic         [      Y_IDX_W-1:0] cap_addr_nxt;

  logic         [     ROUNDS_W-1:0] wr_rounds;
  logic         [      ITERS_W-1:0] wr_iters;
  logic         [    DAMPING_W-1:0] wr_damping;
  logic         [    CAP_LEN_W-1:0] wr_length;
  logic         [     COARSE_W-1:0] wr_coarse;
  logic         [UNKNOWN_CNT_W-1:0] wr_occupied;

  assign wr_rounds   = i_wdata[ROUNDS_W-1:0];
  assign wr_iters    = i_wdata[ITERS_W-1:0];
  assign wr_damping  = i_wdata[DAMPING_W-1:0];
  assign wr_length   = i_wdata[CAP_LEN_W-1:0];
  assign wr_coarse   = i_wdata[COARSE_W-1:0];
  assign wr_occupied = i_wdata[UNKNOWN_CNT_W-1:0];

  always_comb begin
    cfg_nxt         = cfg_r;
    capture_cfg_nxt = capture_cfg_r;
    cap_addr_nxt    = cap_addr_r;

    if (i_wr_commit) begin
      case (which)
        AREG_ADAPT_ROUNDS:       cfg_nxt.rounds = wr_rounds;
        AREG_ADAPT_ITERS:        cfg_nxt.iters = wr_iters;
        AREG_ADAPT_DAMPING:      cfg_nxt.damping = wr_damping;
        AREG_ADAPT_LAMBDA:       cfg_nxt.lambda = i_wdata[LAMBDA_W-1:0];
        AREG_ADAPT_EPSILON:      cfg_nxt.epsilon = i_wdata[LAMBDA_W-1:0];
        AREG_PIVOT_MIN:          cfg_nxt.pivot_min = i_wdata[PIVOT_W-1:0];
        AREG_NMSE_MARGIN:        cfg_nxt.nmse_margin = i_wdata[MARGIN_W-1:0];
        AREG_CAP_LEN:            capture_cfg_nxt.cap_len = wr_length;
        AREG_CORR_LEN:           capture_cfg_nxt.corr_len = wr_length;
        AREG_COARSE_DELAY:       capture_cfg_nxt.coarse_delay = wr_coarse;
        AREG_CLIP_LIMIT:         capture_cfg_nxt.clip_limit = i_wdata[CLIP_COUNT_W-1:0];
        AREG_KNOT_MIN_COUNT:     cfg_nxt.knot_min_count = i_wdata[KNOT_COUNT_W-1:0];
        AREG_KNOT_MIN_OCCUPIED:  cfg_nxt.knot_min_occupied = wr_occupied;
        AREG_CHECK_REJECT_LIMIT: cfg_nxt.check_reject_limit = wr_iters;
        AREG_SETTLE:             cfg_nxt.settle = i_wdata[SETTLE_W-1:0];
        AREG_CAP_ADDR:           cap_addr_nxt = i_wdata[Y_IDX_W-1:0];
        default:                 ;
      endcase
    end

    if (i_rd_commit && which == AREG_CAP_Y) begin
      cap_addr_nxt = cap_addr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '{
          rounds: ROUNDS_RESET,
          iters: ITERS_RESET,
          damping: DAMPING_RESET,
          lambda: LAMBDA_RESET,
          epsilon: EPSILON_RESET,
          pivot_min: PIVOT_RESET,
          nmse_margin: MARGIN_RESET,
          knot_min_count: KNOT_COUNT_RESET,
          knot_min_occupied: OCCUPIED_RESET,
          check_reject_limit: REJECT_LIMIT_RESET,
          settle: '0
      };
      capture_cfg_r <= '{
          cap_len: CAP_LEN_RESET,
          corr_len: CORR_LEN_RESET,
          coarse_delay: COARSE_RESET,
          clip_limit: '0
      };
      cap_addr_r <= '0;
    end else begin
      cfg_r         <= cfg_nxt;
      capture_cfg_r <= capture_cfg_nxt;
      cap_addr_r    <= cap_addr_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  logic command;

  assign command       = i_wr_commit && which == AREG_ADAPT_CTRL;
  assign o_cmd_start   = command && i_wdata[ADAPT_START_BIT];
  assign o_cmd_stop    = command && i_wdata[ADAPT_STOP_BIT];
  assign o_cmd_capture = command && i_wdata[ADAPT_CAPTURE_BIT];

  // ---------------------------------------------------------------------------
  // Capture results
  // ---------------------------------------------------------------------------
  logic        [     CAUSE_W-1:0] last_cause_r;
  logic                           last_bank_r;
  logic        [CLIP_COUNT_W-1:0] last_clip_r;
  logic        [        EP_W-1:0] err_r;
  logic        [        EP_W-1:0] pwr_r;
  logic        [       LAG_W-1:0] delay_r;
  logic signed [      FRAC_W-1:0] frac_r;
  cgain_t                         gain_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_cause_r <= '0;
      last_bank_r  <= 1'b0;
      last_clip_r  <= '0;
      err_r        <= '0;
      pwr_r        <= '0;
      delay_r      <= '0;
      frac_r       <= '0;
      gain_r       <= '0;
    end else if (i_capture_done) begin
      last_cause_r <= i_capture_result.cause;
      last_bank_r  <= i_capture_result.bank;
      last_clip_r  <= i_capture_result.clip_count;
      if (i_capture_result.cause == '0) begin
        err_r   <= i_capture_result.err;
        pwr_r   <= i_capture_result.pwr;
        delay_r <= i_capture_result.delay;
        frac_r  <= i_capture_result.frac;
        gain_r  <= i_capture_result.gain;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Access checks
  // ---------------------------------------------------------------------------
  logic [Y_IDX_W-1:0] cap_limit;

  always_comb begin
    o_readonly    = 1'b0;
    o_range_error = 1'b0;
    o_cap_read    = 1'b0;
    cap_limit     = capture_cfg_r.cap_len;
    o_cap_rd_sel  = CAP_SEL_X;

    case (which)
      AREG_ADAPT_CTRL: o_range_error = i_wdata[ADAPT_START_BIT] && i_dpd_mode != DPD_ADAPTIVE;
      AREG_ADAPT_ROUNDS: o_range_error = i_wdata == '0 || i_wdata > APB_DATA_W'(ROUNDS_MAX);
      AREG_ADAPT_ITERS, AREG_CHECK_REJECT_LIMIT: begin
        o_range_error = i_wdata == '0 || i_wdata > APB_DATA_W'(ITERS_MAX);
      end
      AREG_ADAPT_DAMPING: o_range_error = i_wdata > APB_DATA_W'(DAMPING_MAX);
      AREG_CAP_LEN: begin
        o_range_error = i_wdata < APB_DATA_W'(CAP_LEN_MIN) || i_wdata > APB_DATA_W'(CAP_LEN_MAX);
      end
      AREG_CORR_LEN: begin
        o_range_error = i_wdata < APB_DATA_W'(CAP_LEN_MIN) ||
            i_wdata > APB_DATA_W'(capture_cfg_r.cap_len);
      end
      AREG_COARSE_DELAY: begin
        o_range_error = i_wdata < APB_DATA_W'(COARSE_MIN) || i_wdata > APB_DATA_W'(COARSE_MAX);
      end
      AREG_KNOT_MIN_OCCUPIED: begin
        o_range_error = i_wdata < APB_DATA_W'(OCCUPIED_MIN) || i_wdata > APB_DATA_W'(OCCUPIED_MAX);
      end
      AREG_ADAPT_STATUS, AREG_ERR_LO, AREG_ERR_HI, AREG_PWR_LO, AREG_PWR_HI, AREG_ALIGN,
      AREG_GAIN, AREG_CAP_STATUS:
      o_readonly = 1'b1;
      AREG_CAP_X: begin
        o_readonly = 1'b1;
        o_cap_read = 1'b1;
      end
      AREG_CAP_U: begin
        o_readonly   = 1'b1;
        o_cap_read   = 1'b1;
        o_cap_rd_sel = CAP_SEL_U;
      end
      AREG_CAP_Y: begin
        o_readonly   = 1'b1;
        o_cap_read   = 1'b1;
        o_cap_rd_sel = CAP_SEL_Y;
        cap_limit    = capture_cfg_r.cap_len + Y_IDX_W'(Y_EXTRA);
      end
      default: ;
    endcase

    o_cap_error = o_cap_read && (i_capture_busy || cap_addr_r >= cap_limit);
  end

  assign o_cap_rd_addr = cap_addr_r;

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    o_read_value = '0;
    case (which)
      AREG_ADAPT_STATUS: begin
        o_read_value[ADAPT_STATUS_STEP_LSB+:STEP_W]         = i_step;
        o_read_value[ADAPT_STATUS_PHASE_LSB+:ADAPT_PHASE_W] = i_phase;
        o_read_value[ADAPT_STATUS_ROUND_LSB+:ROUNDS_W]      = i_round_count;
        o_read_value[ADAPT_STATUS_BUSY_BIT]                 = i_busy;
        o_read_value[ADAPT_STATUS_UNCHECKED_BIT]            = i_unchecked;
        o_read_value[ADAPT_STATUS_PREV_BANK_BIT]            = i_prev_bank;
      end
      AREG_ADAPT_ROUNDS:       o_read_value[ROUNDS_W-1:0] = cfg_r.rounds;
      AREG_ADAPT_ITERS:        o_read_value[ITERS_W-1:0] = cfg_r.iters;
      AREG_ADAPT_DAMPING:      o_read_value[DAMPING_W-1:0] = cfg_r.damping;
      AREG_ADAPT_LAMBDA:       o_read_value[LAMBDA_W-1:0] = cfg_r.lambda;
      AREG_ADAPT_EPSILON:      o_read_value[LAMBDA_W-1:0] = cfg_r.epsilon;
      AREG_PIVOT_MIN:          o_read_value[PIVOT_W-1:0] = cfg_r.pivot_min;
      AREG_NMSE_MARGIN:        o_read_value[MARGIN_W-1:0] = cfg_r.nmse_margin;
      AREG_CAP_LEN:            o_read_value[CAP_LEN_W-1:0] = capture_cfg_r.cap_len;
      AREG_CORR_LEN:           o_read_value[CAP_LEN_W-1:0] = capture_cfg_r.corr_len;
      AREG_COARSE_DELAY:       o_read_value[COARSE_W-1:0] = capture_cfg_r.coarse_delay;
      AREG_CLIP_LIMIT:         o_read_value[CLIP_COUNT_W-1:0] = capture_cfg_r.clip_limit;
      AREG_KNOT_MIN_COUNT:     o_read_value[KNOT_COUNT_W-1:0] = cfg_r.knot_min_count;
      AREG_KNOT_MIN_OCCUPIED:  o_read_value[UNKNOWN_CNT_W-1:0] = cfg_r.knot_min_occupied;
      AREG_CHECK_REJECT_LIMIT: o_read_value[ITERS_W-1:0] = cfg_r.check_reject_limit;
      AREG_SETTLE:             o_read_value[SETTLE_W-1:0] = cfg_r.settle;
      AREG_ERR_LO:             o_read_value = err_r[APB_DATA_W-1:0];
      AREG_ERR_HI:             o_read_value[DATA_HI_W-1:0] = err_r[EP_W-1:APB_DATA_W];
      AREG_PWR_LO:             o_read_value = pwr_r[APB_DATA_W-1:0];
      AREG_PWR_HI:             o_read_value[DATA_HI_W-1:0] = pwr_r[EP_W-1:APB_DATA_W];
      AREG_ALIGN: begin
        o_read_value[ALIGN_DELAY_LSB+:LAG_W] = delay_r;
        o_read_value[ALIGN_FRAC_LSB+:FRAC_W] = $unsigned(frac_r);
      end
      AREG_GAIN: begin
        o_read_value[GAIN_I_LSB+:GAIN_W] = $unsigned(gain_r.i);
        o_read_value[GAIN_Q_LSB+:GAIN_W] = $unsigned(gain_r.q);
      end
      AREG_CAP_STATUS: begin
        o_read_value[CAP_STATUS_CAUSE_LSB+:CAUSE_W]     = last_cause_r;
        o_read_value[CAP_STATUS_BUSY_BIT]               = i_capture_busy;
        o_read_value[CAP_STATUS_BANK_BIT]               = last_bank_r;
        o_read_value[CAP_STATUS_CLIP_LSB+:CLIP_COUNT_W] = last_clip_r;
      end
      AREG_CAP_ADDR:           o_read_value[Y_IDX_W-1:0] = cap_addr_r;
      default:                 o_read_value = '0;
    endcase
  end

  assign o_cfg         = cfg_r;
  assign o_capture_cfg = capture_cfg_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rounds_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_r.rounds != '0);
  a_lengths_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_cfg_r.cap_len >= CAP_LEN_MIN && capture_cfg_r.cap_len <= CAP_LEN_MAX);
  a_damping_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cfg_r.damping <= DAMPING_MAX);
  a_start_adaptive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_start |-> i_dpd_mode == DPD_ADAPTIVE);
`endif

endmodule
