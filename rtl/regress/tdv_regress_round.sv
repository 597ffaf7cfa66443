// =============================================================================
// tdv_regress_round.sv : column value to block mantissa
// =============================================================================
module tdv_regress_round
  import tdv_regress_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_abort,
    input  logic                      i_valid,
    input  logic signed [  RAW_W-1:0] i_value_i,
    input  logic signed [  RAW_W-1:0] i_value_q,
    input  logic        [SHIFT_W-1:0] i_shift,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output cmant_t                    o_mant,
    output logic        [  TAG_W-1:0] o_tag
);

  localparam int SUM_W = RAW_W + 1;
  localparam logic signed [SUM_W-1:0] MANT_MAX = SUM_W'((1 << (MANT_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] MANT_MIN = -SUM_W'(1 << (MANT_W - 1));

  function automatic logic signed [MANT_W-1:0] clamp(input logic signed [SUM_W-1:0] value);
    if (value > MANT_MAX) begin
      return MANT_W'(MANT_MAX);
    end
    if (value < MANT_MIN) begin
      return MANT_W'(MANT_MIN);
    end
    return MANT_W'(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Rounding constant
  // ---------------------------------------------------------------------------
  logic                      valid_r;
  logic signed [  SUM_W-1:0] sum_i_r;
  logic signed [  SUM_W-1:0] sum_q_r;
  logic        [SHIFT_W-1:0] shift_r;
  logic        [  TAG_W-1:0] tag_r;
  logic signed [  SUM_W-1:0] half;

  // A shift of zero keeps the value as it is
  always_comb begin
    half = '0;
    if (i_shift != '0) begin
      half = $signed(SUM_W'(1) << (i_shift - SHIFT_W'(1)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_i_r <= SUM_W'(i_value_i) + half;
    sum_q_r <= SUM_W'(i_value_q) + half;
    shift_r <= i_shift;
    tag_r   <= i_tag;
  end

  // ---------------------------------------------------------------------------
  // Shift and clamp
  // ---------------------------------------------------------------------------
  logic mant_valid_r;
  cmant_t mant_r;
  logic [TAG_W-1:0] mant_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      mant_valid_r <= 1'b0;
    end else begin
      mant_valid_r <= valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    mant_r.i   <= clamp(sum_i_r >>> shift_r);
    mant_r.q   <= clamp(sum_q_r >>> shift_r);
    mant_tag_r <= tag_r;
  end

  assign o_valid = mant_valid_r;
  assign o_mant  = mant_r;
  assign o_tag   = mant_tag_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> 32'(i_shift) <= RAW_W - MANT_W + 1);
`endif

endmodule
