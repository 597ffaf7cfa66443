// =============================================================================
// tdv_tr_slot.sv : one TR lane, sample minus step times kernel
// =============================================================================
module tdv_tr_slot
  import tdv_pkg::*;
#(
    parameter  int STEP_W     = TR_STEP_W,
    localparam int STEP_SUM_W = STEP_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Step of the pass, a + jb, with a + b and b - a
    input logic signed [    STEP_W-1:0] i_step_i,
    input logic signed [STEP_SUM_W-1:0] i_step_sum,
    input logic signed [STEP_SUM_W-1:0] i_step_diff,

    // Kernel two cycles ahead of its sample
    input csample_t i_kernel,
    input csample_t i_sample,

    // Saturated difference, one cycle after the sample
    output csample_t o_result
);

  localparam int KERNEL_SUM_W = KERNEL_W + 1;
  localparam int PRODUCT_W = STEP_W + KERNEL_W + 1;
  localparam int SUM_W = PRODUCT_W;
  localparam int CORRECTION_W = SUM_W - KERNEL_FRAC;
  localparam int DIFF_W = CORRECTION_W + 1;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (KERNEL_FRAC - 1);
  localparam logic signed [DIFF_W-1:0] SAMPLE_MAX = DIFF_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [DIFF_W-1:0] SAMPLE_MIN = -DIFF_W'(1 << (SAMPLE_W - 1));

  function automatic sample_t sat_sample(input logic signed [DIFF_W-1:0] value);
    if (value > SAMPLE_MAX) begin
      return sample_t'(SAMPLE_MAX);
    end else if (value < SAMPLE_MIN) begin
      return sample_t'(SAMPLE_MIN);
    end
    return sample_t'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Kernel sum
  // ---------------------------------------------------------------------------
  logic signed [KERNEL_SUM_W-1:0] kernel_sum_r;
  logic signed [    KERNEL_W-1:0] kernel_i_r;
  logic signed [    KERNEL_W-1:0] kernel_q_r;

  always_ff @(posedge i_clk) begin
    kernel_sum_r <= KERNEL_SUM_W'(i_kernel.i) + KERNEL_SUM_W'(i_kernel.q);
    kernel_i_r   <= i_kernel.i;
    kernel_q_r   <= i_kernel.q;
  end

  // ---------------------------------------------------------------------------
  // Step times kernel
  // ---------------------------------------------------------------------------
  // The complex product takes three multipliers. With step a + jb and kernel
  // c + jd, the real part is a(c + d) - d(a + b) and the imaginary part is
  // a(c + d) + c(b - a). Both are exact in SUM_W bits, so wrapping in the sum
  // below is harmless.
  logic signed [PRODUCT_W-1:0] product_shared_r;
  logic signed [PRODUCT_W-1:0] product_real_r;
  logic signed [PRODUCT_W-1:0] product_imag_r;

  always_ff @(posedge i_clk) begin
    product_shared_r <= PRODUCT_W'(i_step_i) * PRODUCT_W'(kernel_sum_r);
    product_real_r   <= PRODUCT_W'(i_step_sum) * PRODUCT_W'(kernel_q_r);
    product_imag_r   <= PRODUCT_W'(i_step_diff) * PRODUCT_W'(kernel_i_r);
  end

  // ---------------------------------------------------------------------------
  // Complex sum and rounding
  // ---------------------------------------------------------------------------
  logic signed [       SUM_W-1:0] sum_i;
  logic signed [       SUM_W-1:0] sum_q;
  logic signed [CORRECTION_W-1:0] correction_i_r;
  logic signed [CORRECTION_W-1:0] correction_q_r;
  csample_t                       sample_r;

  assign sum_i = product_shared_r - product_real_r + ROUND_HALF;
  assign sum_q = product_shared_r + product_imag_r + ROUND_HALF;

  always_ff @(posedge i_clk) begin
    correction_i_r <= CORRECTION_W'(sum_i >>> KERNEL_FRAC);
    correction_q_r <= CORRECTION_W'(sum_q >>> KERNEL_FRAC);
    sample_r       <= i_sample;
  end

  // ---------------------------------------------------------------------------
  // Subtract and saturate
  // ---------------------------------------------------------------------------
  logic signed [DIFF_W-1:0] diff_i;
  logic signed [DIFF_W-1:0] diff_q;

  assign diff_i     = DIFF_W'(sample_r.i) - DIFF_W'(correction_i_r);
  assign diff_q     = DIFF_W'(sample_r.q) - DIFF_W'(correction_q_r);
  assign o_result.i = sat_sample(diff_i);
  assign o_result.q = sat_sample(diff_q);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Four-multiplier reference of the complex product, checked whenever the
  // step, its sum and its difference agree
  logic signed [  STEP_W-1:0] check_step_i_r;
  logic signed [  STEP_W-1:0] check_step_q_r;
  logic signed [KERNEL_W-1:0] check_kernel_i_r;
  logic signed [KERNEL_W-1:0] check_kernel_q_r;
  logic                       check_r;
  logic signed [   SUM_W-1:0] reference_i;
  logic signed [   SUM_W-1:0] reference_q;

  always_ff @(posedge i_clk) begin
    check_step_i_r <= i_step_i;
    check_step_q_r <= STEP_W'(i_step_sum - STEP_SUM_W'(i_step_i));
    check_kernel_i_r <= kernel_i_r;
    check_kernel_q_r <= kernel_q_r;
    check_r <= !$isunknown(
        {i_step_i, i_step_sum, i_step_diff, kernel_i_r, kernel_q_r}
    ) && (i_step_diff == i_step_sum - STEP_SUM_W'(i_step_i) - STEP_SUM_W'(i_step_i));
  end

  assign reference_i = SUM_W'(check_step_i_r) * SUM_W'(check_kernel_i_r) -
      SUM_W'(check_step_q_r) * SUM_W'(check_kernel_q_r);
  assign reference_q = SUM_W'(check_step_i_r) * SUM_W'(check_kernel_q_r) +
      SUM_W'(check_step_q_r) * SUM_W'(check_kernel_i_r);

  a_product_real :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_r |-> product_shared_r - product_real_r == reference_i);
  a_product_imag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      check_r |-> product_shared_r + product_imag_r == reference_q);
`endif

endmodule
