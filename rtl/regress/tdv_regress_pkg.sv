// =============================================================================
// tdv_regress_pkg.sv : regression accumulator types and formats
// =============================================================================
package tdv_regress_pkg;

  import tdv_pkg::*;
  import tdv_adapt_pkg::*;

  // ---------------------------------------------------------------------------
  // Column formats
  // ---------------------------------------------------------------------------
  localparam int LANE_W = 21;  // lane input (a or D), 18 fraction bits
  localparam int LANE_FRAC = 18;
  localparam int RAW_W = 45;  // column value before scaling, 34 fraction bits
  localparam int RAW_FRAC = COEF_FRAC + LANE_FRAC;
  localparam int MANT_W = 16;  // column mantissa
  localparam int SHIFT_W = 5;  // mantissa shift, 0 to RAW_W - MANT_W
  localparam int WEIGHT_W = 17;  // hat weight, 0 to 2^16
  localparam int POS_W = 18;  // r S unclamped, 7 integer and 11 fraction bits, saturated
  localparam int POS_FRAC = 11;
  localparam int PNU_FRAC = 12;  // pos nu, in a SLOPE_W field
  localparam int NU_W = 18;  // v / r, 16 fraction bits
  localparam int NU_FRAC = 16;
  localparam int SLOPE_W = 20;  // g = d pos nu, 14 fraction bits
  localparam int SLOPE_FRAC = 14;
  localparam int RHO_W = 20;  // Re(conj(nu) dv), 17 fraction bits
  localparam int RHO_FRAC = 17;
  localparam int DELTA_W = COEF_W + 1;
  localparam int H1_W = COEF_W + 4;  // sum of |h_i| + |h_q| over the taps
  localparam int BOUND_W = H1_W + LANE_W;
  localparam int MAX_W = LANE_W;  // largest part of a or w
  localparam int SEG_W = $clog2(NUM_KNOTS);

  // ---------------------------------------------------------------------------
  // Column records
  // ---------------------------------------------------------------------------
  localparam int REC_SLOTS = 16;
  localparam int HOUT_SLOTS = FIR_TAPS;

  // Cycles per replay sample
  localparam int T_SCAN = 16;
  localparam int T_KNOTS = 76;
  localparam int T_HOUT = 22;
  localparam int T_HIN = 38;

  // Post-inverse events, in cycles after the sample's valid cycle
  localparam int POST_SEG_AT = 36;
  localparam int POST_W_AT = 41;
  localparam int POST_A_AT = 42;
  localparam int POST_E_AT = 53;
  localparam int POST_JAC_AT = 62;

  typedef struct packed {
    logic signed [MANT_W-1:0] q;
    logic signed [MANT_W-1:0] i;
  } cmant_t;

  typedef struct packed {
    logic                     valid;
    logic [UNKNOWN_IDX_W-1:0] unknown;
    cmant_t                   mant;
  } rec_slot_t;

  // ---------------------------------------------------------------------------
  // Pass geometry
  // ---------------------------------------------------------------------------
  localparam int NUM_ACC = 8;  // accumulators, one Gram or cross entry each
  localparam int ACC_IDX_W = $clog2(NUM_ACC);
  localparam int NUM_UNITS = NUM_ACC + 1;  // operand units, the last for the carried row
  localparam int UNIT_IDX_W = $clog2(NUM_UNITS);
  localparam int UNIT_CARRY = NUM_ACC;
  localparam int NUM_LANES = 2;
  localparam int LANE_IDX_W = $clog2(NUM_LANES);
  localparam int TAP_IDX_W = $clog2(FIR_TAPS);
  localparam int HIN_UNKNOWNS = 2 * FIR_TAPS;
  localparam int HIN_IDX_W = $clog2(HIN_UNKNOWNS);

  typedef struct packed {
    logic signed [LANE_W-1:0] q;
    logic signed [LANE_W-1:0] i;
  } clane_t;

  typedef struct packed {
    logic signed [RAW_W-1:0] q;
    logic signed [RAW_W-1:0] i;
  } craw_t;

  typedef struct packed {
    logic signed [DELTA_W-1:0] q;
    logic signed [DELTA_W-1:0] i;
  } cdelta_t;

  typedef struct packed {
    logic signed [NU_W-1:0] q;
    logic signed [NU_W-1:0] i;
  } cnu_t;

  typedef struct packed {
    logic signed [SLOPE_W-1:0] q;
    logic signed [SLOPE_W-1:0] i;
  } cslope_t;

  // Where an operand of an accumulator comes from
  typedef enum logic [1:0] {
    SRC_KNOT   = 2'd0,
    SRC_TAP    = 2'd1,
    SRC_LANE   = 2'd2,
    SRC_TARGET = 2'd3
  } source_e;

  typedef struct packed {
    source_e            source;
    logic [SEG_W-1:0]   index;   // knot, w tap or lane
    logic [SHIFT_W-1:0] shift;
  } operand_t;

  // One accumulator's entry for a pass. The left operand is conjugated and is
  // taken from the operand unit named by left_unit.
  typedef struct packed {
    logic                     valid;
    logic                     rhs;
    logic [UNKNOWN_IDX_W-1:0] row;
    logic [UNKNOWN_IDX_W-1:0] col;
    logic [UNIT_IDX_W-1:0]    left_unit;
    operand_t                 right;
  } slot_t;

  // Per-sample values of the post-inverse, all for one sample n
  typedef struct packed {
    logic                sum;    // n is at or past HISTORY
    zsample_t            z;
    cint_t               v;
    logic [SEG_W-1:0]    seg;
    logic [WEIGHT_W-1:0] frac;
    ccoef_t              gain;
    cslope_t             slope;
    cnu_t                nu;
    cint_t               w;
    csample_t            u;
  } inverse_t;

endpackage
