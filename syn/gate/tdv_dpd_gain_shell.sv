// =============================================================================
// tdv_dpd_gain_shell.sv : DPD gain netlist behind the RTL ports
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

  // ---------------------------------------------------------------------------
  // Synthesized parameters
  // ---------------------------------------------------------------------------
  // The netlist holds the module's default parameters only.
  if (NUM_BANKS != 2 || LATENCY != 28) begin : g_parameters
    $error("tdv_dpd_gain netlist: synthesized for NUM_BANKS 2 and LATENCY 28");
  end

  tdv_dpd_gain_netlist u_netlist (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_v_i   (i_v_i),
      .i_v_q   (i_v_q),
      .i_bank  (i_bank),
      .i_knots (i_knots),
      .i_scale (i_scale),
      .o_w_i   (o_w_i),
      .o_w_q   (o_w_q)
  );

endmodule
