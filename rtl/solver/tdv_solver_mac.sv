// =============================================================================
// tdv_solver_mac.sv : complex multiply, align and subtract pipeline
// =============================================================================
module tdv_solver_mac
  import tdv_solver_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  cmant_t    i_a,
    input  cmant_t    i_b,
    input  cacc_t     i_init,
    input  term_tag_t i_tag,
    output logic      o_valid,
    output cacc_t     o_sum,
    output result_tag_t o_tag
);

  localparam int MULT_LATENCY = 2;
  localparam int TAG_DELAY = MULT_LATENCY;
  localparam int DROP = PROD_FRAC - ACC_FRAC;

  typedef logic signed [MULT_OUT_W-1:0] product_t;

  // ---------------------------------------------------------------------------
  // Operands, two cycles a term
  // ---------------------------------------------------------------------------
  // A term is taken at most every other cycle. The real part of a goes to the
  // multipliers in the first cycle and the imaginary part in the second.
  logic      half_valid_r;
  logic      second_r;
  mant_t     a_part_r;
  mant_t     a_imag_r;
  cmant_t    b_r;
  term_tag_t term_tag_r;
  cacc_t     term_init_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_r <= 1'b0;
      second_r     <= 1'b0;
    end else begin
      half_valid_r <= i_valid;
      second_r     <= half_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      a_part_r    <= i_a.i;
      a_imag_r    <= i_a.q;
      b_r         <= i_b;
      term_tag_r  <= i_tag;
      term_init_r <= i_init;
    end else begin
      a_part_r <= a_imag_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------
  product_t prod_real;
  product_t prod_imag;

  tdv_solver_mult #(
      .IN_W(MULT_IN_W)
  ) u_mult_real (
      .i_clk    (i_clk),
      .i_a      (MULT_IN_W'(a_part_r)),
      .i_b      (MULT_IN_W'(b_r.i)),
      .o_product(prod_real)
  );

  tdv_solver_mult #(
      .IN_W(MULT_IN_W)
  ) u_mult_imag (
      .i_clk    (i_clk),
      .i_a      (MULT_IN_W'(a_part_r)),
      .i_b      (MULT_IN_W'(b_r.q)),
      .o_product(prod_imag)
  );

  // ---------------------------------------------------------------------------
  // Side band through the multipliers
  // ---------------------------------------------------------------------------
  logic      valid_r[TAG_DELAY];
  term_tag_t tag_r  [TAG_DELAY];
  cacc_t     init_r [TAG_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < TAG_DELAY; stage++) valid_r[stage] <= 1'b0;
    end else begin
      valid_r[0] <= second_r;
      for (int stage = 1; stage < TAG_DELAY; stage++) valid_r[stage] <= valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0]  <= term_tag_r;
    init_r[0] <= term_init_r;
    for (int stage = 1; stage < TAG_DELAY; stage++) begin
      tag_r[stage]  <= tag_r[stage-1];
      init_r[stage] <= init_r[stage-1];
    end
  end

  // Products of the real part of a, one cycle ahead of the imaginary ones
  product_t prod_rr_r;
  product_t prod_ri_r;

  always_ff @(posedge i_clk) begin
    prod_rr_r <= prod_real;
    prod_ri_r <= prod_imag;
  end

  // ---------------------------------------------------------------------------
  // Complex combine, low half then high half
  // ---------------------------------------------------------------------------
  // Conjugates are taken here by the signs of the cross products, so no
  // operand is ever negated. Both operands of a conjugate pair are never
  // conjugated together, so each part is one sum or one difference, and the
  // 84-bit adders are split into two registered halves with the carry between.
  localparam int HALF_W = MULT_OUT_W / 2;
  localparam int HIGH_W = MULT_OUT_W - HALF_W;

  typedef struct packed {
    logic [HIGH_W-1:0] x_high;
    logic [HIGH_W-1:0] y_high;
    logic [HALF_W-1:0] low;
    logic              carry;
  } split_sum_t;

  function automatic split_sum_t low_half(input product_t x, input product_t y, input logic subtract);
    split_sum_t                  result;
    logic       [MULT_OUT_W-1:0] x_bits;
    logic       [MULT_OUT_W-1:0] operand;
    logic       [    HALF_W:0]   low;
    x_bits          = unsigned'(x);
    operand         = subtract ? ~unsigned'(y) : unsigned'(y);
    low             = (HALF_W + 1)'(x_bits[HALF_W-1:0]) + (HALF_W + 1)'(operand[HALF_W-1:0])
                      + (HALF_W + 1)'(subtract);
    result.x_high   = x_bits[MULT_OUT_W-1:HALF_W];
    result.y_high   = operand[MULT_OUT_W-1:HALF_W];
    result.low      = low[HALF_W-1:0];
    result.carry    = low[HALF_W];
    return result;
  endfunction

  product_t prod_ir;
  product_t prod_ii;
  logic     conj_a;
  logic     conj_b;
  logic     zero;

  assign prod_ir = prod_real;
  assign prod_ii = prod_imag;
  assign conj_a = tag_r[TAG_DELAY-1].conj_a;
  assign conj_b = tag_r[TAG_DELAY-1].conj_b;
  assign zero   = tag_r[TAG_DELAY-1].zero;

  // Real part rr -+ ii, imaginary part ri +- ir, or ir - ri for a conjugate b
  logic       half_valid_sum_r;
  // The conjugate and zero flags are spent in the low half.
  /* verilator lint_off UNUSEDSIGNAL */
  term_tag_t  half_tag_r;
  /* verilator lint_on UNUSEDSIGNAL */
  cacc_t      half_init_r;
  split_sum_t half_i_r;
  split_sum_t half_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_valid_sum_r <= 1'b0;
    end else begin
      half_valid_sum_r <= valid_r[TAG_DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    half_tag_r  <= tag_r[TAG_DELAY-1];
    half_init_r <= init_r[TAG_DELAY-1];
    if (zero) begin
      half_i_r <= '0;
      half_q_r <= '0;
    end else begin
      half_i_r <= low_half(prod_rr_r, prod_ii, !(conj_a ^ conj_b));
      if (conj_b) half_q_r <= low_half(prod_ir, prod_ri_r, 1'b1);
      else half_q_r <= low_half(prod_ri_r, prod_ir, conj_a);
    end
  end

  logic               comb_valid_r;
  logic [SHIFT_W-1:0] comb_shift_r;
  logic               comb_first_r;
  logic               comb_last_r;
  result_tag_t        comb_result_r;
  cacc_t              comb_init_r;
  product_t           comb_i_r;
  product_t           comb_q_r;

  function automatic product_t high_half(input split_sum_t half);
    logic [HIGH_W-1:0] high;
    high = half.x_high + half.y_high + HIGH_W'(half.carry);
    return $signed({high, half.low});
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r <= 1'b0;
    end else begin
      comb_valid_r <= half_valid_sum_r;
    end
  end

  always_ff @(posedge i_clk) begin
    comb_shift_r        <= half_tag_r.shift;
    comb_first_r        <= half_tag_r.first;
    comb_last_r         <= half_tag_r.last;
    comb_result_r.op    <= half_tag_r.op;
    comb_result_r.row   <= half_tag_r.row;
    comb_result_r.exp   <= half_tag_r.exp;
    comb_result_r.scale <= half_tag_r.scale;
    comb_init_r         <= half_init_r;
    comb_i_r            <= high_half(half_i_r);
    comb_q_r            <= high_half(half_q_r);
  end

  // ---------------------------------------------------------------------------
  // Alignment to the accumulator exponent
  // ---------------------------------------------------------------------------
  logic        align_valid_r;
  logic        align_first_r;
  logic        align_last_r;
  result_tag_t align_result_r;
  cacc_t     align_init_r;
  cacc_t     align_r;
  cacc_t     align_nxt;

  always_comb begin
    logic [SHIFT_W:0] amount;
    amount      = {1'b0, comb_shift_r} + (SHIFT_W + 1)'(DROP);
    align_nxt.i = ACC_W'(comb_i_r >>> amount);
    align_nxt.q = ACC_W'(comb_q_r >>> amount);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_valid_r <= 1'b0;
    end else begin
      align_valid_r <= comb_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    align_first_r  <= comb_first_r;
    align_last_r   <= comb_last_r;
    align_result_r <= comb_result_r;
    align_init_r <= comb_init_r;
    align_r      <= align_nxt;
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  cacc_t     acc_r;
  cacc_t     acc_nxt;
  logic        out_valid_r;
  result_tag_t out_tag_r;

  always_comb begin
    cacc_t base;
    base      = align_first_r ? align_init_r : acc_r;
    acc_nxt.i = base.i - align_r.i;
    acc_nxt.q = base.q - align_r.q;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= align_valid_r & align_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (align_valid_r) begin
      acc_r     <= acc_nxt;
      out_tag_r <= align_result_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_sum   = acc_r;
  assign o_tag   = out_tag_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else if (i_valid) begin
      open_r <= !i_tag.last;
    end
  end

  // A dot product opens with first and closes with last, with nothing between.
  a_first_opens :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> (i_tag.first == !open_r));
  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
  a_one_conjugate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(i_tag.conj_a && i_tag.conj_b));
  a_two_cycle_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid);
`endif

endmodule
