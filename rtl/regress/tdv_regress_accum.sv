// =============================================================================
// tdv_regress_accum.sv : Gram and cross entry accumulators
// =============================================================================
module tdv_regress_accum
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_clear,
    input  logic   i_valid,
    input  logic   i_sum,
    input  cmant_t i_left   [NUM_ACC],
    input  cmant_t i_right  [NUM_ACC],
    output logic   o_busy,
    output logic signed [GRAM_W-1:0] o_entry_i[NUM_ACC],
    output logic signed [GRAM_W-1:0] o_entry_q[NUM_ACC]
);

  localparam int PROD_W = 2 * MANT_W;
  localparam int PAIR_W = PROD_W + 1;

  // ---------------------------------------------------------------------------
  // Products conj(a) b
  // ---------------------------------------------------------------------------
  logic                     add_r    [    1:2];
  logic signed [PROD_W-1:0] prod_ii_r[NUM_ACC];
  logic signed [PROD_W-1:0] prod_qq_r[NUM_ACC];
  logic signed [PROD_W-1:0] prod_iq_r[NUM_ACC];
  logic signed [PROD_W-1:0] prod_qi_r[NUM_ACC];
  logic signed [PAIR_W-1:0] pair_re_r[NUM_ACC];
  logic signed [PAIR_W-1:0] pair_im_r[NUM_ACC];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_r[1] <= 1'b0;
      add_r[2] <= 1'b0;
    end else begin
      add_r[1] <= i_valid && i_sum;
      add_r[2] <= add_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_ACC; s++) begin
      prod_ii_r[s] <= PROD_W'(i_left[s].i) * PROD_W'(i_right[s].i);
      prod_qq_r[s] <= PROD_W'(i_left[s].q) * PROD_W'(i_right[s].q);
      prod_iq_r[s] <= PROD_W'(i_left[s].i) * PROD_W'(i_right[s].q);
      prod_qi_r[s] <= PROD_W'(i_left[s].q) * PROD_W'(i_right[s].i);
      pair_re_r[s] <= PAIR_W'(prod_ii_r[s]) + PAIR_W'(prod_qq_r[s]);
      pair_im_r[s] <= PAIR_W'(prod_iq_r[s]) - PAIR_W'(prod_qi_r[s]);
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  // I and Q are separate arrays, because Verilator 5.052 corrupts writes to a
  // member wider than 32 bits of a packed struct.
  logic signed [GRAM_W-1:0] acc_i_r[NUM_ACC];
  logic signed [GRAM_W-1:0] acc_q_r[NUM_ACC];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int s = 0; s < NUM_ACC; s++) begin
        acc_i_r[s] <= '0;
        acc_q_r[s] <= '0;
      end
    end else if (add_r[2]) begin
      for (int s = 0; s < NUM_ACC; s++) begin
        acc_i_r[s] <= acc_i_r[s] + GRAM_W'(pair_re_r[s]);
        acc_q_r[s] <= acc_q_r[s] + GRAM_W'(pair_im_r[s]);
      end
    end
  end

  assign o_entry_i = acc_i_r;
  assign o_entry_q = acc_q_r;
  assign o_busy = add_r[1] || add_r[2];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_clear_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> !add_r[2]);

  // 16384 products of two 16-bit mantissas stay inside 48 bits
  for (genvar s = 0; s < NUM_ACC; s++) begin : g_range
    localparam logic signed [GRAM_W-1:0] LIMIT = GRAM_W'(1) <<< (GRAM_W - 2);

    a_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        acc_i_r[s] < LIMIT && acc_i_r[s] > -LIMIT && acc_q_r[s] < LIMIT && acc_q_r[s] > -LIMIT);
  end
`endif

endmodule
