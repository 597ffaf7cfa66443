// =============================================================================
// tdv_solver_scale.sv : normalize a dot product and scale by 1/L_jj
// =============================================================================
module tdv_solver_scale
  import tdv_solver_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_valid,
    input  cacc_t                        i_sum,
    input  exp_t                         i_exp,
    input  rfloat_t                      i_scale,
    input  dest_t                        i_dest,
    output logic                         o_valid,
    output dest_t                        o_dest,
    output cmant_t                       o_fixed,
    output cfloat_t                      o_float,
    // Shared multiplier
    output logic                         o_mult_start,
    output logic signed [ MULT_IN_W-1:0] o_mult_a,
    output logic signed [ MULT_IN_W-1:0] o_mult_b,
    input  logic signed [MULT_OUT_W-1:0] i_mult_product
);

  localparam int MULT_LATENCY = 5;
  localparam int PART_GAP = 2;
  localparam int TAG_DELAY = MULT_LATENCY + PART_GAP;
  localparam int LZ_W = 7;
  localparam int ROUND_W = MULT_OUT_W + 2;

  typedef logic signed [MULT_OUT_W-1:0] product_t;

  // Redundant sign bits above the leading significant bit. The bits that
  // differ from the sign sit at the top of a wider word above a stop bit, and
  // the count is found by halving, so it takes seven select levels instead of
  // a chain the length of the word.
  localparam int SEARCH_W = 2 ** LZ_W;

  function automatic logic [LZ_W-1:0] sign_run(input logic signed [MULT_OUT_W-1:0] value,
                                               input int width);
    logic [SEARCH_W-1:0] search;
    logic [SEARCH_W-1:0] top;
    logic [    LZ_W-1:0] count;
    search = '0;
    for (int bit_index = 0; bit_index < MULT_OUT_W - 1; bit_index++) begin
      if (bit_index < width - 1) begin
        search[SEARCH_W-width+1+bit_index] = value[bit_index] ^ value[width-1];
      end
    end
    search[SEARCH_W-width] = 1'b1;
    count = '0;
    for (int level = LZ_W - 1; level >= 0; level--) begin
      top = ~({SEARCH_W{1'b1}} >> (2 ** level));
      if ((search & top) == '0) begin
        count[level] = 1'b1;
        search       = search << (2 ** level);
      end
    end
    return count;
  endfunction

  function automatic logic [LZ_W-1:0] min_run(input logic [LZ_W-1:0] a, input logic [LZ_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // Normalize: count
  // ---------------------------------------------------------------------------
  logic               count_valid_r;
  dest_t              count_dest_r;
  exp_t               count_exp_r;
  rfloat_t            count_scale_r;
  cacc_t              count_sum_r;
  logic    [LZ_W-1:0] count_lz_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
    end else begin
      count_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    count_dest_r <= i_dest;
    count_exp_r <= i_exp;
    count_scale_r <= i_scale;
    count_sum_r <= i_sum;
    count_lz_r <= min_run(
        sign_run(MULT_OUT_W'(i_sum.i), ACC_W), sign_run(MULT_OUT_W'(i_sum.q), ACC_W)
    );
  end

  // ---------------------------------------------------------------------------
  // Normalize: shift
  // ---------------------------------------------------------------------------
  logic                      norm_valid_r;
  dest_t                     norm_dest_r;
  logic signed [RMANT_W-1:0] norm_rmant_r;
  cmant_t                    norm_mant_r;
  exp_t                      norm_exp_r;
  logic                      norm_zero_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else begin
      norm_valid_r <= count_valid_r;
    end
  end

  // Held until the imaginary part has started
  always_ff @(posedge i_clk) begin
    if (count_valid_r) begin
      norm_dest_r <= count_dest_r;
      norm_rmant_r <= count_scale_r.mant;
      norm_mant_r.i <= MANT_W'((count_sum_r.i <<< count_lz_r) >>> (ACC_W - MANT_W));
      norm_mant_r.q <= MANT_W'((count_sum_r.q <<< count_lz_r) >>> (ACC_W - MANT_W));
      norm_exp_r    <= count_exp_r + exp_t'(ACC_W - MANT_W - ACC_FRAC + MANT_FRAC)
                       - exp_t'(count_lz_r) + count_scale_r.exp;
      norm_zero_r <= (count_sum_r.i == '0) && (count_sum_r.q == '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Scale by the reciprocal pivot
  // ---------------------------------------------------------------------------
  // Results are at least four cycles apart. The shared multiplier takes two
  // cycles a product, so the real part starts first and the imaginary part
  // two cycles later, from the same held registers.
  logic     second_r [PART_GAP];
  product_t prod_i_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < PART_GAP; stage++) second_r[stage] <= 1'b0;
    end else begin
      second_r[0] <= norm_valid_r;
      for (int stage = 1; stage < PART_GAP; stage++) second_r[stage] <= second_r[stage-1];
    end
  end

  assign o_mult_start = norm_valid_r || second_r[PART_GAP-1];
  assign o_mult_a     = MULT_IN_W'(norm_valid_r ? norm_mant_r.i : norm_mant_r.q);
  assign o_mult_b     = MULT_IN_W'(norm_rmant_r);

  logic  mult_valid_r[TAG_DELAY];
  dest_t mult_tag_r  [TAG_DELAY];
  exp_t  mult_exp_r  [TAG_DELAY];
  logic  mult_zero_r [TAG_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < TAG_DELAY; stage++) mult_valid_r[stage] <= 1'b0;
    end else begin
      mult_valid_r[0] <= norm_valid_r;
      for (int stage = 1; stage < TAG_DELAY; stage++) mult_valid_r[stage] <= mult_valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    mult_tag_r[0]  <= norm_dest_r;
    mult_exp_r[0]  <= norm_exp_r;
    mult_zero_r[0] <= norm_zero_r;
    for (int stage = 1; stage < TAG_DELAY; stage++) begin
      mult_tag_r[stage]  <= mult_tag_r[stage-1];
      mult_exp_r[stage]  <= mult_exp_r[stage-1];
      mult_zero_r[stage] <= mult_zero_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Output: count
  // ---------------------------------------------------------------------------
  logic                post_valid_r;
  dest_t               post_tag_r;
  product_t            post_i_r;
  product_t            post_q_r;
  exp_t                post_exp_r;
  logic                post_zero_r;
  logic     [LZ_W-1:0] post_lz_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      post_valid_r <= 1'b0;
    end else begin
      post_valid_r <= mult_valid_r[TAG_DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (mult_valid_r[MULT_LATENCY-1]) prod_i_r <= i_mult_product;
  end

  always_ff @(posedge i_clk) begin
    post_tag_r  <= mult_tag_r[TAG_DELAY-1];
    post_i_r    <= prod_i_r;
    post_q_r    <= i_mult_product;
    post_exp_r  <= mult_exp_r[TAG_DELAY-1];
    post_zero_r <= mult_zero_r[TAG_DELAY-1];
    post_lz_r   <= min_run(sign_run(prod_i_r, MULT_OUT_W), sign_run(i_mult_product, MULT_OUT_W));
  end

  // ---------------------------------------------------------------------------
  // Output: round to the fixed and floating formats
  // ---------------------------------------------------------------------------
  // Fixed: value = product x 2^(exp - 2 MANT_FRAC), kept with MANT_FRAC bits.
  // Float: the product is renormalized and rounded to MANT_W bits.
  localparam int FLOAT_DROP = MULT_OUT_W - MANT_W;
  localparam logic signed [MANT_W-1:0] MANT_POS = {1'b0, {(MANT_W - 1) {1'b1}}};
  localparam logic signed [MANT_W-1:0] MANT_NEG = -(2 ** (MANT_W - 1));

  typedef logic signed [ROUND_W-1:0] round_t;
  typedef logic signed [MANT_W+1:0] float_round_t;

  // The shifts are registered ahead of the rounding adders for timing. The
  // fixed value keeps one bit below its last place for rounding.
  function automatic round_t shift_fixed(input product_t value, input exp_t exp);
    exp_t right;
    right = exp_t'(MANT_FRAC) - exp;
    if (right < 1) return value[MULT_OUT_W-1] ? round_t'(MANT_NEG) <<< 1 : round_t'(MANT_POS) <<< 1;
    if (right > exp_t'(MULT_OUT_W)) return '0;
    return ROUND_W'(value) >>> (right - 1);
  endfunction

  function automatic mant_t round_fixed(input round_t shifted);
    round_t rounded;
    rounded = (shifted + 1) >>> 1;
    if (rounded > ROUND_W'(MANT_POS)) return MANT_POS;
    if (rounded < ROUND_W'(MANT_NEG)) return MANT_NEG;
    return MANT_W'(rounded);
  endfunction

  function automatic float_round_t shift_float(input product_t value, input logic [LZ_W-1:0] lz);
    product_t shifted;
    shifted = value <<< lz;
    return (MANT_W + 2)'(shifted >>> (FLOAT_DROP - 1));
  endfunction

  function automatic mant_t round_float(input float_round_t shifted);
    float_round_t rounded;
    rounded = (shifted + 1) >>> 1;
    if (rounded > (MANT_W + 2)'(MANT_POS)) return MANT_POS;
    return MANT_W'(rounded);
  endfunction

  logic         shift_valid_r;
  dest_t        shift_tag_r;
  logic         shift_zero_r;
  exp_t         shift_exp_r;
  round_t       shift_fixed_i_r;
  round_t       shift_fixed_q_r;
  float_round_t shift_float_i_r;
  float_round_t shift_float_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shift_valid_r <= 1'b0;
    end else begin
      shift_valid_r <= post_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    shift_tag_r <= post_tag_r;
    shift_zero_r <= post_zero_r;
    shift_exp_r     <= post_exp_r + exp_t'(MULT_OUT_W - MANT_W - 2 * MANT_FRAC + MANT_FRAC)
                       - exp_t'(post_lz_r);
    shift_fixed_i_r <= shift_fixed(post_i_r, post_exp_r);
    shift_fixed_q_r <= shift_fixed(post_q_r, post_exp_r);
    shift_float_i_r <= shift_float(post_i_r, post_lz_r);
    shift_float_q_r <= shift_float(post_q_r, post_lz_r);
  end

  logic    out_valid_r;
  dest_t   out_tag_r;
  cmant_t  out_fixed_r;
  cfloat_t out_float_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= shift_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_tag_r <= shift_tag_r;
    if (shift_zero_r) begin
      out_fixed_r      <= '0;
      out_float_r.mant <= '0;
      out_float_r.exp  <= EXP_MIN;
    end else begin
      out_fixed_r.i      <= round_fixed(shift_fixed_i_r);
      out_fixed_r.q      <= round_fixed(shift_fixed_q_r);
      out_float_r.mant.i <= round_float(shift_float_i_r);
      out_float_r.mant.q <= round_float(shift_float_q_r);
      out_float_r.exp    <= shift_exp_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_dest  = out_tag_r;
  assign o_fixed = out_fixed_r;
  assign o_float = out_float_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
  a_four_cycle_results :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid ##1 !i_valid ##1 !i_valid);
  a_scale_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_scale.mant > 0));
`endif

endmodule
