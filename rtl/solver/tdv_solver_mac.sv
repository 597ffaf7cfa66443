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
  localparam int DROP = PROD_FRAC - ACC_FRAC;

  typedef logic signed [MULT_OUT_W-1:0] product_t;

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------
  product_t prod_rr;
  product_t prod_ii;
  product_t prod_ri;
  product_t prod_ir;

  tdv_solver_mult #(
      .IN_W(MULT_IN_W)
  ) u_mult_rr (
      .i_clk    (i_clk),
      .i_a      (MULT_IN_W'(i_a.i)),
      .i_b      (MULT_IN_W'(i_b.i)),
      .o_product(prod_rr)
  );

  tdv_solver_mult #(
      .IN_W(MULT_IN_W)
  ) u_mult_ii (
      .i_clk    (i_clk),
      .i_a      (MULT_IN_W'(i_a.q)),
      .i_b      (MULT_IN_W'(i_b.q)),
      .o_product(prod_ii)
  );

  tdv_solver_mult #(
      .IN_W(MULT_IN_W)
  ) u_mult_ri (
      .i_clk    (i_clk),
      .i_a      (MULT_IN_W'(i_a.i)),
      .i_b      (MULT_IN_W'(i_b.q)),
      .o_product(prod_ri)
  );

  tdv_solver_mult #(
      .IN_W(MULT_IN_W)
  ) u_mult_ir (
      .i_clk    (i_clk),
      .i_a      (MULT_IN_W'(i_a.q)),
      .i_b      (MULT_IN_W'(i_b.i)),
      .o_product(prod_ir)
  );

  // ---------------------------------------------------------------------------
  // Side band through the multipliers
  // ---------------------------------------------------------------------------
  logic      valid_r[MULT_LATENCY];
  term_tag_t tag_r  [MULT_LATENCY];
  cacc_t     init_r [MULT_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < MULT_LATENCY; stage++) valid_r[stage] <= 1'b0;
    end else begin
      valid_r[0] <= i_valid;
      for (int stage = 1; stage < MULT_LATENCY; stage++) valid_r[stage] <= valid_r[stage-1];
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[0]  <= i_tag;
    init_r[0] <= i_init;
    for (int stage = 1; stage < MULT_LATENCY; stage++) begin
      tag_r[stage]  <= tag_r[stage-1];
      init_r[stage] <= init_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Complex combine
  // ---------------------------------------------------------------------------
  // Conjugates are taken here by the signs of the cross products, so no
  // operand is ever negated.
  logic               comb_valid_r;
  logic [SHIFT_W-1:0] comb_shift_r;
  logic               comb_first_r;
  logic               comb_last_r;
  result_tag_t        comb_result_r;
  cacc_t     comb_init_r;
  product_t  comb_i_r;
  product_t  comb_q_r;
  product_t  comb_i_nxt;
  product_t  comb_q_nxt;

  logic conj_a;
  logic conj_b;
  logic zero;

  assign conj_a = tag_r[MULT_LATENCY-1].conj_a;
  assign conj_b = tag_r[MULT_LATENCY-1].conj_b;
  assign zero   = tag_r[MULT_LATENCY-1].zero;

  always_comb begin
    case ({
      conj_a, conj_b
    })
      2'b00: begin
        comb_i_nxt = prod_rr - prod_ii;
        comb_q_nxt = prod_ri + prod_ir;
      end
      2'b10: begin
        comb_i_nxt = prod_rr + prod_ii;
        comb_q_nxt = prod_ri - prod_ir;
      end
      2'b01: begin
        comb_i_nxt = prod_rr + prod_ii;
        comb_q_nxt = prod_ir - prod_ri;
      end
      default: begin
        comb_i_nxt = prod_rr - prod_ii;
        comb_q_nxt = -(prod_ri + prod_ir);
      end
    endcase
    if (zero) begin
      comb_i_nxt = '0;
      comb_q_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comb_valid_r <= 1'b0;
    end else begin
      comb_valid_r <= valid_r[MULT_LATENCY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    comb_shift_r        <= tag_r[MULT_LATENCY-1].shift;
    comb_first_r        <= tag_r[MULT_LATENCY-1].first;
    comb_last_r         <= tag_r[MULT_LATENCY-1].last;
    comb_result_r.op    <= tag_r[MULT_LATENCY-1].op;
    comb_result_r.row   <= tag_r[MULT_LATENCY-1].row;
    comb_result_r.exp   <= tag_r[MULT_LATENCY-1].exp;
    comb_result_r.scale <= tag_r[MULT_LATENCY-1].scale;
    comb_init_r <= init_r[MULT_LATENCY-1];
    comb_i_r    <= comb_i_nxt;
    comb_q_r    <= comb_q_nxt;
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
`endif

endmodule
