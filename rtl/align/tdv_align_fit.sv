// =============================================================================
// tdv_align_fit.sv : delay fit, trial vertex and Farrow coefficients
// =============================================================================
module tdv_align_fit
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_abort,
    input  logic                               i_start,
    input  fit_mode_e                          i_mode,
    input  logic signed   [               1:0] i_trial,
    input  logic                               i_fine,
    input  logic          [         LAG_W-1:0] i_delay,
    input  logic          [        MAG2_W-1:0] i_mag2_before,
    input  logic          [        MAG2_W-1:0] i_mag2_peak,
    input  logic          [        MAG2_W-1:0] i_mag2_after,
    input  logic          [          EP_W-1:0] i_err_minus,
    input  logic          [          EP_W-1:0] i_err_zero,
    input  logic          [          EP_W-1:0] i_err_plus,
    output logic                               o_recip_start,
    output logic          [        MANT_W-1:0] o_recip_mant,
    input  logic                               i_recip_valid,
    input  logic          [        MANT_W-1:0] i_recip,
    output mul_ops_t                           o_ops,
    input  mul_products_t                      i_products,
    output logic                               o_done,
    output logic signed   [        FRAC_W-1:0] o_frac,
    output logic signed   [SHIFT_OFFSET_W-1:0] o_offset,
    output farrow_coef_t                       o_coef
);

  typedef enum logic [4:0] {
    FIT_IDLE   = 5'd0,
    FIT_ROOT   = 5'd1,
    FIT_DIFF   = 5'd2,
    FIT_CHECK  = 5'd3,
    FIT_SHIFT  = 5'd4,
    FIT_RECIP  = 5'd5,
    FIT_SCALE  = 5'd6,
    FIT_ROUND  = 5'd7,
    FIT_TOTAL  = 5'd8,
    FIT_SQUARE = 5'd9,
    FIT_POLY   = 5'd10,
    FIT_PROD   = 5'd11,
    FIT_SIXTH  = 5'd12,
    FIT_COEF   = 5'd13,
    FIT_SEED   = 5'd14,
    FIT_NORM   = 5'd15,
    FIT_MERGE  = 5'd16,
    FIT_PROD_B = 5'd17,
    FIT_COEF_A = 5'd18
  } fit_step_e;

  localparam int ROOT_TAGS = 3;
  localparam int TOTAL_W = LAG_W + FRAC_W + 2;
  localparam int MERGE_W = FRAC_W + 1;
  localparam logic signed [FRAC_W-1:0] FRAC_MAX = FRAC_W'(32767);
  localparam logic signed [FRAC_W-1:0] FRAC_MIN = FRAC_W'(-32768);
  localparam logic signed [FRAC_W-1:0] FINE_MAX = FRAC_W'(FINE_LIMIT);
  localparam logic signed [FRAC_W-1:0] FINE_MIN = -FRAC_W'(FINE_LIMIT);
  localparam logic signed [POLY_W-1:0] POLY_ONE = POLY_W'(1) << H_FRAC;
  localparam int ROUND_SHIFT = 2 * MANT_FRAC - FRAC_W;
  localparam int FINE_ROUND_SHIFT = ROUND_SHIFT + FINE_RATIO_SHIFT;
  localparam int ROUNDED_W = SHARED_PROD_W - ROUND_SHIFT;
  localparam int DIFF_SHIFT_W = FIT_DEN_W + 1;

  fit_step_e                 step_r;
  fit_mode_e                 mode_r;
  logic signed [TOTAL_W-1:0] trial_offset_r;
  logic                      error_mode;
  logic                      refine_mode;

  assign error_mode  = mode_r inside {FIT_MODE_VERTEX, FIT_MODE_REFINE};
  assign refine_mode = mode_r == FIT_MODE_REFINE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r         <= FIT_MODE_CORR;
      trial_offset_r <= '0;
    end else if (i_start) begin
      mode_r         <= i_mode;
      trial_offset_r <= TOTAL_W'(i_trial) <<< (i_fine ? FINE_TRIAL_SHIFT : TRIAL_SHIFT);
    end
  end

  // ---------------------------------------------------------------------------
  // Fit inputs
  // ---------------------------------------------------------------------------
  // The three magnitudes share an even left shift that brings the largest to
  // the top of the root input, so the integer roots keep full precision even
  // for a short correlation. delta depends only on their ratios. The three
  // trial errors take the same shift and skip the root.
  logic [     LZ_W-1:0] norm_shift_r;
  logic [   MAG2_W-1:0] value_before;
  logic [   MAG2_W-1:0] value_peak;
  logic [   MAG2_W-1:0] value_after;
  logic [   MAG2_W-1:0] value_any;
  logic [   MAG2_W-1:0] root_in;
  logic [   ROOT_W-1:0] root;
  logic                 root_done;
  logic [ROOT_TAGS-1:0] feed_r;
  logic                 feed_last;
  logic [   ROOT_W-1:0] root_r       [ROOT_TAGS];

  always_comb begin
    if (error_mode) begin
      value_before = {i_err_minus, ERR_PAD_W'(0)};
      value_peak   = {i_err_zero, ERR_PAD_W'(0)};
      value_after  = {i_err_plus, ERR_PAD_W'(0)};
    end else begin
      value_before = i_mag2_before;
      value_peak   = i_mag2_peak;
      value_after  = i_mag2_after;
    end
    value_any = value_before | value_peak | value_after;
    root_in   = value_before << norm_shift_r;
    if (feed_r[1]) root_in = value_peak << norm_shift_r;
    if (feed_r[2]) root_in = value_after << norm_shift_r;
  end

  // One value is fed at a time, the next when its root is done. A trial
  // error is fed in one cycle, because it is taken without a root.
  logic feed_new_r;

  assign feed_last = feed_r[ROOT_TAGS-1] && (error_mode || root_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      feed_r     <= '0;
      feed_new_r <= 1'b0;
    end else begin
      feed_new_r <= 1'b0;
      if (step_r != FIT_ROOT || feed_last) begin
        feed_r <= '0;
      end else if (feed_r == '0) begin
        feed_r     <= ROOT_TAGS'(1);
        feed_new_r <= 1'b1;
      end else if (error_mode || root_done) begin
        feed_r     <= feed_r << 1;
        feed_new_r <= 1'b1;
      end
    end
  end

  tdv_align_root #(
      .VALUE_W(MAG2_W),
      .ROOT_W (ROOT_W)
  ) u_root (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_abort),
      .i_start(feed_new_r && !error_mode),
      .i_value(root_in),
      .o_done (root_done),
      .o_root (root)
  );

  always_ff @(posedge i_clk) begin
    for (int tag = 0; tag < ROOT_TAGS; tag++) begin
      if (feed_r[tag] && root_done) begin
        root_r[tag] <= root;
      end else if (error_mode && feed_r[tag]) begin
        root_r[tag] <= root_in[MAG2_W-1-:ROOT_W];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ratio diff / den
  // ---------------------------------------------------------------------------
  // From the magnitudes, delta_f = (c - a) / (2 (2b - a - c)). From the trial
  // errors, the vertex (a - c) / (4 (a + c - 2b)) of the trials half a sample
  // apart, and the same ratio over eight for the trials 1/16 apart. The second
  // vertex reaches 1/8 with abs(diff) up to den, so its diff mantissa takes the
  // sign bit above the 18-bit mantissa.
  logic signed [   FIT_DIFF_W-1:0] diff_r;
  logic signed [    FIT_DEN_W-1:0] den_r;
  logic        [         LZ_W-1:0] shift_r;
  logic                            fixed_r;
  logic        [RECIP_LATENCY-1:0] seed_pipe_r;
  logic        [       MANT_W-1:0] den_mant_r;
  logic signed [     SHARED_W-1:0] diff_mant_r;
  logic signed [       FRAC_W-1:0] ratio_r;
  logic signed [       FRAC_W-1:0] frac_r;
  logic signed [      MERGE_W-1:0] merged;
  logic        [    FIT_DEN_W-1:0] diff_abs;
  logic                            ratio_limited;
  logic signed [       FRAC_W-1:0] limit_high;
  logic signed [       FRAC_W-1:0] limit_low;
  logic signed [    ROUNDED_W-1:0] rounded;

  always_comb begin
    diff_abs = $unsigned(diff_r[FIT_DIFF_W-1] ? -FIT_DEN_W'(diff_r) : FIT_DEN_W'(diff_r));
    ratio_limited = refine_mode ?
        diff_abs >= $unsigned(den_r) : (diff_abs << 1) >= $unsigned(den_r);
    limit_high = refine_mode ? FINE_MAX : FRAC_MAX;
    limit_low = refine_mode ? FINE_MIN : FRAC_MIN;
    if (refine_mode) begin
      rounded = ROUNDED_W'((i_products.p0 + (SHARED_PROD_W'(1) <<< (FINE_ROUND_SHIFT - 1))) >>>
                           FINE_ROUND_SHIFT);
    end else begin
      rounded = ROUNDED_W'((i_products.p0 + (SHARED_PROD_W'(1) <<< (ROUND_SHIFT - 1))) >>>
                           ROUND_SHIFT);
    end
    merged = MERGE_W'(frac_r) + MERGE_W'(ratio_r);
  end

  assign o_recip_start = (step_r == FIT_SEED) && !fixed_r;
  assign o_recip_mant  = den_mant_r;

  // ---------------------------------------------------------------------------
  // Farrow coefficients from mu
  // ---------------------------------------------------------------------------
  logic signed [       TOTAL_W-1:0] total;
  logic signed [SHIFT_OFFSET_W-1:0] offset_r;
  logic        [          MU_W-1:0] mu_r;
  logic signed [        POLY_W-1:0] mu_ext;
  logic signed [        POLY_W-1:0] square_ext;
  logic signed [        POLY_W-1:0] poly_a_r;  // mu (mu - 1)
  logic signed [        POLY_W-1:0] poly_b_r;  // 1 - mu^2
  logic signed [        POLY_W-1:0] poly_c_r;  // mu (2 - mu)
  logic signed [        POLY_W-1:0] two_minus_r;
  logic signed [        POLY_W-1:0] one_plus_r;
  logic signed [           H_W-1:0] coef_r                   [FARROW_TAPS];

  always_comb begin
    total = $signed(TOTAL_W'(i_delay) << FRAC_W) + TOTAL_W'(frac_r) + trial_offset_r;
    mu_ext = $signed(POLY_W'(mu_r));
    square_ext = $signed(POLY_W'(i_products.p0 >>> MU_W));
  end

  // ---------------------------------------------------------------------------
  // Shared products
  // ---------------------------------------------------------------------------
  // Operands issued in one step are read as products two steps later: the
  // scale in ROUND, mu^2 in POLY, the four polynomial products in SIXTH and
  // COEF_A, and the two sixths in COEF.
  always_comb begin
    o_ops = '0;
    case (step_r)
      FIT_RECIP: begin
        o_ops.a0 = diff_mant_r;
        o_ops.b0 = $signed(SHARED_W'(i_recip));
      end
      FIT_TOTAL: begin
        o_ops.a0 = $signed(SHARED_W'(total[MU_W-1:0]));
        o_ops.b0 = $signed(SHARED_W'(total[MU_W-1:0]));
      end
      FIT_PROD: begin
        o_ops.a0 = poly_a_r;
        o_ops.b0 = two_minus_r;
        o_ops.a1 = poly_a_r;
        o_ops.b1 = one_plus_r;
      end
      FIT_PROD_B: begin
        o_ops.a0 = poly_b_r;
        o_ops.b0 = two_minus_r;
        o_ops.a1 = poly_c_r;
        o_ops.b1 = one_plus_r;
      end
      FIT_SIXTH: begin
        o_ops.a0 = POLY_W'(i_products.p0 >>> H_FRAC);
        o_ops.b0 = SHARED_W'(SIXTH);
        o_ops.a1 = POLY_W'(i_products.p1 >>> H_FRAC);
        o_ops.b1 = SHARED_W'(SIXTH);
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      step_r <= FIT_IDLE;
    end else begin
      case (step_r)
        FIT_IDLE: begin
          if (i_start) begin
            step_r <= (i_mode == FIT_MODE_COEF) ? FIT_TOTAL : FIT_NORM;
          end
        end
        FIT_ROOT: begin
          if (feed_last) begin
            step_r <= FIT_DIFF;
          end
        end
        FIT_NORM:   step_r <= FIT_ROOT;
        FIT_DIFF:   step_r <= FIT_CHECK;
        FIT_CHECK:  step_r <= FIT_SHIFT;
        FIT_SHIFT:  step_r <= FIT_SEED;
        FIT_SEED:   step_r <= FIT_RECIP;
        FIT_RECIP: begin
          if (seed_pipe_r[RECIP_LATENCY-1]) begin
            step_r <= FIT_SCALE;
          end
        end
        FIT_SCALE:  step_r <= FIT_ROUND;
        FIT_ROUND:  step_r <= FIT_MERGE;
        FIT_MERGE:  step_r <= FIT_TOTAL;
        FIT_TOTAL:  step_r <= FIT_SQUARE;
        FIT_SQUARE: step_r <= FIT_POLY;
        FIT_POLY:   step_r <= FIT_PROD;
        FIT_PROD:   step_r <= FIT_PROD_B;
        FIT_PROD_B: step_r <= FIT_SIXTH;
        FIT_SIXTH:  step_r <= FIT_COEF_A;
        FIT_COEF_A: step_r <= FIT_COEF;
        FIT_COEF:   step_r <= FIT_IDLE;
        default:    step_r <= FIT_IDLE;
      endcase
    end
  end

  // A clamped or zero delta still waits out the reciprocal, so the fit takes
  // the same number of cycles on every capture.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      seed_pipe_r <= '0;
    end else begin
      seed_pipe_r <= {seed_pipe_r[RECIP_LATENCY-2:0], step_r == FIT_SEED};
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    case (step_r)
      FIT_NORM: begin
        norm_shift_r <= leading_zeros(64'(value_any) << (64 - MAG2_W)) & ~LZ_W'(1);
      end
      FIT_DIFF: begin
        if (error_mode) begin
          diff_r <= $signed(FIT_DIFF_W'(root_r[0]) - FIT_DIFF_W'(root_r[2]));
          den_r <= $signed(
              (FIT_DEN_W'(root_r[0]) << 2) + (FIT_DEN_W'(root_r[2]) << 2) -
                            (FIT_DEN_W'(root_r[1]) << 3)
          );
        end else begin
          diff_r <= $signed(FIT_DIFF_W'(root_r[2]) - FIT_DIFF_W'(root_r[0]));
          den_r <= $signed(
              (FIT_DEN_W'(root_r[1]) << 2) - (FIT_DEN_W'(root_r[0]) << 1) -
                            (FIT_DEN_W'(root_r[2]) << 1)
          );
        end
      end
      FIT_CHECK: begin
        shift_r <= leading_zeros($unsigned(64'(den_r)) << (64 - FIT_DEN_W));
        fixed_r <= den_r <= 0 || ratio_limited;
        if (den_r <= 0) begin
          ratio_r <= '0;
        end else if (ratio_limited) begin
          ratio_r <= diff_r[FIT_DIFF_W-1] ? limit_low : limit_high;
        end
      end
      FIT_SHIFT: begin
        den_mant_r  <= MANT_W'($unsigned(den_r << shift_r) >> (FIT_DEN_W - MANT_W));
        diff_mant_r <= SHARED_W'((DIFF_SHIFT_W'(diff_r) <<< shift_r) >>> (FIT_DEN_W - MANT_W));
      end
      // The truncated mantissas can put the rounded ratio one step past its
      // limit, so it is saturated.
      FIT_ROUND: begin
        if (!fixed_r) begin
          if (rounded > ROUNDED_W'(limit_high)) begin
            ratio_r <= limit_high;
          end else if (rounded < ROUNDED_W'(limit_low)) begin
            ratio_r <= limit_low;
          end else begin
            ratio_r <= FRAC_W'(rounded);
          end
        end
      end
      FIT_MERGE: begin
        if (!error_mode) begin
          frac_r <= ratio_r;
        end else if (merged > MERGE_W'(FRAC_MAX)) begin
          frac_r <= FRAC_MAX;
        end else if (merged < MERGE_W'(FRAC_MIN)) begin
          frac_r <= FRAC_MIN;
        end else begin
          frac_r <= FRAC_W'(merged);
        end
      end
      FIT_TOTAL: begin
        offset_r <= SHIFT_OFFSET_W'(total >>> FRAC_W);
        mu_r     <= total[MU_W-1:0];
      end
      FIT_SQUARE: begin
        two_minus_r <= (POLY_ONE <<< 1) - mu_ext;
        one_plus_r  <= POLY_ONE + mu_ext;
      end
      FIT_POLY: begin
        poly_a_r <= square_ext - mu_ext;
        poly_b_r <= POLY_ONE - square_ext;
        poly_c_r <= (mu_ext <<< 1) - square_ext;
      end
      FIT_COEF_A: begin
        coef_r[1] <= H_W'(i_products.p0 >>> (H_FRAC + 1));
        coef_r[2] <= H_W'(i_products.p1 >>> (H_FRAC + 1));
      end
      FIT_COEF: begin
        coef_r[0] <= H_W'(i_products.p0 >>> SIXTH_FRAC);
        coef_r[3] <= H_W'(i_products.p1 >>> SIXTH_FRAC);
      end
      default: ;
    endcase
  end

  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      done_r <= 1'b0;
    end else begin
      done_r <= step_r == FIT_COEF;
    end
  end

  assign o_done   = done_r;
  assign o_frac   = frac_r;
  assign o_offset = offset_r;
  assign o_coef   = coef_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == FIT_IDLE);
  a_offset_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r |-> offset_r >= -1 && offset_r <= SHIFT_OFFSET_W'(NUM_LAGS - 1));
  a_trial_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> i_trial != 2'b10);
  a_vertex_trial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_mode == FIT_MODE_VERTEX |-> i_trial == -2'sd1 && i_fine);
  a_refine_trial :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_mode == FIT_MODE_REFINE |-> i_trial == '0);
  a_corr_coarse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && i_mode == FIT_MODE_CORR |-> !i_fine);
  a_ratio_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == FIT_MERGE |-> ratio_r >= limit_low && ratio_r <= limit_high);
  a_recip_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_recip_start |-> ##RECIP_LATENCY i_recip_valid);
  int coef_sum;

  always_comb begin
    coef_sum = 0;
    for (int tap = 0; tap < FARROW_TAPS; tap++) begin
      coef_sum += int'(coef_r[tap]);
    end
  end

  // The four coefficients sum to one within their rounding
  a_coef_sum_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_r |-> coef_sum >= (1 << H_FRAC) - 4 && coef_sum <= (1 << H_FRAC) + 4);
`endif

endmodule
