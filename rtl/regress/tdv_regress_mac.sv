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
  // Widths
  // ---------------------------------------------------------------------------
  // The 21-bit lane values are split into a signed high part and an unsigned
  // 3-bit low part, and the two partial products meet a stage later.
  localparam int LOW_W = LANE_W - 18;
  localparam int HIGH_1_W = COEF_W + LANE_W + 1 - LOW_W;
  localparam int HIGH_W = COEF_W + 1 + LANE_W - LOW_W;
  localparam int LOW_PROD_W = COEF_W + 1 + LOW_W + 1;
  localparam int REAL_W = COEF_W + LANE_W + 2;

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  logic                         prod_valid_r;
  logic                         prod_first_r;
  logic                         prod_last_r;
  logic        [   SHIFT_W-1:0] prod_shift_r;
  logic        [     TAG_W-1:0] prod_tag_r;
  logic signed [  HIGH_1_W-1:0] high_1_r;
  logic signed [    HIGH_W-1:0] high_2_r;
  logic signed [    HIGH_W-1:0] high_3_r;
  logic signed [LOW_PROD_W-1:0] low_1_r;
  logic signed [LOW_PROD_W-1:0] low_2_r;
  logic signed [LOW_PROD_W-1:0] low_3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_first_r <= i_first;
    prod_last_r  <= i_last;
    prod_shift_r <= i_shift;
    prod_tag_r   <= i_tag;
    high_1_r     <= HIGH_1_W'(i_c) * HIGH_1_W'($signed(i_ab[LANE_W:LOW_W]));
    high_2_r     <= HIGH_W'(i_dc) * HIGH_W'($signed(i_a[LANE_W-1:LOW_W]));
    high_3_r     <= HIGH_W'(i_cd) * HIGH_W'($signed(i_b[LANE_W-1:LOW_W]));
    low_1_r      <= LOW_PROD_W'(i_c) * LOW_PROD_W'($signed({1'b0, i_ab[LOW_W-1:0]}));
    low_2_r      <= LOW_PROD_W'(i_dc) * LOW_PROD_W'($signed({1'b0, i_a[LOW_W-1:0]}));
    low_3_r      <= LOW_PROD_W'(i_cd) * LOW_PROD_W'($signed({1'b0, i_b[LOW_W-1:0]}));
  end

  // ---------------------------------------------------------------------------
  // Real products k1 = c (a + b), k2 = a (d - c), k3 = b (c + d)
  // ---------------------------------------------------------------------------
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
      real_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    real_first_r <= prod_first_r;
    real_last_r  <= prod_last_r;
    real_shift_r <= prod_shift_r;
    real_tag_r   <= prod_tag_r;
    k1_r         <= (REAL_W'(high_1_r) <<< LOW_W) + REAL_W'(low_1_r);
    k2_r         <= (REAL_W'(high_2_r) <<< LOW_W) + REAL_W'(low_2_r);
    k3_r         <= (REAL_W'(high_3_r) <<< LOW_W) + REAL_W'(low_3_r);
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
  initial begin
    assert (LOW_W > 0 && HIGH_1_W <= COEF_W + 19 + 1)
    else $error("tdv_regress_mac: split widths");
  end

  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      real_valid_r && !real_first_r |-> $past(
      real_valid_r
  ));
`endif

endmodule
