// =============================================================================
// tdv_solver_mac.sv : complex multiply, align and subtract pipeline
// =============================================================================
module tdv_solver_mac
  import tdv_solver_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  cmant_t      i_a,
    input  cmant_t      i_b,
    input  cacc_t       i_init,
    input  term_tag_t   i_tag,
    output logic        o_valid,
    output cacc_t       o_sum,
    output result_tag_t o_tag
);

  localparam int DROP = PROD_FRAC - ACC_FRAC;
  localparam int PHASE_W = 2;
  localparam int AMOUNT_W = SHIFT_W + 1;
  localparam int CTL_DELAY = 2;

  typedef logic signed [MULT_OUT_W-1:0] product_t;
  typedef logic [PHASE_W-1:0] phase_t;

  // Real products of a term in issue order
  localparam phase_t PHASE_RR = 2'd0;
  localparam phase_t PHASE_RI = 2'd1;
  localparam phase_t PHASE_IR = 2'd2;
  localparam phase_t PHASE_II = 2'd3;

  // One real product on its way to the accumulator
  typedef struct packed {
    logic                valid;
    phase_t              phase;
    logic                first;
    logic                last;
    logic                zero;
    logic                to_imag;
    logic                add;
    logic [AMOUNT_W-1:0] amount;
  } step_t;

  // ---------------------------------------------------------------------------
  // Operands, one real product a cycle
  // ---------------------------------------------------------------------------
  // A term is taken at most every fourth cycle. The products run rr, ri, ir,
  // ii, and the term registers hold until the last of them is issued.
  logic      op_valid_r;
  phase_t    op_phase_r;
  mant_t     op_a_r;
  mant_t     op_b_r;
  mant_t     a_imag_r;
  cmant_t    b_r;
  term_tag_t term_tag_r;
  cacc_t     term_init_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_valid_r <= 1'b0;
      op_phase_r <= '0;
    end else if (i_valid) begin
      op_valid_r <= 1'b1;
      op_phase_r <= PHASE_RR;
    end else if (op_valid_r) begin
      op_valid_r <= (op_phase_r != PHASE_II);
      op_phase_r <= op_phase_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      op_a_r      <= i_a.i;
      op_b_r      <= i_b.i;
      a_imag_r    <= i_a.q;
      b_r         <= i_b;
      term_tag_r  <= i_tag;
      term_init_r <= i_init;
    end else begin
      case (op_phase_r)
        PHASE_RR: op_b_r <= b_r.q;
        PHASE_RI: begin
          op_a_r <= a_imag_r;
          op_b_r <= b_r.i;
        end
        default:  op_b_r <= b_r.q;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Destination and sign of each product
  // ---------------------------------------------------------------------------
  // The accumulator subtracts the complex product. Conjugates are taken by
  // the sign of the cross products, so no operand is ever negated.
  step_t op_step;

  always_comb begin
    logic conj_a;
    logic conj_b;
    conj_a          = term_tag_r.conj_a;
    conj_b          = term_tag_r.conj_b;
    op_step.valid   = op_valid_r;
    op_step.phase   = op_phase_r;
    op_step.first   = term_tag_r.first;
    op_step.last    = term_tag_r.last;
    op_step.zero    = term_tag_r.zero;
    op_step.to_imag = (op_phase_r == PHASE_RI) || (op_phase_r == PHASE_IR);
    op_step.amount  = {1'b0, term_tag_r.shift} + AMOUNT_W'(DROP);
    case (op_phase_r)
      PHASE_RR: op_step.add = 1'b0;
      PHASE_RI: op_step.add = conj_b;
      PHASE_IR: op_step.add = conj_a;
      default:  op_step.add = !(conj_a || conj_b);
    endcase
  end

  // ---------------------------------------------------------------------------
  // Real product
  // ---------------------------------------------------------------------------
  product_t product;

  tdv_solver_mult #(
      .IN_W(MULT_IN_W)
  ) u_mult (
      .i_clk    (i_clk),
      .i_a      (MULT_IN_W'(op_a_r)),
      .i_b      (MULT_IN_W'(op_b_r)),
      .o_product(product)
  );

  step_t step_r[CTL_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < CTL_DELAY; stage++) step_r[stage] <= '0;
    end else begin
      step_r[0] <= op_step;
      for (int stage = 1; stage < CTL_DELAY; stage++) step_r[stage] <= step_r[stage-1];
    end
  end

  // The initial value and the result tag are taken with the first product of
  // a term and hold until its last product is accumulated.
  step_t       product_step;
  cacc_t       side_init_r;
  result_tag_t side_result_r;

  assign product_step = step_r[CTL_DELAY-1];

  always_ff @(posedge i_clk) begin
    if (product_step.valid && product_step.phase == PHASE_RR) begin
      side_init_r         <= term_init_r;
      side_result_r.op    <= term_tag_r.op;
      side_result_r.row   <= term_tag_r.row;
      side_result_r.exp   <= term_tag_r.exp;
      side_result_r.scale <= term_tag_r.scale;
    end
  end

  // ---------------------------------------------------------------------------
  // Alignment to the accumulator exponent
  // ---------------------------------------------------------------------------
  // The zero flag and the shift amount are spent in the alignment.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t align_step_r;
  /* verilator lint_on UNUSEDSIGNAL */
  acc_t  align_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      align_step_r <= '0;
    end else begin
      align_step_r <= product_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (product_step.zero) align_r <= '0;
    else align_r <= ACC_W'(product >>> product_step.amount);
  end

  // ---------------------------------------------------------------------------
  // Accumulator
  // ---------------------------------------------------------------------------
  cacc_t       acc_r;
  acc_t        acc_part;
  acc_t        acc_sum;
  logic        out_valid_r;
  result_tag_t out_tag_r;

  // A dot product starts from its initial value in the first product that
  // reaches each part.
  always_comb begin
    logic start;
    start = align_step_r.first
            && (align_step_r.phase == PHASE_RR || align_step_r.phase == PHASE_RI);
    if (align_step_r.to_imag) acc_part = start ? side_init_r.q : acc_r.q;
    else acc_part = start ? side_init_r.i : acc_r.i;
    acc_sum = align_step_r.add ? acc_part + align_r : acc_part - align_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= align_step_r.valid && align_step_r.last && (align_step_r.phase == PHASE_II);
    end
  end

  always_ff @(posedge i_clk) begin
    if (align_step_r.valid) begin
      if (align_step_r.to_imag) acc_r.q <= acc_sum;
      else acc_r.i <= acc_sum;
      out_tag_r <= side_result_r;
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
  a_four_cycle_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !op_valid_r || (op_phase_r == PHASE_II));
`endif

endmodule
