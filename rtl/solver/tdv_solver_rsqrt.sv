// =============================================================================
// tdv_solver_rsqrt.sv : pivot reciprocal square root by Newton steps
// =============================================================================
module tdv_solver_rsqrt
  import tdv_solver_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  acc_t                 i_value,
    output logic                 o_valid,
    output logic                 o_bad,
    output rfloat_t              o_recip,
    output logic [NORM_W-1:0]    o_norm,
    output exp_t                 o_norm_exp,
    output logic                 o_busy,
    // Shared multiplier
    output logic                 o_mult_start,
    output logic signed [MULT_IN_W-1:0] o_mult_a,
    output logic signed [MULT_IN_W-1:0] o_mult_b,
    input  logic signed [MULT_OUT_W-1:0] i_mult_product
);

  localparam int NEWTON_STEPS = 3;
  localparam int STEP_W = 4;
  localparam int PHASE_W = 3;
  localparam int POS_W = 7;
  localparam int WORK_W = MULT_IN_W;
  localparam int SEED_W = 12;
  localparam int SEED_FRAC = 10;
  localparam int SEED_INDEX_W = 6;
  localparam int LAST_PHASE = 5;  // latency of the shared multiplier

  typedef logic signed [WORK_W-1:0] work_t;

  localparam work_t THREE = work_t'(3) <<< MANT_FRAC;

  // ---------------------------------------------------------------------------
  // Seed table, 1/sqrt of the interval midpoint
  // ---------------------------------------------------------------------------
  function automatic work_t seed_of(input logic [SEED_INDEX_W-1:0] index);
    logic [SEED_W-1:0] seed;
    case (index)
      6'd16: seed = 12'd2017;
      6'd17: seed = 12'd1958;
      6'd18: seed = 12'd1905;
      6'd19: seed = 12'd1855;
      6'd20: seed = 12'd1809;
      6'd21: seed = 12'd1767;
      6'd22: seed = 12'd1727;
      6'd23: seed = 12'd1690;
      6'd24: seed = 12'd1655;
      6'd25: seed = 12'd1622;
      6'd26: seed = 12'd1591;
      6'd27: seed = 12'd1562;
      6'd28: seed = 12'd1535;
      6'd29: seed = 12'd1508;
      6'd30: seed = 12'd1483;
      6'd31: seed = 12'd1460;
      6'd32: seed = 12'd1437;
      6'd33: seed = 12'd1415;
      6'd34: seed = 12'd1395;
      6'd35: seed = 12'd1375;
      6'd36: seed = 12'd1356;
      6'd37: seed = 12'd1338;
      6'd38: seed = 12'd1320;
      6'd39: seed = 12'd1303;
      6'd40: seed = 12'd1287;
      6'd41: seed = 12'd1272;
      6'd42: seed = 12'd1257;
      6'd43: seed = 12'd1242;
      6'd44: seed = 12'd1228;
      6'd45: seed = 12'd1214;
      6'd46: seed = 12'd1201;
      6'd47: seed = 12'd1189;
      6'd48: seed = 12'd1176;
      6'd49: seed = 12'd1164;
      6'd50: seed = 12'd1153;
      6'd51: seed = 12'd1142;
      6'd52: seed = 12'd1131;
      6'd53: seed = 12'd1120;
      6'd54: seed = 12'd1110;
      6'd55: seed = 12'd1100;
      6'd56: seed = 12'd1090;
      6'd57: seed = 12'd1080;
      6'd58: seed = 12'd1071;
      6'd59: seed = 12'd1062;
      6'd60: seed = 12'd1053;
      6'd61: seed = 12'd1045;
      6'd62: seed = 12'd1036;
      6'd63: seed = 12'd1028;
      default: seed = 12'd2048;
    endcase
    return work_t'({1'b0, seed}) <<< (MANT_FRAC - SEED_FRAC);
  endfunction

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  rsqrt_state_e              state_r;
  rsqrt_state_e              state_nxt;
  logic         [STEP_W-1:0] step_r;
  logic        [PHASE_W-1:0] phase_r;
  acc_t                      value_r;
  logic         [POS_W-1:0]  pos_r;
  logic                      bad_r;
  work_t                     m_r;
  work_t                     y_r;
  work_t                     square_r;
  work_t                     prod_r;
  exp_t                      recip_exp_r;
  logic        [NORM_W-1:0]  norm_r;
  exp_t                      norm_exp_r;

  // Kind of step within a Newton round: 0 is y*y, 1 is m*y^2, 2 is y*(3 - m*y^2)
  logic [1:0] kind_r;
  work_t      m_nxt;
  exp_t       half_nxt;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      RS_IDLE:  if (i_valid) state_nxt = RS_COUNT;
      RS_COUNT: state_nxt = RS_NORM;
      RS_NORM:  state_nxt = bad_r ? RS_DONE : RS_STEP;
      RS_STEP: begin
        if (phase_r == PHASE_W'(LAST_PHASE) && step_r == STEP_W'(3 * NEWTON_STEPS - 1)) begin
          state_nxt = RS_DONE;
        end
      end
      RS_DONE:  state_nxt = RS_IDLE;
      default:  state_nxt = RS_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= RS_IDLE;
      step_r  <= '0;
      phase_r <= '0;
      kind_r  <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == RS_STEP) begin
        phase_r <= phase_r + 1'b1;
        if (phase_r == PHASE_W'(LAST_PHASE)) begin
          phase_r <= '0;
          step_r <= step_r + 1'b1;
          kind_r <= (kind_r == 2'd2) ? 2'd0 : kind_r + 1'b1;
        end
      end else begin
        phase_r <= '0;
        step_r  <= '0;
        kind_r  <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Normalization
  // ---------------------------------------------------------------------------
  // m = d 2^-2k lies in [1/4, 1) so that 1/sqrt(d) = 1/sqrt(m) 2^-k exactly in
  // the exponent. The pivot is also normalized to [1/2, 1) for the ratio check.
  always_comb begin
    exp_t right;
    half_nxt = (exp_t'(pos_r) - exp_t'(ACC_FRAC) + exp_t'(2)) >>> 1;
    right    = exp_t'(ACC_FRAC - NORM_W) + (half_nxt <<< 1);
    if (right >= 0) begin
      m_nxt = work_t'(value_r >> right);
    end else begin
      m_nxt = work_t'(value_r << (-right));
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RS_IDLE && i_valid) begin
      value_r <= i_value;
    end
    if (state_r == RS_COUNT) begin
      pos_r <= POS_W'(leading_one(LEAD_W'({1'b0, value_r[ACC_W-2:0]})));
      bad_r <= value_r[ACC_W-1] || (value_r == '0);
    end
    if (state_r == RS_NORM) begin
      logic [ACC_W-1:0] magnitude;
      magnitude   = unsigned'(value_r);
      m_r         <= m_nxt;
      recip_exp_r <= -half_nxt;
      if (pos_r >= POS_W'(NORM_W - 1)) begin
        norm_r <= NORM_W'(magnitude >> (pos_r - POS_W'(NORM_W - 1)));
      end else begin
        norm_r <= NORM_W'(magnitude << (POS_W'(NORM_W - 1) - pos_r));
      end
      norm_exp_r <= exp_t'(pos_r) + exp_t'(1) - exp_t'(ACC_FRAC);
    end
  end

  // ---------------------------------------------------------------------------
  // Newton steps on the shared multiplier
  // ---------------------------------------------------------------------------
  // The scaling stage is idle while a pivot is in progress, so the multiplier
  // is free from the first step to the last.
  always_comb begin
    o_mult_start = (state_r == RS_STEP) && (phase_r == '0);
    case (kind_r)
      2'd0: begin
        o_mult_a = y_r;
        o_mult_b = y_r;
      end
      2'd1: begin
        o_mult_a = m_r;
        o_mult_b = square_r;
      end
      default: begin
        o_mult_a = y_r;
        o_mult_b = THREE - prod_r;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (state_r == RS_NORM) begin
      y_r <= seed_of(unsigned'(m_nxt[NORM_W-1-:SEED_INDEX_W]));
    end
    if (state_r == RS_STEP && phase_r == PHASE_W'(LAST_PHASE)) begin
      case (kind_r)
        2'd0:    square_r <= WORK_W'(i_mult_product >>> MANT_FRAC);
        2'd1:    prod_r <= WORK_W'(i_mult_product >>> NORM_W);
        default: y_r <= WORK_W'(i_mult_product >>> (MANT_FRAC + 1));
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  assign o_valid         = (state_r == RS_DONE);
  assign o_bad           = bad_r;
  assign o_recip.mant    = RMANT_W'(y_r);
  assign o_recip.exp     = recip_exp_r;
  assign o_norm          = norm_r;
  assign o_norm_exp      = norm_exp_r;
  assign o_busy          = (state_r != RS_IDLE);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One pivot at a time: the controller waits for each result.
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (state_r == RS_IDLE));
  a_result_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !o_bad) |-> (y_r > (work_t'(1) <<< (MANT_FRAC - 1))) && (y_r <= (work_t'(2) <<< MANT_FRAC)));
`endif

endmodule
