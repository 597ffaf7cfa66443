// =============================================================================
// tdv_regress_mac.sv : one column through the output filter
// =============================================================================
module tdv_regress_mac
  import tdv_pkg::*;
  import tdv_regress_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_abort,
    input  logic                      i_valid,
    input  logic                      i_first,
    input  logic                      i_last,
    input  logic signed [ LANE_W-1:0] i_a,
    input  logic signed [ LANE_W-1:0] i_b,
    input  logic signed [   LANE_W:0] i_ab,
    input  logic signed [ COEF_W-1:0] i_c,
    input  logic signed [   COEF_W:0] i_dc,
    input  logic signed [   COEF_W:0] i_cd,
    input  logic        [SHIFT_W-1:0] i_shift,
    input  logic        [  TAG_W-1:0] i_tag,
    output logic                      o_valid,
    output cmant_t                    o_mant,
    output logic        [  TAG_W-1:0] o_tag
);

  // ---------------------------------------------------------------------------
  // Real products k1 = c (a + b), k2 = a (d - c), k3 = b (c + d)
  // ---------------------------------------------------------------------------
  localparam int REAL_W = COEF_W + LANE_W + 2;

  logic                      real_valid_r;
  logic                      real_first_r;
  logic                      real_last_r;
  logic        [SHIFT_W-1:0] real_shift_r;
  logic        [  TAG_W-1:0] real_tag_r;
  logic signed [ REAL_W-1:0] k1_r;
  logic signed [ REAL_W-1:0] k2_r;
  logic signed [ REAL_W-1:0] k3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      real_valid_r <= 1'b0;
    end else begin
      real_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    real_first_r <= i_first;
    real_last_r  <= i_last;
    real_shift_r <= i_shift;
    real_tag_r   <= i_tag;
    k1_r         <= REAL_W'(i_c) * REAL_W'(i_ab);
    k2_r         <= REAL_W'(i_dc) * REAL_W'(i_a);
    k3_r         <= REAL_W'(i_cd) * REAL_W'(i_b);
  end

  // ---------------------------------------------------------------------------
  // Column sum over the taps
  // ---------------------------------------------------------------------------
  logic                      column_valid_r;
  logic        [SHIFT_W-1:0] column_shift_r;
  logic        [  TAG_W-1:0] column_tag_r;
  logic signed [  RAW_W-1:0] column_i_r;
  logic signed [  RAW_W-1:0] column_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      column_valid_r <= 1'b0;
    end else begin
      column_valid_r <= real_valid_r && real_last_r;
    end
  end

  logic signed [RAW_W-1:0] base_i;
  logic signed [RAW_W-1:0] base_q;

  always_comb begin
    base_i = column_i_r;
    base_q = column_q_r;
    if (real_first_r) begin
      base_i = '0;
      base_q = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (real_valid_r) begin
      column_i_r <= base_i + RAW_W'(k1_r) - RAW_W'(k3_r);
      column_q_r <= base_q + RAW_W'(k1_r) + RAW_W'(k2_r);
    end
    column_shift_r <= real_shift_r;
    column_tag_r   <= real_tag_r;
  end

  // ---------------------------------------------------------------------------
  // Mantissa
  // ---------------------------------------------------------------------------
  tdv_regress_round #(
      .TAG_W(TAG_W)
  ) u_round (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_abort  (i_abort),
      .i_valid  (column_valid_r),
      .i_value_i(column_i_r),
      .i_value_q(column_q_r),
      .i_shift  (column_shift_r),
      .i_tag    (column_tag_r),
      .o_valid  (o_valid),
      .o_mant   (o_mant),
      .o_tag    (o_tag)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      real_valid_r && !real_first_r |-> $past(
      real_valid_r
  ));
`endif

endmodule
