// =============================================================================
// tdv_solver_commit.sv : solution rounding and write to the result store
// =============================================================================
module tdv_solver_commit
  import tdv_adapt_pkg::*;
  import tdv_solver_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_abort,
    input  logic                            i_read,
    input  logic        [UNKNOWN_IDX_W-1:0] i_index,
    input  logic                            i_live,
    input  cfloat_t                         i_value,
    input  logic signed [      SCALE_W-1:0] i_scale,
    output logic                            o_busy,
    output logic                            o_sol_wr,
    output logic        [UNKNOWN_IDX_W-1:0] o_sol_wr_index,
    output csolution_t                      o_sol_wr_data
);

  localparam int SOL_DROP = MANT_W - SOL_MANT_W;
  localparam logic signed [SOL_MANT_W-1:0] SOL_MANT_MIN = -(2 ** (SOL_MANT_W - 1));
  localparam logic signed [SOL_MANT_W-1:0] SOL_MANT_MAX = 2 ** (SOL_MANT_W - 1) - 1;

  typedef logic [UNKNOWN_IDX_W-1:0] index_t;
  typedef logic signed [SCALE_W-1:0] scale_t;
  typedef logic signed [SOL_MANT_W-1:0] sol_mant_t;
  typedef logic signed [SOL_EXP_W-1:0] sol_exp_t;

  logic    commit_read_r;
  logic    commit_valid_r;
  logic    round_valid_r;
  logic    shift_valid_r;
  index_t  commit_read_index_r;
  logic    commit_read_live_r;
  index_t  commit_index_r;
  logic    commit_live_r;
  cfloat_t commit_value_r;
  scale_t  commit_scale_r;

  // ---------------------------------------------------------------------------
  // Element read
  // ---------------------------------------------------------------------------
  // x_j = (i + j q) 2^(exp - 38 - e_j), rounded to the 32-bit mantissas of the
  // solution format. Unknowns past the problem size are cleared. Element j
  // comes through the fetch selects one cycle after its commit cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      commit_read_r  <= 1'b0;
      commit_valid_r <= 1'b0;
    end else begin
      commit_read_r  <= i_read;
      commit_valid_r <= commit_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    commit_read_index_r <= i_index;
    commit_read_live_r  <= i_live;
    commit_index_r      <= commit_read_index_r;
    commit_live_r       <= commit_read_live_r;
    commit_value_r      <= i_value;
    commit_scale_r      <= i_scale;
  end

  // ---------------------------------------------------------------------------
  // Exponent, shift and rounding
  // ---------------------------------------------------------------------------
  typedef logic signed [EXP_W+1:0] wide_exp_t;

  localparam logic signed [MANT_W:0] SOL_LIMIT = (MANT_W + 1)'((64'sd1 <<< (SOL_MANT_W - 1)) - 1);

  typedef logic signed [MANT_W:0] sol_shift_t;

  function automatic sol_mant_t round_solution(input sol_shift_t shifted);
    sol_shift_t rounded;
    rounded = (shifted + 1) >>> 1;
    if (rounded > SOL_LIMIT) return SOL_MANT_W'(SOL_LIMIT);
    return SOL_MANT_W'(rounded);
  endfunction

  localparam wide_exp_t SOL_EXP_LOW = wide_exp_t'(-(2 ** (SOL_EXP_W - 1)));
  localparam wide_exp_t SOL_EXP_HIGH = wide_exp_t'(2 ** (SOL_EXP_W - 1) - 1);

  // Exponent, then shift, then rounding, one stage each
  index_t                 round_index_r;
  logic                   round_live_r;
  logic                   round_high_r;
  logic                   round_flush_r;
  sol_exp_t               round_exp_r;
  logic     [SHIFT_W-1:0] round_amount_r;
  cmant_t                 round_mant_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      round_valid_r <= 1'b0;
      shift_valid_r <= 1'b0;
    end else begin
      round_valid_r <= commit_valid_r;
      shift_valid_r <= round_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    wide_exp_t out_exp;
    wide_exp_t right;
    out_exp = wide_exp_t'(commit_value_r.exp) - wide_exp_t'(MANT_FRAC - SOL_DROP)
              - wide_exp_t'(commit_scale_r);
    right = '0;
    if (out_exp < SOL_EXP_LOW) begin
      right   = SOL_EXP_LOW - out_exp;
      out_exp = SOL_EXP_LOW;
    end
    round_index_r  <= commit_index_r;
    round_live_r   <= commit_live_r;
    round_high_r   <= (out_exp > SOL_EXP_HIGH);
    round_flush_r  <= (right > wide_exp_t'(MANT_W));
    round_exp_r    <= sol_exp_t'(out_exp);
    round_amount_r <= SHIFT_W'(unsigned'(wide_exp_t'(SOL_DROP - 1) + right));
    round_mant_r   <= commit_value_r.mant;
  end

  index_t     shift_index_r;
  logic       shift_live_r;
  logic       shift_high_r;
  sol_exp_t   shift_exp_r;
  logic       shift_neg_i_r;
  logic       shift_neg_q_r;
  sol_shift_t shift_i_r;
  sol_shift_t shift_q_r;

  always_ff @(posedge i_clk) begin
    shift_index_r <= round_index_r;
    shift_live_r  <= round_live_r;
    shift_high_r  <= round_high_r;
    shift_exp_r   <= round_exp_r;
    shift_neg_i_r <= (round_mant_r.i < 0);
    shift_neg_q_r <= (round_mant_r.q < 0);
    if (round_flush_r) begin
      shift_i_r <= '0;
      shift_q_r <= '0;
    end else begin
      shift_i_r <= sol_shift_t'(round_mant_r.i) >>> round_amount_r;
      shift_q_r <= sol_shift_t'(round_mant_r.q) >>> round_amount_r;
    end
  end

  always_comb begin
    o_sol_wr_data = '0;
    if (!shift_live_r) begin
      o_sol_wr_data = '0;
    end else if (shift_high_r) begin
      o_sol_wr_data.exp = sol_exp_t'(2 ** (SOL_EXP_W - 1) - 1);
      o_sol_wr_data.i   = shift_neg_i_r ? SOL_MANT_MIN : SOL_MANT_MAX;
      o_sol_wr_data.q   = shift_neg_q_r ? SOL_MANT_MIN : SOL_MANT_MAX;
    end else begin
      o_sol_wr_data.exp = shift_exp_r;
      o_sol_wr_data.i   = round_solution(shift_i_r);
      o_sol_wr_data.q   = round_solution(shift_q_r);
    end
  end

  assign o_sol_wr       = shift_valid_r;
  assign o_sol_wr_index = shift_index_r;

  assign o_busy         = commit_read_r || commit_valid_r || round_valid_r || shift_valid_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_abort_drops_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_busy);
  a_write_pulse_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sol_wr |-> $past(i_read, 4));
`endif

endmodule
