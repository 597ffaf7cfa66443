// =============================================================================
// tdv_hb_coef_short_pkg.sv : shorter half-band stages for a second test build
// =============================================================================
// The package takes the name of the generated one, which it replaces in the
// second interpolator build.
/* verilator lint_off DECLFILENAME */
package tdv_hb_coef_pkg;

  import tdv_pkg::HB_COEF_W;

  localparam int HB_STAGES = 3;
  localparam int HB_HALF_MAX = 5;

  typedef logic signed [HB_COEF_W-1:0] hb_coef_t;
  typedef hb_coef_t hb_half_t[HB_HALF_MAX];

  // Stage 1, g_0 to g_4
  localparam int HB1_TAPS = 10;
  localparam hb_half_t HB1_COEF = '{191, -1461, 6096, -19598, 80308};

  // Stage 2, g_0 to g_2
  localparam int HB2_TAPS = 6;
  localparam hb_half_t HB2_COEF = '{1759, -13434, 77211, 0, 0};

  // Stage 3, g_0 to g_2
  localparam int HB3_TAPS = 6;
  localparam hb_half_t HB3_COEF = '{1589, -12956, 76903, 0, 0};

endpackage
/* verilator lint_on DECLFILENAME */
