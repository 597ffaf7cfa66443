// =============================================================================
// tdv_solver_gather.sv : multiply-accumulate operands and term tags
// =============================================================================
module tdv_solver_gather
  import tdv_adapt_pkg::*;
  import tdv_solver_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_abort,
    // The term index is carried by the fetch selects.
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t                    i_gather,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_row_load,
    input  cgram_t                    i_m_rd_data,
    input  cmant_t                    i_l_rdata,
    // Values fetched for the term
    input  logic signed [SCALE_W-1:0] i_rhs_scale,
    input  acc_t                      i_col_diag,
    input  exp_t                      i_entry_left,
    input  rfloat_t                   i_col_recip,
    input  cmant_t                    i_term_mant,
    input  logic        [SHIFT_W-1:0] i_term_shift,
    input  cmant_t                    i_row_mant,
    input  logic        [SHIFT_W-1:0] i_row_shift,
    input  exp_t                      i_row_exp,
    input  rfloat_t                   i_row_recip,
    // Multiply-accumulate pipeline
    output logic                      o_mac_valid,
    output cmant_t                    o_mac_a,
    output cmant_t                    o_mac_b,
    output cacc_t                     o_mac_init,
    output term_tag_t                 o_mac_tag
);

  localparam int INIT_SAT_BITS = ACC_FRAC + 1;
  localparam logic signed [GRAM_W-1:0] GRAM_MIN = -(2 ** (GRAM_W - 1));
  localparam logic signed [GRAM_W-1:0] GRAM_MAX = 2 ** (GRAM_W - 1) - 1;
  localparam rfloat_t UNIT_SCALE = '{exp: '0, mant: RMANT_W'(1) <<< MANT_FRAC};

  // ---------------------------------------------------------------------------
  // Initial values
  // ---------------------------------------------------------------------------
  // m(j, i) as a scaled entry of the lower triangle, saturated at +-2 because
  // only an indefinite matrix reaches that far
  function automatic acc_t scale_entry(input logic signed [GRAM_W-1:0] value, input exp_t left);
    localparam int WIDE_W = GRAM_W + ACC_W + 2;
    logic signed [WIDE_W-1:0] wide;
    logic signed [WIDE_W-1:0] limit;
    limit = WIDE_W'(1) <<< INIT_SAT_BITS;
    if (value == '0) return '0;
    if (left > exp_t'(INIT_SAT_BITS)) return value[GRAM_W-1] ? -acc_t'(limit) : acc_t'(limit);
    wide = WIDE_W'(value) <<< left;
    if (wide > limit) return acc_t'(limit);
    if (wide < -limit) return -acc_t'(limit);
    return acc_t'(wide);
  endfunction

  function automatic acc_t float_init(input mant_t mant, input logic [SHIFT_W-1:0] right);
    return (acc_t'(mant) <<< (ACC_FRAC - MANT_FRAC)) >>> right;
  endfunction

  // ---------------------------------------------------------------------------
  // Operands by operation
  // ---------------------------------------------------------------------------
  cmant_t    gather_a;
  cmant_t    gather_b;
  cacc_t     gather_init;
  term_tag_t gather_tag;

  // Row j of L, read in the issue cycle of a column term
  cmant_t    l_row_r;

  always_ff @(posedge i_clk) begin
    if (i_row_load) begin
      l_row_r <= i_l_rdata;
    end
  end

  always_comb begin
    logic signed [GRAM_W-1:0] conj_q;
    // Negating the most negative mantissa wraps, so it is held one step in.
    conj_q           = (i_m_rd_data.q == GRAM_MIN) ? GRAM_MAX : -i_m_rd_data.q;
    gather_a         = i_gather.zero ? '0 : i_l_rdata;
    gather_b         = '0;
    gather_init      = '0;
    gather_tag       = '0;
    gather_tag.op    = i_gather.op;
    gather_tag.row   = i_gather.row;
    gather_tag.zero  = i_gather.zero;
    gather_tag.first = i_gather.first;
    gather_tag.last  = i_gather.last;
    gather_tag.scale = UNIT_SCALE;
    case (i_gather.op)
      OP_RHS: begin
        gather_init.i        = acc_t'(i_m_rd_data.i);
        gather_init.q        = acc_t'(i_m_rd_data.q);
        gather_tag.exp       = exp_t'(ACC_FRAC);
        gather_tag.scale.exp = -exp_t'(i_rhs_scale);
      end
      OP_DIAG: begin
        gather_b          = i_l_rdata;
        gather_tag.conj_b = 1'b1;
        gather_init.i     = i_col_diag;
        gather_tag.scale  = UNIT_SCALE;
      end
      OP_COLUMN: begin
        gather_b          = l_row_r;
        gather_tag.conj_b = 1'b1;
        gather_init.i     = scale_entry(i_m_rd_data.i, i_entry_left);
        gather_init.q     = scale_entry(conj_q, i_entry_left);
        gather_tag.scale  = i_col_recip;
      end
      default: begin
        gather_b          = i_term_mant;
        gather_tag.conj_a = (i_gather.op == OP_BACK);
        gather_tag.shift  = i_term_shift;
        gather_init.i     = float_init(i_row_mant.i, i_row_shift);
        gather_init.q     = float_init(i_row_mant.q, i_row_shift);
        gather_tag.exp    = i_row_exp;
        gather_tag.scale  = i_row_recip;
      end
    endcase
  end

  logic      mac_valid_r;
  cmant_t    mac_a_r;
  cmant_t    mac_b_r;
  cacc_t     mac_init_r;
  term_tag_t mac_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      mac_valid_r <= 1'b0;
    end else begin
      mac_valid_r <= i_gather.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    mac_a_r    <= gather_a;
    mac_b_r    <= gather_b;
    mac_init_r <= gather_init;
    mac_tag_r  <= gather_tag;
  end

  assign o_mac_valid = mac_valid_r;
  assign o_mac_a     = mac_a_r;
  assign o_mac_b     = mac_b_r;
  assign o_mac_init  = mac_init_r;
  assign o_mac_tag   = mac_tag_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_abort_drops_term :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_mac_valid);
`endif

endmodule
