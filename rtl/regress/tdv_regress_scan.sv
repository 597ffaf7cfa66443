// =============================================================================
// tdv_regress_scan.sv : knot counts, column bounds and block exponents
// =============================================================================
module tdv_regress_scan
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_clear,
    input  logic                         i_abort,
    input  logic                         i_enable,
    input  logic                         i_seg_valid,
    input  logic                         i_seg_sum,
    input  logic     [        SEG_W-1:0] i_seg,
    input  cint_t                        i_w,
    input  zsample_t                     i_z,
    input  ccoef_t                       i_gain,
    input  cslope_t                      i_slope,
    input  logic                         i_weight_valid,
    input  logic     [        SEG_W-1:0] i_weight_seg,
    input  clane_t                       i_weight_lo,
    input  clane_t                       i_weight_hi,
    input  logic                         i_e_valid,
    input  logic                         i_e_sum,
    input  craw_t                        i_e,
    input  ccoef_t   [     FIR_TAPS-1:0] i_h_out,
    input  logic     [ KNOT_COUNT_W-1:0] i_knot_min_count,
    input  logic                         i_start,
    output logic                         o_done,
    output logic     [    NUM_KNOTS-1:0] o_trained,
    output logic     [UNKNOWN_CNT_W-1:0] o_trained_count,
    output logic     [        SEG_W-1:0] o_knot_of       [MAX_UNKNOWNS],
    output logic     [      SHIFT_W-1:0] o_knot_shift    [   NUM_KNOTS],
    output logic     [      SHIFT_W-1:0] o_tap_shift,
    output logic     [      SHIFT_W-1:0] o_lane_shift,
    output logic     [      SHIFT_W-1:0] o_target_shift
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int PART_W = 11;
  localparam int PART_PROD_W = MAX_W + PART_W;
  localparam int LEN_W = $clog2(RAW_W + 1);
  localparam int W_SHIFT = RAW_FRAC - SAMPLE_FRAC;
  localparam int BOUND_SUM_W = SLOPE_W + 3;
  localparam int SLOPE_SHIFT = COEF_FRAC - SLOPE_FRAC;
  localparam int DPROD_W = BOUND_SUM_W + Z_W;
  localparam int DPROD_SHIFT = COEF_FRAC + Z_FRAC - LANE_FRAC;
  localparam int DBOUND_W = DPROD_W - DPROD_SHIFT + 1;
  localparam logic [DBOUND_W-1:0] DBOUND_MAX = DBOUND_W'(1) << (LANE_W - 1);
  localparam int PIPE = 3;

  typedef enum logic [1:0] {
    SCAN_IDLE  = 2'd0,
    SCAN_SWEEP = 2'd1,
    SCAN_DRAIN = 2'd2
  } scan_state_e;

  function automatic logic [LEN_W-1:0] bit_length(input logic [RAW_W-1:0] value);
    logic [LEN_W-1:0] length;
    length = '0;
    for (int b = 0; b < RAW_W; b++) begin
      if (value[b]) begin
        length = LEN_W'(unsigned'(b + 1));
      end
    end
    return length;
  endfunction

  // Shift that brings a column bounded below 2^length into 16 bits
  function automatic logic [SHIFT_W-1:0] shift_for(input logic [LEN_W-1:0] length);
    if (length <= LEN_W'(MANT_W - 1)) begin
      return '0;
    end
    return SHIFT_W'(length - LEN_W'(MANT_W - 1));
  endfunction

  function automatic logic [MAX_W-1:0] part_max(input clane_t value);
    logic [MAX_W-1:0] abs_i;
    logic [MAX_W-1:0] abs_q;
    abs_i = value.i[LANE_W-1] ? $unsigned(-value.i) : $unsigned(value.i);
    abs_q = value.q[LANE_W-1] ? $unsigned(-value.q) : $unsigned(value.q);
    return (abs_i > abs_q) ? abs_i : abs_q;
  endfunction

  function automatic logic [RAW_W-1:0] raw_max(input craw_t value);
    logic [RAW_W-1:0] abs_i;
    logic [RAW_W-1:0] abs_q;
    abs_i = value.i[RAW_W-1] ? $unsigned(-value.i) : $unsigned(value.i);
    abs_q = value.q[RAW_W-1] ? $unsigned(-value.q) : $unsigned(value.q);
    return (abs_i > abs_q) ? abs_i : abs_q;
  endfunction

  // ---------------------------------------------------------------------------
  // Knot counts
  // ---------------------------------------------------------------------------
  logic [KNOT_COUNT_W-1:0] count_r[NUM_KNOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int k = 0; k < NUM_KNOTS; k++) begin
        count_r[k] <= '0;
      end
    end else if (i_enable && i_seg_valid && i_seg_sum) begin
      for (int k = 0; k < NUM_KNOTS; k++) begin
        if (i_seg == SEG_W'(k) || i_seg + SEG_W'(1) == SEG_W'(k)) begin
          count_r[k] <= count_r[k] + KNOT_COUNT_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Largest hat-weighted v per knot
  // ---------------------------------------------------------------------------
  logic             peak_valid_r;
  logic [SEG_W-1:0] peak_seg_r;
  logic [MAX_W-1:0] peak_lo_r;
  logic [MAX_W-1:0] peak_hi_r;
  logic [MAX_W-1:0] knot_max_r   [NUM_KNOTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_valid_r <= 1'b0;
    end else begin
      peak_valid_r <= i_enable && i_weight_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    peak_seg_r <= i_weight_seg;
    peak_lo_r  <= part_max(i_weight_lo);
    peak_hi_r  <= part_max(i_weight_hi);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int k = 0; k < NUM_KNOTS; k++) begin
        knot_max_r[k] <= '0;
      end
    end else if (peak_valid_r) begin
      for (int k = 0; k < NUM_KNOTS; k++) begin
        if (peak_seg_r == SEG_W'(k) && peak_lo_r > knot_max_r[k]) begin
          knot_max_r[k] <= peak_lo_r;
        end
        if (peak_seg_r + SEG_W'(1) == SEG_W'(k) && peak_hi_r > knot_max_r[k]) begin
          knot_max_r[k] <= peak_hi_r;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Largest w and target
  // ---------------------------------------------------------------------------
  logic [DPD_INT_W-1:0] w_max_r;
  logic [    RAW_W-1:0] e_max_r;
  logic [DPD_INT_W-1:0] w_abs;
  logic [    RAW_W-1:0] e_abs;

  always_comb begin
    logic [DPD_INT_W-1:0] abs_i;
    logic [DPD_INT_W-1:0] abs_q;
    abs_i = i_w.i[DPD_INT_W-1] ? $unsigned(-i_w.i) : $unsigned(i_w.i);
    abs_q = i_w.q[DPD_INT_W-1] ? $unsigned(-i_w.q) : $unsigned(i_w.q);
    w_abs = (abs_i > abs_q) ? abs_i : abs_q;
    e_abs = raw_max(i_e);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      w_max_r <= '0;
      e_max_r <= '0;
    end else begin
      if (i_enable && i_seg_valid && w_abs > w_max_r) begin
        w_max_r <= w_abs;
      end
      if (i_enable && i_e_valid && i_e_sum && e_abs > e_max_r) begin
        e_max_r <= e_abs;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Input-filter lane bound
  // ---------------------------------------------------------------------------
  // |D| per part is at most (|G_i| + |G_q| + sqrt(2) max(|g_i|, |g_q|)) times
  // the largest part of z, with 3/2 standing in for sqrt(2).
  logic [        Z_W-1:0] z_abs;
  logic [BOUND_SUM_W-1:0] lambda;
  logic [        Z_W-1:0] z_max_r;
  logic [BOUND_SUM_W-1:0] lambda_max_r;
  logic [    DPROD_W-1:0] d_prod_r;
  logic [   DBOUND_W-1:0] d_bound_r;

  always_comb begin
    logic [    Z_W-1:0] abs_i;
    logic [    Z_W-1:0] abs_q;
    logic [ COEF_W-1:0] gain_i;
    logic [ COEF_W-1:0] gain_q;
    logic [SLOPE_W-1:0] slope_i;
    logic [SLOPE_W-1:0] slope_q;
    logic [SLOPE_W-1:0] slope_max;
    abs_i = i_z.i[Z_W-1] ? $unsigned(-i_z.i) : $unsigned(i_z.i);
    abs_q = i_z.q[Z_W-1] ? $unsigned(-i_z.q) : $unsigned(i_z.q);
    z_abs = (abs_i > abs_q) ? abs_i : abs_q;
    gain_i = i_gain.i[COEF_W-1] ? $unsigned(-i_gain.i) : $unsigned(i_gain.i);
    gain_q = i_gain.q[COEF_W-1] ? $unsigned(-i_gain.q) : $unsigned(i_gain.q);
    slope_i = i_slope.i[SLOPE_W-1] ? $unsigned(-i_slope.i) : $unsigned(i_slope.i);
    slope_q = i_slope.q[SLOPE_W-1] ? $unsigned(-i_slope.q) : $unsigned(i_slope.q);
    slope_max = (slope_i > slope_q) ? slope_i : slope_q;
    lambda    = BOUND_SUM_W'(gain_i) + BOUND_SUM_W'(gain_q)
        + ((BOUND_SUM_W'(slope_max) + (BOUND_SUM_W'(slope_max) >> 1)) << SLOPE_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      z_max_r      <= '0;
      lambda_max_r <= '0;
    end else if (i_enable && i_seg_valid) begin
      if (z_abs > z_max_r) begin
        z_max_r <= z_abs;
      end
      if (lambda > lambda_max_r) begin
        lambda_max_r <= lambda;
      end
    end
  end

  // Rounded up into lane units and capped at the lane's own saturation
  always_ff @(posedge i_clk) begin
    d_prod_r <= DPROD_W'(lambda_max_r) * DPROD_W'(z_max_r);
    if ((d_prod_r >> DPROD_SHIFT) + DPROD_W'(1) >= DPROD_W'(DBOUND_MAX)) begin
      d_bound_r <= DBOUND_MAX;
    end else begin
      d_bound_r <= DBOUND_W'((d_prod_r >> DPROD_SHIFT) + DPROD_W'(1));
    end
  end

  // ---------------------------------------------------------------------------
  // Output-filter gain H1 = sum of |h_i| + |h_q|
  // ---------------------------------------------------------------------------
  logic [H1_W-1:0] h1;
  logic [H1_W-1:0] h1_r;

  always_comb begin
    h1 = '0;
    for (int t = 0; t < FIR_TAPS; t++) begin
      h1 = h1 + H1_W'(i_h_out[t].i[COEF_W-1] ? $unsigned(-i_h_out[t].i) : $unsigned(i_h_out[t].i));
      h1 = h1 + H1_W'(i_h_out[t].q[COEF_W-1] ? $unsigned(-i_h_out[t].q) : $unsigned(i_h_out[t].q));
    end
  end

  always_ff @(posedge i_clk) begin
    h1_r <= h1;
  end

  // ---------------------------------------------------------------------------
  // Classing and exponent sweep
  // ---------------------------------------------------------------------------
  scan_state_e                     state_r;
  logic        [        SEG_W-1:0] sweep_r;
  logic        [         PIPE-1:0] issue_r;
  logic        [        SEG_W-1:0] issue_knot_r    [        PIPE];
  logic        [    NUM_KNOTS-1:0] trained_r;
  logic        [UNKNOWN_CNT_W-1:0] trained_count_r;
  logic        [        SEG_W-1:0] knot_of_r       [MAX_UNKNOWNS];
  logic        [      SHIFT_W-1:0] knot_shift_r    [   NUM_KNOTS];
  logic        [  PART_PROD_W-1:0] part_lo_r;
  logic        [  PART_PROD_W-1:0] part_hi_r;
  logic        [      BOUND_W-1:0] bound_r;
  logic        [        LEN_W-1:0] length_r;
  logic                            done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SCAN_IDLE;
      sweep_r         <= '0;
      issue_r         <= '0;
      trained_r       <= '0;
      trained_count_r <= '0;
      done_r          <= 1'b0;
    end else if (i_abort) begin
      state_r <= SCAN_IDLE;
      issue_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r  <= 1'b0;
      issue_r <= {issue_r[PIPE-2:0], state_r == SCAN_SWEEP};
      case (state_r)
        SCAN_IDLE: begin
          if (i_start) begin
            state_r         <= SCAN_SWEEP;
            sweep_r         <= '0;
            trained_r       <= '0;
            trained_count_r <= '0;
          end
        end
        SCAN_SWEEP: begin
          if (count_r[sweep_r] >= i_knot_min_count) begin
            trained_r[sweep_r] <= 1'b1;
            trained_count_r    <= trained_count_r + UNKNOWN_CNT_W'(1);
          end
          sweep_r <= sweep_r + SEG_W'(1);
          if (sweep_r == SEG_W'(NUM_KNOTS - 1)) begin
            state_r <= SCAN_DRAIN;
          end
        end
        SCAN_DRAIN: begin
          if (issue_r == '0) begin
            state_r <= SCAN_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: state_r <= SCAN_IDLE;
      endcase
    end
  end

  // The trained list is filled in knot order, so unknown j is the j-th trained
  // knot. Entries past the trained count are never read.
  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_SWEEP && count_r[sweep_r] >= i_knot_min_count) begin
      knot_of_r[trained_count_r[UNKNOWN_IDX_W-1:0]] <= sweep_r;
    end
  end

  // Bound pipeline: H1 x max, split in two partial products
  always_ff @(posedge i_clk) begin
    issue_knot_r[0] <= sweep_r;
    for (int k = 1; k < PIPE; k++) begin
      issue_knot_r[k] <= issue_knot_r[k-1];
    end
    part_lo_r <= PART_PROD_W'(knot_max_r[sweep_r]) * PART_PROD_W'(h1_r[PART_W-1:0]);
    part_hi_r <= PART_PROD_W'(knot_max_r[sweep_r]) * PART_PROD_W'(h1_r[H1_W-1:PART_W]);
    bound_r   <= BOUND_W'(part_lo_r) + (BOUND_W'(part_hi_r) << PART_W);
    length_r  <= bit_length(RAW_W'(bound_r));
    if (issue_r[PIPE-1]) begin
      knot_shift_r[issue_knot_r[PIPE-1]] <= shift_for(length_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic [      LEN_W-1:0] w_length;
  logic [PART_PROD_W-1:0] lane_lo_r;
  logic [PART_PROD_W-1:0] lane_hi_r;
  logic [    BOUND_W-1:0] lane_bound_r;

  always_ff @(posedge i_clk) begin
    lane_lo_r    <= PART_PROD_W'(d_bound_r) * PART_PROD_W'(h1_r[PART_W-1:0]);
    lane_hi_r    <= PART_PROD_W'(d_bound_r) * PART_PROD_W'(h1_r[H1_W-1:PART_W]);
    lane_bound_r <= BOUND_W'(lane_lo_r) + (BOUND_W'(lane_hi_r) << PART_W);
  end

  assign w_length        = (w_max_r == '0) ? '0 : bit_length(RAW_W'(w_max_r)) + LEN_W'(W_SHIFT);

  assign o_done          = done_r;
  assign o_trained       = trained_r;
  assign o_trained_count = trained_count_r;
  assign o_knot_of       = knot_of_r;
  assign o_knot_shift    = knot_shift_r;
  assign o_tap_shift     = shift_for(w_length);
  assign o_lane_shift    = shift_for(bit_length(RAW_W'(lane_bound_r)));
  assign o_target_shift  = shift_for(bit_length(e_max_r));

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (BOUND_W <= RAW_W)
    else $error("tdv_regress_scan: a knot bound must fit the raw width");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == SCAN_IDLE);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trained_count_r <= UNKNOWN_CNT_W'(NUM_KNOTS));
`endif

endmodule
