// =============================================================================
// tdv_regress_fir.sv : eight-tap complex FIR with products exposed
// =============================================================================
module tdv_regress_fir
  import tdv_pkg::*;
#(
    parameter  int IN_W     = DPD_INT_W,
    parameter  int TAG_W    = 1,
    localparam int PROD_W   = COEF_W + IN_W + 1,
    localparam int SUM_W    = PROD_W + 3,
    localparam int SPLIT    = (IN_W > 18) ? 1 : 0,
    localparam int PROD_LAT = 3 + SPLIT,
    localparam int SUM_LAT  = PROD_LAT + 2
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  logic signed [    IN_W-1:0] i_sample_i,
    input  logic signed [    IN_W-1:0] i_sample_q,
    input  logic        [   TAG_W-1:0] i_tag,
    input  ccoef_t      [FIR_TAPS-1:0] i_taps,
    output logic                       o_prod_valid,
    output logic signed [  PROD_W-1:0] o_prod_i    [FIR_TAPS],
    output logic signed [  PROD_W-1:0] o_prod_q    [FIR_TAPS],
    output logic        [   TAG_W-1:0] o_prod_tag  [FIR_TAPS],
    output logic                       o_sum_valid,
    output logic signed [   SUM_W-1:0] o_sum_i,
    output logic signed [   SUM_W-1:0] o_sum_q
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int REAL_W = COEF_W + IN_W;
  localparam int LOW_W = (SPLIT != 0) ? IN_W - 18 : 1;
  localparam int HIGH_W = IN_W - LOW_W;
  localparam int PART_HIGH_W = COEF_W + HIGH_W;
  localparam int PART_LOW_W = COEF_W + LOW_W + 1;
  localparam int QUAD_W = PROD_W + 2;
  localparam int HALF = FIR_TAPS / 2;

  // ---------------------------------------------------------------------------
  // Valid and tag pipeline
  // ---------------------------------------------------------------------------
  logic             valid_r   [ SUM_LAT+1];
  logic [TAG_W-1:0] tag_hist_r[  FIR_TAPS];
  logic [TAG_W-1:0] tag_r     [PROD_LAT-2] [FIR_TAPS];

  assign valid_r[0] = i_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= SUM_LAT; k++) begin
        valid_r[k] <= 1'b0;
      end
    end else begin
      for (int k = 1; k <= SUM_LAT; k++) begin
        valid_r[k] <= valid_r[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sample history
  // ---------------------------------------------------------------------------
  logic signed [IN_W-1:0] hist_i_r[FIR_TAPS];
  logic signed [IN_W-1:0] hist_q_r[FIR_TAPS];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hist_i_r[0]   <= i_sample_i;
      hist_q_r[0]   <= i_sample_q;
      tag_hist_r[0] <= i_tag;
      for (int t = 1; t < FIR_TAPS; t++) begin
        hist_i_r[t]   <= hist_i_r[t-1];
        hist_q_r[t]   <= hist_q_r[t-1];
        tag_hist_r[t] <= tag_hist_r[t-1];
      end
    end
  end

  // Tags follow the products, tag_r[k] standing at stage k + 2. They leave
  // one stage ahead of their products, so a compare on them can be registered.
  always_ff @(posedge i_clk) begin
    tag_r[0] <= tag_hist_r;
    for (int k = 1; k < PROD_LAT - 2; k++) begin
      tag_r[k] <= tag_r[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------
  logic signed [REAL_W-1:0] prod_ii[FIR_TAPS];
  logic signed [REAL_W-1:0] prod_qq[FIR_TAPS];
  logic signed [REAL_W-1:0] prod_iq[FIR_TAPS];
  logic signed [REAL_W-1:0] prod_qi[FIR_TAPS];

  if (SPLIT != 0) begin : g_split
    // Inputs wider than 18 bits are split into a signed high part and an
    // unsigned low part, and the two partial products meet a stage later.
    logic signed [PART_HIGH_W-1:0] high_ii_r[FIR_TAPS];
    logic signed [PART_HIGH_W-1:0] high_qq_r[FIR_TAPS];
    logic signed [PART_HIGH_W-1:0] high_iq_r[FIR_TAPS];
    logic signed [PART_HIGH_W-1:0] high_qi_r[FIR_TAPS];
    logic signed [ PART_LOW_W-1:0] low_ii_r [FIR_TAPS];
    logic signed [ PART_LOW_W-1:0] low_qq_r [FIR_TAPS];
    logic signed [ PART_LOW_W-1:0] low_iq_r [FIR_TAPS];
    logic signed [ PART_LOW_W-1:0] low_qi_r [FIR_TAPS];
    logic signed [     REAL_W-1:0] real_ii_r[FIR_TAPS];
    logic signed [     REAL_W-1:0] real_qq_r[FIR_TAPS];
    logic signed [     REAL_W-1:0] real_iq_r[FIR_TAPS];
    logic signed [     REAL_W-1:0] real_qi_r[FIR_TAPS];

    always_ff @(posedge i_clk) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        high_ii_r[t] <= PART_HIGH_W'($signed(
            hist_i_r[t][IN_W-1:LOW_W]
        )) * PART_HIGH_W'(i_taps[t].i);
        high_qq_r[t] <= PART_HIGH_W'($signed(
            hist_q_r[t][IN_W-1:LOW_W]
        )) * PART_HIGH_W'(i_taps[t].q);
        high_iq_r[t] <= PART_HIGH_W'($signed(
            hist_i_r[t][IN_W-1:LOW_W]
        )) * PART_HIGH_W'(i_taps[t].q);
        high_qi_r[t] <= PART_HIGH_W'($signed(
            hist_q_r[t][IN_W-1:LOW_W]
        )) * PART_HIGH_W'(i_taps[t].i);
        low_ii_r[t] <= PART_LOW_W'($signed(
            {1'b0, hist_i_r[t][LOW_W-1:0]}
        )) * PART_LOW_W'(i_taps[t].i);
        low_qq_r[t] <= PART_LOW_W'($signed(
            {1'b0, hist_q_r[t][LOW_W-1:0]}
        )) * PART_LOW_W'(i_taps[t].q);
        low_iq_r[t] <= PART_LOW_W'($signed(
            {1'b0, hist_i_r[t][LOW_W-1:0]}
        )) * PART_LOW_W'(i_taps[t].q);
        low_qi_r[t] <= PART_LOW_W'($signed(
            {1'b0, hist_q_r[t][LOW_W-1:0]}
        )) * PART_LOW_W'(i_taps[t].i);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        real_ii_r[t] <= (REAL_W'(high_ii_r[t]) <<< LOW_W) + REAL_W'(low_ii_r[t]);
        real_qq_r[t] <= (REAL_W'(high_qq_r[t]) <<< LOW_W) + REAL_W'(low_qq_r[t]);
        real_iq_r[t] <= (REAL_W'(high_iq_r[t]) <<< LOW_W) + REAL_W'(low_iq_r[t]);
        real_qi_r[t] <= (REAL_W'(high_qi_r[t]) <<< LOW_W) + REAL_W'(low_qi_r[t]);
      end
    end

    assign prod_ii = real_ii_r;
    assign prod_qq = real_qq_r;
    assign prod_iq = real_iq_r;
    assign prod_qi = real_qi_r;
  end else begin : g_direct
    logic signed [REAL_W-1:0] real_ii_r[FIR_TAPS];
    logic signed [REAL_W-1:0] real_qq_r[FIR_TAPS];
    logic signed [REAL_W-1:0] real_iq_r[FIR_TAPS];
    logic signed [REAL_W-1:0] real_qi_r[FIR_TAPS];

    always_ff @(posedge i_clk) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        real_ii_r[t] <= REAL_W'(hist_i_r[t]) * REAL_W'(i_taps[t].i);
        real_qq_r[t] <= REAL_W'(hist_q_r[t]) * REAL_W'(i_taps[t].q);
        real_iq_r[t] <= REAL_W'(hist_i_r[t]) * REAL_W'(i_taps[t].q);
        real_qi_r[t] <= REAL_W'(hist_q_r[t]) * REAL_W'(i_taps[t].i);
      end
    end

    assign prod_ii = real_ii_r;
    assign prod_qq = real_qq_r;
    assign prod_iq = real_iq_r;
    assign prod_qi = real_qi_r;
  end

  // ---------------------------------------------------------------------------
  // Complex products
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] cprod_i_r[FIR_TAPS];
  logic signed [PROD_W-1:0] cprod_q_r[FIR_TAPS];

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      cprod_i_r[t] <= PROD_W'(prod_ii[t]) - PROD_W'(prod_qq[t]);
      cprod_q_r[t] <= PROD_W'(prod_iq[t]) + PROD_W'(prod_qi[t]);
    end
  end

  assign o_prod_valid = valid_r[PROD_LAT];
  assign o_prod_i     = cprod_i_r;
  assign o_prod_q     = cprod_q_r;
  assign o_prod_tag   = tag_r[PROD_LAT-3];

  // ---------------------------------------------------------------------------
  // Sum over the taps
  // ---------------------------------------------------------------------------
  logic signed [QUAD_W-1:0] quad_i_r[2];
  logic signed [QUAD_W-1:0] quad_q_r[2];
  logic signed [ SUM_W-1:0] sum_i_r;
  logic signed [ SUM_W-1:0] sum_q_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      quad_i_r[h] <= QUAD_W'(cprod_i_r[HALF*h]) + QUAD_W'(cprod_i_r[HALF*h+1])
          + QUAD_W'(cprod_i_r[HALF*h+2]) + QUAD_W'(cprod_i_r[HALF*h+3]);
      quad_q_r[h] <= QUAD_W'(cprod_q_r[HALF*h]) + QUAD_W'(cprod_q_r[HALF*h+1])
          + QUAD_W'(cprod_q_r[HALF*h+2]) + QUAD_W'(cprod_q_r[HALF*h+3]);
    end
    sum_i_r <= SUM_W'(quad_i_r[0]) + SUM_W'(quad_i_r[1]);
    sum_q_r <= SUM_W'(quad_q_r[0]) + SUM_W'(quad_q_r[1]);
  end

  assign o_sum_valid = valid_r[SUM_LAT];
  assign o_sum_i     = sum_i_r;
  assign o_sum_q     = sum_q_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (FIR_TAPS == 8)
    else $error("tdv_regress_fir: the adder tree is built for eight taps");
    assert (IN_W <= 18 || IN_W - 18 <= 8)
    else $error("tdv_regress_fir: IN_W too wide for one split");
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
`endif

endmodule
