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
  // Each complex product takes three real products, with x = a + jb and
  // h = c + jd: k1 = c (a + b), k2 = a (d - c), k3 = b (c + d), so that
  // Re = k1 - k3 and Im = k1 + k2 exactly.
  localparam int PAIR_W = IN_W + 1;
  localparam int COEF_PAIR_W = COEF_W + 1;
  localparam int REAL_W = COEF_W + IN_W + 2;
  localparam int LOW_W = (SPLIT != 0) ? IN_W - 18 : 1;
  localparam int PART_HIGH_W = REAL_W - LOW_W;
  localparam int PART_LOW_W = COEF_PAIR_W + LOW_W + 1;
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
  // Sample history and tap pairs
  // ---------------------------------------------------------------------------
  logic signed [       IN_W-1:0] hist_i_r   [FIR_TAPS];
  logic signed [       IN_W-1:0] hist_q_r   [FIR_TAPS];
  logic signed [     PAIR_W-1:0] hist_sum_r [FIR_TAPS];
  logic signed [COEF_PAIR_W-1:0] coef_sum_r [FIR_TAPS];
  logic signed [COEF_PAIR_W-1:0] coef_diff_r[FIR_TAPS];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hist_i_r[0]   <= i_sample_i;
      hist_q_r[0]   <= i_sample_q;
      hist_sum_r[0] <= PAIR_W'(i_sample_i) + PAIR_W'(i_sample_q);
      tag_hist_r[0] <= i_tag;
      for (int t = 1; t < FIR_TAPS; t++) begin
        hist_i_r[t]   <= hist_i_r[t-1];
        hist_q_r[t]   <= hist_q_r[t-1];
        hist_sum_r[t] <= hist_sum_r[t-1];
        tag_hist_r[t] <= tag_hist_r[t-1];
      end
    end
  end

  // The taps are held while a pass runs, so their pairs are formed a cycle
  // after a bank change and long before the first sample.
  always_ff @(posedge i_clk) begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      coef_sum_r[t]  <= COEF_PAIR_W'(i_taps[t].i) + COEF_PAIR_W'(i_taps[t].q);
      coef_diff_r[t] <= COEF_PAIR_W'(i_taps[t].q) - COEF_PAIR_W'(i_taps[t].i);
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
  logic signed [REAL_W-1:0] k1[FIR_TAPS];
  logic signed [REAL_W-1:0] k2[FIR_TAPS];
  logic signed [REAL_W-1:0] k3[FIR_TAPS];

  if (SPLIT != 0) begin : g_split
    // Inputs wider than 18 bits are split into a signed high part and an
    // unsigned low part, and the two partial products meet a stage later.
    logic signed [PART_HIGH_W-1:0] high_1_r[FIR_TAPS];
    logic signed [PART_HIGH_W-1:0] high_2_r[FIR_TAPS];
    logic signed [PART_HIGH_W-1:0] high_3_r[FIR_TAPS];
    logic signed [ PART_LOW_W-1:0] low_1_r [FIR_TAPS];
    logic signed [ PART_LOW_W-1:0] low_2_r [FIR_TAPS];
    logic signed [ PART_LOW_W-1:0] low_3_r [FIR_TAPS];
    logic signed [     REAL_W-1:0] real_1_r[FIR_TAPS];
    logic signed [     REAL_W-1:0] real_2_r[FIR_TAPS];
    logic signed [     REAL_W-1:0] real_3_r[FIR_TAPS];

    always_ff @(posedge i_clk) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        high_1_r[t] <= PART_HIGH_W'($signed(
            hist_sum_r[t][PAIR_W-1:LOW_W]
        )) * PART_HIGH_W'(i_taps[t].i);
        high_2_r[t] <= PART_HIGH_W'($signed(
            hist_i_r[t][IN_W-1:LOW_W]
        )) * PART_HIGH_W'(coef_diff_r[t]);
        high_3_r[t] <= PART_HIGH_W'($signed(
            hist_q_r[t][IN_W-1:LOW_W]
        )) * PART_HIGH_W'(coef_sum_r[t]);
        low_1_r[t] <= PART_LOW_W'($signed(
            {1'b0, hist_sum_r[t][LOW_W-1:0]}
        )) * PART_LOW_W'(i_taps[t].i);
        low_2_r[t] <= PART_LOW_W'($signed(
            {1'b0, hist_i_r[t][LOW_W-1:0]}
        )) * PART_LOW_W'(coef_diff_r[t]);
        low_3_r[t] <= PART_LOW_W'($signed(
            {1'b0, hist_q_r[t][LOW_W-1:0]}
        )) * PART_LOW_W'(coef_sum_r[t]);
      end
    end

    always_ff @(posedge i_clk) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        real_1_r[t] <= (REAL_W'(high_1_r[t]) <<< LOW_W) + REAL_W'(low_1_r[t]);
        real_2_r[t] <= (REAL_W'(high_2_r[t]) <<< LOW_W) + REAL_W'(low_2_r[t]);
        real_3_r[t] <= (REAL_W'(high_3_r[t]) <<< LOW_W) + REAL_W'(low_3_r[t]);
      end
    end

    assign k1 = real_1_r;
    assign k2 = real_2_r;
    assign k3 = real_3_r;
  end else begin : g_direct
    logic signed [REAL_W-1:0] real_1_r[FIR_TAPS];
    logic signed [REAL_W-1:0] real_2_r[FIR_TAPS];
    logic signed [REAL_W-1:0] real_3_r[FIR_TAPS];

    always_ff @(posedge i_clk) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        real_1_r[t] <= REAL_W'(hist_sum_r[t]) * REAL_W'(i_taps[t].i);
        real_2_r[t] <= REAL_W'(hist_i_r[t]) * REAL_W'(coef_diff_r[t]);
        real_3_r[t] <= REAL_W'(hist_q_r[t]) * REAL_W'(coef_sum_r[t]);
      end
    end

    assign k1 = real_1_r;
    assign k2 = real_2_r;
    assign k3 = real_3_r;
  end

  // ---------------------------------------------------------------------------
  // Complex products
  // ---------------------------------------------------------------------------
  // Both parts fit PROD_W, so the top bits of the sums are dropped exactly.
  logic signed [PROD_W-1:0] cprod_i_r[FIR_TAPS];
  logic signed [PROD_W-1:0] cprod_q_r[FIR_TAPS];

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      cprod_i_r[t] <= PROD_W'(k1[t] - k3[t]);
      cprod_q_r[t] <= PROD_W'(k1[t] + k2[t]);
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

  // The three products give the four-product result wherever the pair
  // history holds the sum of the two histories, which random initial values
  // need not do
  for (genvar t = 0; t < FIR_TAPS; t++) begin : g_exact
    logic signed [REAL_W:0] direct_i_r[PROD_LAT-1];
    logic signed [REAL_W:0] direct_q_r[PROD_LAT-1];
    logic                   paired_r  [PROD_LAT-1];

    always_ff @(posedge i_clk) begin
      direct_i_r[0] <= (REAL_W + 1)'(hist_i_r[t]) * (REAL_W + 1)'(i_taps[t].i)
          - (REAL_W + 1)'(hist_q_r[t]) * (REAL_W + 1)'(i_taps[t].q);
      direct_q_r[0] <= (REAL_W + 1)'(hist_i_r[t]) * (REAL_W + 1)'(i_taps[t].q)
          + (REAL_W + 1)'(hist_q_r[t]) * (REAL_W + 1)'(i_taps[t].i);
      paired_r[0] <= hist_sum_r[t] == PAIR_W'(hist_i_r[t]) + PAIR_W'(hist_q_r[t]);
      for (int k = 1; k < PROD_LAT - 1; k++) begin
        direct_i_r[k] <= direct_i_r[k-1];
        direct_q_r[k] <= direct_q_r[k-1];
        paired_r[k]   <= paired_r[k-1];
      end
    end

    a_three_products :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[PROD_LAT] && paired_r[PROD_LAT-2] |-> (REAL_W + 1)'(cprod_i_r[t])
        == direct_i_r[PROD_LAT-2] && (REAL_W + 1)'(cprod_q_r[t]) == direct_q_r[PROD_LAT-2]);
  end
`endif

endmodule
