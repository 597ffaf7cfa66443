// =============================================================================
// tdv_align_solve.sv : delay fit and gain solution on shared arithmetic
// =============================================================================
module tdv_align_solve
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_abort,
    input  logic                              i_gain_solving,
    input  logic                              i_fit_start,
    input  fit_mode_e                         i_fit_mode,
    input  logic signed  [               1:0] i_fit_trial,
    input  logic                              i_fit_fine,
    input  logic         [         LAG_W-1:0] i_delay,
    input  logic         [        MAG2_W-1:0] i_mag2_before,
    input  logic         [        MAG2_W-1:0] i_mag2_peak,
    input  logic         [        MAG2_W-1:0] i_mag2_after,
    input  logic         [          EP_W-1:0] i_err_minus,
    input  logic         [          EP_W-1:0] i_err_zero,
    input  logic         [          EP_W-1:0] i_err_plus,
    output logic                              o_fit_done,
    output logic signed  [        FRAC_W-1:0] o_frac,
    output logic signed  [SHIFT_OFFSET_W-1:0] o_offset,
    output farrow_coef_t                      o_coef,
    input  logic                              i_gain_start,
    input  logic signed  [     NUM_ACC_W-1:0] i_num_i,
    input  logic signed  [     NUM_ACC_W-1:0] i_num_q,
    input  logic         [          EP_W-1:0] i_den,
    output logic                              o_gain_done,
    output cgain_t                            o_gain,
    output logic signed  [         INV_W-1:0] o_inv_i,
    output logic signed  [         INV_W-1:0] o_inv_q,
    output logic         [      ZSHIFT_W-1:0] o_z_shift
);

  logic                       fit_recip_start;
  logic          [MANT_W-1:0] fit_recip_mant;
  mul_ops_t                   fit_ops;
  logic                       gain_recip_start;
  logic          [MANT_W-1:0] gain_recip_mant;
  mul_ops_t                   gain_ops;
  logic                       recip_valid;
  logic          [MANT_W-1:0] recip;
  mul_products_t              products;

  // ---------------------------------------------------------------------------
  // Delay fit and Farrow coefficients
  // ---------------------------------------------------------------------------
  tdv_align_fit u_fit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_start      (i_fit_start),
      .i_mode       (i_fit_mode),
      .i_trial      (i_fit_trial),
      .i_fine       (i_fit_fine),
      .i_delay      (i_delay),
      .i_mag2_before(i_mag2_before),
      .i_mag2_peak  (i_mag2_peak),
      .i_mag2_after (i_mag2_after),
      .i_err_minus  (i_err_minus),
      .i_err_zero   (i_err_zero),
      .i_err_plus   (i_err_plus),
      .o_recip_start(fit_recip_start),
      .o_recip_mant (fit_recip_mant),
      .i_recip_valid(recip_valid),
      .i_recip      (recip),
      .o_ops        (fit_ops),
      .i_products   (products),
      .o_done       (o_fit_done),
      .o_frac       (o_frac),
      .o_offset     (o_offset),
      .o_coef       (o_coef)
  );

  // ---------------------------------------------------------------------------
  // Gain solution
  // ---------------------------------------------------------------------------
  tdv_align_gain u_gain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (i_abort),
      .i_start      (i_gain_start),
      .i_num_i      (i_num_i),
      .i_num_q      (i_num_q),
      .i_den        (i_den),
      .o_recip_start(gain_recip_start),
      .o_recip_mant (gain_recip_mant),
      .i_recip_valid(recip_valid),
      .i_recip      (recip),
      .o_ops        (gain_ops),
      .i_products   (products),
      .o_done       (o_gain_done),
      .o_gain       (o_gain),
      .o_inv_i      (o_inv_i),
      .o_inv_q      (o_inv_q),
      .o_z_shift    (o_z_shift)
  );

  // ---------------------------------------------------------------------------
  // Shared reciprocal and products
  // ---------------------------------------------------------------------------
  // The fit and the gain solution never run at once, so the gain solution
  // takes the unit only while the sequence is in its state.
  tdv_align_recip u_recip (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_abort),
      .i_valid(i_gain_solving ? gain_recip_start : fit_recip_start),
      .i_mant (i_gain_solving ? gain_recip_mant : fit_recip_mant),
      .o_valid(recip_valid),
      .o_recip(recip)
  );

  tdv_align_mul u_mul (
      .i_clk     (i_clk),
      .i_ops     (i_gain_solving ? gain_ops : fit_ops),
      .o_products(products)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_shared_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_gain_solving ? fit_recip_start : gain_recip_start));
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_fit_start && i_gain_start));
`endif

endmodule
