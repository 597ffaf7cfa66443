// =============================================================================
// tdv_align_fit.sv : parabolic delay fit and Farrow coefficients
// =============================================================================
module tdv_align_fit
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_start,
    input  logic         [         LAG_W-1:0] i_delay,
    input  logic         [        MAG2_W-1:0] i_mag2_before,
    input  logic         [        MAG2_W-1:0] i_mag2_peak,
    input  logic         [        MAG2_W-1:0] i_mag2_after,
    output logic                              o_done,
    output logic signed  [        FRAC_W-1:0] o_frac,
    output logic signed  [SHIFT_OFFSET_W-1:0] o_offset,
    output farrow_coef_t                      o_coef
);

  typedef enum logic [3:0] {
    FIT_IDLE   = 4'd0,
    FIT_ROOT   = 4'd1,
    FIT_DIFF   = 4'd2,
    FIT_CHECK  = 4'd3,
    FIT_SHIFT  = 4'd4,
    FIT_RECIP  = 4'd5,
    FIT_SCALE  = 4'd6,
    FIT_ROUND  = 4'd7,
    FIT_TOTAL  = 4'd8,
    FIT_SQUARE = 4'd9,
    FIT_POLY   = 4'd10,
    FIT_PROD   = 4'd11,
    FIT_SIXTH  = 4'd12,
    FIT_COEF   = 4'd13,
    FIT_SEED   = 4'd14,
    FIT_NORM   = 4'd15
  } fit_step_e;

  localparam int ROOT_TAGS = 3;
  localparam int SCALE_W = 2 * MANT_W + 1;
  localparam int TOTAL_W = LAG_W + FRAC_W + 2;
  localparam int POLY_PROD_W = 2 * POLY_W;
  localparam int SIXTH_PROD_W = POLY_W + SIXTH_W + 1;
  localparam logic signed [FRAC_W-1:0] FRAC_MAX = FRAC_W'(32767);
  localparam logic signed [FRAC_W-1:0] FRAC_MIN = FRAC_W'(-32768);
  localparam logic signed [POLY_W-1:0] POLY_ONE = POLY_W'(1) << H_FRAC;

  fit_step_e                 step_r;

  // ---------------------------------------------------------------------------
  // Square roots of the three magnitudes
  // ---------------------------------------------------------------------------
  // The three magnitudes share an even left shift that brings the largest to
  // the top of the root input, so the integer roots keep full precision even
  // for a short correlation. delta depends only on their ratios.
  logic      [     LZ_W-1:0] norm_shift_r;
  logic      [   MAG2_W-1:0] mag2_any;
  logic      [   MAG2_W-1:0] root_in;
  logic      [   ROOT_W-1:0] root;
  logic      [ROOT_TAGS-1:0] feed_r;
  logic      [ROOT_TAGS-1:0] root_tag_r   [   ROOT_W];
  logic      [   ROOT_W-1:0] root_r       [ROOT_TAGS];

  always_comb begin
    mag2_any = i_mag2_before | i_mag2_peak | i_mag2_after;
    root_in  = i_mag2_before << norm_shift_r;
    if (feed_r[1]) root_in = i_mag2_peak << norm_shift_r;
    if (feed_r[2]) root_in = i_mag2_after << norm_shift_r;
  end

  tdv_isqrt #(
      .VALUE_W(MAG2_W),
      .ROOT_W (ROOT_W)
  ) u_isqrt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(1'b1),
      .i_value (root_in),
      .o_root  (root)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_r <= '0;
      for (int stage = 0; stage < ROOT_W; stage++) begin
        root_tag_r[stage] <= '0;
      end
    end else begin
      feed_r        <= {feed_r[ROOT_TAGS-2:0], step_r == FIT_NORM};
      root_tag_r[0] <= feed_r;
      for (int stage = 1; stage < ROOT_W; stage++) begin
        root_tag_r[stage] <= root_tag_r[stage-1];
      end
    end
  end

  // The isqrt output of a value fed in cycle k is read in cycle k + ROOT_W.
  always_ff @(posedge i_clk) begin
    for (int tag = 0; tag < ROOT_TAGS; tag++) begin
      if (root_tag_r[ROOT_W-1][tag]) begin
        root_r[tag] <= root;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // delta = (c - a) / (2 (2b - a - c))
  // ---------------------------------------------------------------------------
  logic signed [   FIT_DIFF_W-1:0] diff_r;
  logic signed [    FIT_DEN_W-1:0] den_r;
  logic        [         LZ_W-1:0] shift_r;
  logic                            fixed_r;
  logic        [RECIP_LATENCY-1:0] seed_pipe_r;
  logic        [       MANT_W-1:0] den_mant_r;
  logic signed [       MANT_W-1:0] diff_mant_r;
  logic signed [      SCALE_W-1:0] scaled_r;
  logic signed [       FRAC_W-1:0] frac_r;
  logic signed [    FIT_DEN_W-1:0] diff_twice;
  logic        [    FIT_DEN_W-1:0] diff_abs_twice;
  logic                            recip_valid;
  logic        [       MANT_W-1:0] recip;

  always_comb begin
    diff_twice     = FIT_DEN_W'(diff_r) <<< 1;
    diff_abs_twice = $unsigned(diff_twice[FIT_DEN_W-1] ? -diff_twice : diff_twice);
  end

  tdv_align_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_r == FIT_SEED && !fixed_r),
      .i_mant (den_mant_r),
      .o_valid(recip_valid),
      .o_recip(recip)
  );

  // ---------------------------------------------------------------------------
  // Farrow coefficients from mu
  // ---------------------------------------------------------------------------
  logic signed [       TOTAL_W-1:0] total;
  logic signed [SHIFT_OFFSET_W-1:0] offset_r;
  logic        [          MU_W-1:0] mu_r;
  logic        [        2*MU_W-1:0] mu_square_r;
  logic signed [        POLY_W-1:0] mu_ext;
  logic signed [        POLY_W-1:0] square_ext;
  logic signed [        POLY_W-1:0] poly_a_r;  // mu (mu - 1)
  logic signed [        POLY_W-1:0] poly_b_r;  // 1 - mu^2
  logic signed [        POLY_W-1:0] poly_c_r;  // mu (2 - mu)
  logic signed [        POLY_W-1:0] two_minus_r;
  logic signed [        POLY_W-1:0] one_plus_r;
  logic signed [   POLY_PROD_W-1:0] prod_m1_r;
  logic signed [   POLY_PROD_W-1:0] prod_0_r;
  logic signed [   POLY_PROD_W-1:0] prod_1_r;
  logic signed [   POLY_PROD_W-1:0] prod_2_r;
  logic signed [  SIXTH_PROD_W-1:0] sixth_m1_r;
  logic signed [  SIXTH_PROD_W-1:0] sixth_2_r;
  logic signed [           H_W-1:0] coef_r                   [FARROW_TAPS];

  always_comb begin
    total      = $signed(TOTAL_W'(i_delay) << FRAC_W) + TOTAL_W'(frac_r);
    mu_ext     = $signed(POLY_W'(mu_r));
    square_ext = $signed(POLY_W'(mu_square_r >> MU_W));
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= FIT_IDLE;
    end else begin
      case (step_r)
        FIT_IDLE: begin
          if (i_start) begin
            step_r <= FIT_NORM;
          end
        end
        FIT_ROOT: begin
          if (root_tag_r[ROOT_W-1][ROOT_TAGS-1]) begin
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
        FIT_ROUND:  step_r <= FIT_TOTAL;
        FIT_TOTAL:  step_r <= FIT_SQUARE;
        FIT_SQUARE: step_r <= FIT_POLY;
        FIT_POLY:   step_r <= FIT_PROD;
        FIT_PROD:   step_r <= FIT_SIXTH;
        FIT_SIXTH:  step_r <= FIT_COEF;
        FIT_COEF:   step_r <= FIT_IDLE;
        default:    step_r <= FIT_IDLE;
      endcase
    end
  end

  // A clamped or zero delta still waits out the reciprocal, so the fit takes
  // the same number of cycles on every capture.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
        norm_shift_r <= leading_zeros(64'(mag2_any) << (64 - MAG2_W)) & ~LZ_W'(1);
      end
      FIT_DIFF: begin
        diff_r <= $signed(FIT_DIFF_W'(root_r[2]) - FIT_DIFF_W'(root_r[0]));
        den_r <= $signed(
            (FIT_DEN_W'(root_r[1]) << 2) - (FIT_DEN_W'(root_r[0]) << 1) -
                          (FIT_DEN_W'(root_r[2]) << 1)
        );
      end
      FIT_CHECK: begin
        shift_r <= leading_zeros($unsigned(64'(den_r)) << (64 - FIT_DEN_W));
        fixed_r <= den_r <= 0 || diff_abs_twice >= $unsigned(den_r);
        if (den_r <= 0) begin
          frac_r <= '0;
        end else if (diff_abs_twice >= $unsigned(den_r)) begin
          frac_r <= diff_r[FIT_DIFF_W-1] ? FRAC_MIN : FRAC_MAX;
        end
      end
      FIT_SHIFT: begin
        den_mant_r  <= MANT_W'($unsigned(den_r << shift_r) >> (FIT_DEN_W - MANT_W));
        diff_mant_r <= MANT_W'((FIT_DEN_W'(diff_r) <<< shift_r) >>> (FIT_DEN_W - MANT_W));
      end
      FIT_SCALE: begin
        scaled_r <= SCALE_W'(diff_mant_r) * SCALE_W'($signed({1'b0, recip}));
      end
      FIT_ROUND: begin
        if (!fixed_r) begin
          frac_r <= FRAC_W'((scaled_r + (SCALE_W'(1) <<< (MANT_W - 1))) >>> MANT_W);
        end
      end
      FIT_TOTAL: begin
        offset_r <= SHIFT_OFFSET_W'(total >>> FRAC_W);
        mu_r     <= total[MU_W-1:0];
      end
      FIT_SQUARE: begin
        mu_square_r <= (2 * MU_W)'(mu_r) * (2 * MU_W)'(mu_r);
        two_minus_r <= (POLY_ONE <<< 1) - mu_ext;
        one_plus_r  <= POLY_ONE + mu_ext;
      end
      FIT_POLY: begin
        poly_a_r <= square_ext - mu_ext;
        poly_b_r <= POLY_ONE - square_ext;
        poly_c_r <= (mu_ext <<< 1) - square_ext;
      end
      FIT_PROD: begin
        prod_m1_r <= POLY_PROD_W'(poly_a_r) * POLY_PROD_W'(two_minus_r);
        prod_2_r  <= POLY_PROD_W'(poly_a_r) * POLY_PROD_W'(one_plus_r);
        prod_0_r  <= POLY_PROD_W'(poly_b_r) * POLY_PROD_W'(two_minus_r);
        prod_1_r  <= POLY_PROD_W'(poly_c_r) * POLY_PROD_W'(one_plus_r);
      end
      FIT_SIXTH: begin
        sixth_m1_r <= SIXTH_PROD_W'(POLY_W'(prod_m1_r >>> H_FRAC)) * SIXTH_PROD_W'(SIXTH);
        sixth_2_r  <= SIXTH_PROD_W'(POLY_W'(prod_2_r >>> H_FRAC)) * SIXTH_PROD_W'(SIXTH);
      end
      FIT_COEF: begin
        coef_r[0] <= H_W'(sixth_m1_r >>> SIXTH_FRAC);
        coef_r[1] <= H_W'(prod_0_r >>> (H_FRAC + 1));
        coef_r[2] <= H_W'(prod_1_r >>> (H_FRAC + 1));
        coef_r[3] <= H_W'(sixth_2_r >>> SIXTH_FRAC);
      end
      default: ;
    endcase
  end

  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
  a_recip_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r == FIT_SEED && !fixed_r |-> ##RECIP_LATENCY recip_valid);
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
