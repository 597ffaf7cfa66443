// =============================================================================
// tdv_align_recip.sv : mantissa reciprocal by table seed and Newton steps
// =============================================================================
module tdv_align_recip
  import tdv_align_pkg::*;
  import tdv_align_seed_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_valid,
    input  logic [MANT_W-1:0] i_mant,
    output logic              o_valid,
    output logic [MANT_W-1:0] o_recip
);

  localparam int NEWTON_STEPS = 2;
  localparam int PROD_W = 2 * MANT_W;
  localparam int SEED_IDX_W = $clog2(SEED_ENTRIES);
  localparam logic [PROD_W:0] TWO = (PROD_W + 1)'(1) << (2 * MANT_FRAC + 1);

  // ---------------------------------------------------------------------------
  // Seed
  // ---------------------------------------------------------------------------
  logic [      MANT_W-1:0] mant_r         [NEWTON_STEPS+1];
  logic [      MANT_W-1:0] recip_r        [NEWTON_STEPS+1];
  logic [  SEED_IDX_W-1:0] seed_index;
  logic [NEWTON_STEPS*3:0] valid_r;
  logic [      MANT_W-1:0] result_r;
  logic                    result_valid_r;

  assign seed_index = i_mant[MANT_FRAC-1-:SEED_IDX_W];

  always_ff @(posedge i_clk) begin
    mant_r[0]  <= i_mant;
    recip_r[0] <= RECIP_SEED[seed_index];
  end

  // ---------------------------------------------------------------------------
  // Newton steps, r' = r (2 - m r)
  // ---------------------------------------------------------------------------
  for (genvar step = 0; step < NEWTON_STEPS; step++) begin : g_step
    logic [PROD_W-1:0] mr_r;
    logic [MANT_W-1:0] mant_a_r;
    logic [MANT_W-1:0] mant_b_r;
    logic [MANT_W-1:0] recip_a_r;
    logic [MANT_W-1:0] recip_b_r;
    logic [MANT_W-1:0] error_r;
    logic [  PROD_W:0] error_full;
    logic [PROD_W-1:0] next_full;

    always_comb begin
      error_full = TWO - (PROD_W + 1)'(mr_r);
      next_full  = PROD_W'(recip_b_r) * PROD_W'(error_r);
    end

    always_ff @(posedge i_clk) begin
      mr_r            <= PROD_W'(mant_r[step]) * PROD_W'(recip_r[step]);
      mant_a_r        <= mant_r[step];
      recip_a_r       <= recip_r[step];
      error_r         <= MANT_W'(error_full >> MANT_FRAC);
      mant_b_r        <= mant_a_r;
      recip_b_r       <= recip_a_r;
      recip_r[step+1] <= MANT_W'(next_full >> MANT_FRAC);
      mant_r[step+1]  <= mant_b_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Valid
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[NEWTON_STEPS*3-1:0], i_valid};
    end
  end

  // The result is held until the next one, so a caller may read it late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_valid_r <= 1'b0;
      result_r       <= '0;
    end else if (i_clear) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= valid_r[NEWTON_STEPS*3];
      if (valid_r[NEWTON_STEPS*3]) begin
        result_r <= recip_r[NEWTON_STEPS];
      end
    end
  end

  assign o_valid = result_valid_r;
  assign o_recip = result_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_mant[MANT_W-1]);
  initial begin
    assert (RECIP_LATENCY == NEWTON_STEPS * 3 + 2)
    else $error("tdv_align_recip: RECIP_LATENCY does not match the pipeline");
  end
`endif

endmodule
