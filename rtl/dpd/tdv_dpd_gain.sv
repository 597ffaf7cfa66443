// =============================================================================
// tdv_dpd_gain.sv : predistorter gain stage on the shared PWL gain
// =============================================================================
module tdv_dpd_gain
  import tdv_pkg::*;
#(
    parameter int NUM_BANKS = 2,
    parameter int LATENCY   = 28
) (
    input  logic                                                  i_clk,
    input  logic                                                  i_rst_n,
    input  logic                                                  i_enable,
    input  logic signed [        DPD_INT_W-1:0]                   i_v_i,
    input  logic signed [        DPD_INT_W-1:0]                   i_v_q,
    input  logic        [$clog2(NUM_BANKS)-1:0]                   i_bank,
    input  ccoef_t      [        NUM_BANKS-1:0][   NUM_KNOTS-1:0] i_knots,
    input  logic        [        NUM_BANKS-1:0][KNOT_SCALE_W-1:0] i_scale,
    output logic signed [        DPD_INT_W-1:0]                   o_w_i,
    output logic signed [        DPD_INT_W-1:0]                   o_w_q
);

  localparam int GAIN_LATENCY = 28;

  // ---------------------------------------------------------------------------
  // Shared gain stage
  // ---------------------------------------------------------------------------
  // Only w is used here. The regression reads the other outputs.
  cint_t v;
  cint_t w;

  assign v.i = i_v_i;
  assign v.q = i_v_q;

  /* verilator lint_off PINCONNECTEMPTY */
  tdv_pwl_gain #(
      .NUM_BANKS(NUM_BANKS)
  ) u_gain (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_enable),
      .i_v       (v),
      .i_bank    (i_bank),
      .i_knots   (i_knots),
      .i_scale   (i_scale),
      .o_root    (),
      .o_position(),
      .o_segment (),
      .o_fraction(),
      .o_delta_i (),
      .o_delta_q (),
      .o_gain    (),
      .o_w       (w)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign o_w_i = w.i;
  assign o_w_q = w.q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == GAIN_LATENCY)
    else $error("tdv_dpd_gain: LATENCY must be %0d", GAIN_LATENCY);
  end
`endif

endmodule
