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
  localparam int SEG_W = $clog2(NUM_KNOTS);

  // ---------------------------------------------------------------------------
  // Column records
  // ---------------------------------------------------------------------------
  localparam int REC_SLOTS = 16;
  localparam int HOUT_SLOTS = FIR_TAPS;

  // Column units of the knot and input-filter columns, each taking one tap
  // of one column a cycle, and the cycles from a sample's start to the done
  // after its last column
  localparam int COLUMN_UNITS = 2;
  localparam int UNIT_COLUMNS = 2 * FIR_TAPS / COLUMN_UNITS;
  localparam int FILTER_LATENCY = UNIT_COLUMNS * FIR_TAPS + 9;

  // Cycles from a sample's derivative start to the done after its last D
  localparam int JACOBIAN_LATENCY = 6 * FIR_TAPS + 12;

  // Cycles per replay sample
  localparam int T_SCAN = 16;
  localparam int T_KNOTS = 76;
  localparam int T_HOUT = 22;
  localparam int T_HIN = 76;

  // Post-inverse events, in cycles after the sample's valid cycle
  localparam int POST_SEG_AT = 37;
  localparam int POST_W_AT = 50;
  localparam int POST_A_AT = 46;
  localparam int POST_E_AT = 62;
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
  // Unknowns and column types
  // ---------------------------------------------------------------------------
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

  // ---------------------------------------------------------------------------
  // Accumulation lanes
  // ---------------------------------------------------------------------------
  localparam int ACC_LANES = 2;
  localparam int RMW_DEPTH = 4;  // read to write of one step, inclusive
  localparam int ENTRY_WORDS = 560;  // 528 Gram entries, then 32 of m
  localparam int RHS_BASE = 528;
  localparam int ENTRY_DEPTH = 1024;
  localparam int ENTRY_ADDR_W = $clog2(ENTRY_DEPTH);
  localparam int PRODUCT_W = 2 * MANT_W;
  localparam int PAIR_SUM_W = PRODUCT_W + 1;
  localparam int REC_IDX_W = $clog2(REC_SLOTS);

  // One word of the entry store: a complex entry, or two real input-filter
  // entries (the first in i, the second in q)
  typedef struct packed {
    logic signed [GRAM_W-1:0] q;
    logic signed [GRAM_W-1:0] i;
  } centry_t;

  localparam int ENTRY_W = $bits(centry_t);

  // Word of the Gram entry (r, c), r <= c, is TRIANGLE[c] + r
  typedef logic [ENTRY_ADDR_W-1:0] triangle_t[MAX_UNKNOWNS];

  function automatic triangle_t triangle_table();
    triangle_t table_out;
    for (int c = 0; c < MAX_UNKNOWNS; c++) begin
      table_out[c] = ENTRY_ADDR_W'(unsigned'(c * (c + 1) / 2));
    end
    return table_out;
  endfunction

  localparam triangle_t TRIANGLE = triangle_table();

  // Position in the step sequence: the Gram pair (row, col), or the cross
  // entry of row when rhs is set
  typedef struct packed {
    logic [REC_IDX_W-1:0] row;
    logic [REC_IDX_W-1:0] col;
    logic                 rhs;
  } step_t;

  localparam int SLOT_COUNT_W = REC_IDX_W + 1;

  function automatic step_t next_step(step_t step, logic [SLOT_COUNT_W-1:0] slots);
    step_t next = step;
    if (step.rhs) begin
      next.row = step.row + REC_IDX_W'(1);
      next.col = step.row + REC_IDX_W'(1);
      next.rhs = 1'b0;
    end else if (SLOT_COUNT_W'(step.col) == slots - SLOT_COUNT_W'(1)) begin
      next.rhs = 1'b1;
    end else begin
      next.col = step.col + REC_IDX_W'(1);
    end
    return next;
  endfunction

  function automatic logic last_step(logic [REC_IDX_W-1:0] row, logic rhs,
                                     logic [SLOT_COUNT_W-1:0] slots);
    return rhs && SLOT_COUNT_W'(row) == slots - SLOT_COUNT_W'(1);
  endfunction

endpackage
