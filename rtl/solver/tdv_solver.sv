// =============================================================================
// tdv_solver.sv : complex Cholesky solver with Tikhonov term
// =============================================================================
module tdv_solver
  import tdv_adapt_pkg::*;
  import tdv_solver_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    // Load port
    input  logic                     i_load_en,
    input  logic                     i_load_rhs,
    input  logic [UNKNOWN_IDX_W-1:0] i_load_row,
    input  logic [UNKNOWN_IDX_W-1:0] i_load_col,
    input  cgram_t                   i_load_data,
    // Solve
    input  logic                     i_start,
    input  logic                     i_abort,
    input  logic [UNKNOWN_CNT_W-1:0] i_size,
    input  logic [     LAMBDA_W-1:0] i_lambda,
    input  logic [     LAMBDA_W-1:0] i_epsilon,
    input  logic [      PIVOT_W-1:0] i_pivot_min,
    output logic                     o_busy,
    output logic                     o_done,
    output logic                     o_reject,
    // Solution read port
    input  logic [UNKNOWN_IDX_W-1:0] i_sol_idx,
    output csolution_t               o_sol
);

  localparam int M_HIGH_W = 2 * GRAM_W - RAM_W;
  localparam int L_HIGH_W = 2 * MANT_W - RAM_W;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                            busy;
  logic                            prep_start;
  logic                            prep_wr_valid;
  logic        [UNKNOWN_IDX_W-1:0] prep_wr_index;
  acc_t                            prep_wr_diag;
  logic signed [      SCALE_W-1:0] prep_wr_scale;
  logic                            prep_done;
  logic                            prep_bad;
  logic                            m_rd_en;
  logic        [   RAM_ADDR_W-1:0] m_rd_addr;
  cgram_t                          m_rd_data;
  logic                            l_en;
  logic                            l_wr;
  logic        [   RAM_ADDR_W-1:0] l_addr;
  cmant_t                          l_wdata;
  cmant_t                          l_rdata;
  logic                            mac_in_valid;
  cmant_t                          mac_a;
  cmant_t                          mac_b;
  cacc_t                           mac_init;
  term_tag_t                       mac_in_tag;
  logic                            mac_out_valid;
  cacc_t                           mac_sum;
  result_tag_t                     mac_out_tag;
  logic                            pivot_valid;
  logic                            pivot_bad;
  rfloat_t                         pivot_recip;
  logic        [       NORM_W-1:0] pivot_norm;
  exp_t                            pivot_norm_exp;
  logic                            scale_valid;
  dest_t                           scale_dest;
  cmant_t                          scale_fixed;
  cfloat_t                         scale_float;
  logic                            sol_wr;
  logic        [UNKNOWN_IDX_W-1:0] sol_wr_index;
  csolution_t                      sol_wr_data;

  tdv_solver_ctrl u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (i_start),
      .i_abort         (i_abort),
      .i_size          (i_size),
      .i_pivot_min     (i_pivot_min),
      .o_busy          (busy),
      .o_done          (o_done),
      .o_reject        (o_reject),
      .o_prep_start    (prep_start),
      .i_prep_wr_valid (prep_wr_valid),
      .i_prep_wr_index (prep_wr_index),
      .i_prep_wr_diag  (prep_wr_diag),
      .i_prep_wr_scale (prep_wr_scale),
      .i_prep_done     (prep_done),
      .i_prep_bad      (prep_bad),
      .o_m_rd_en       (m_rd_en),
      .o_m_rd_addr     (m_rd_addr),
      .i_m_rd_data     (m_rd_data),
      .o_l_en          (l_en),
      .o_l_wr          (l_wr),
      .o_l_addr        (l_addr),
      .o_l_wdata       (l_wdata),
      .i_l_rdata       (l_rdata),
      .o_mac_valid     (mac_in_valid),
      .o_mac_a         (mac_a),
      .o_mac_b         (mac_b),
      .o_mac_init      (mac_init),
      .o_mac_tag       (mac_in_tag),
      .i_pivot_valid   (pivot_valid),
      .i_pivot_bad     (pivot_bad),
      .i_pivot_recip   (pivot_recip),
      .i_pivot_norm    (pivot_norm),
      .i_pivot_norm_exp(pivot_norm_exp),
      .i_scale_valid   (scale_valid),
      .i_scale_op      (scale_dest.op),
      .i_scale_row     (scale_dest.row),
      .i_scale_fixed   (scale_fixed),
      .i_scale_float   (scale_float),
      .o_sol_wr        (sol_wr),
      .o_sol_wr_index  (sol_wr_index),
      .o_sol_wr_data   (sol_wr_data)
  );

  assign o_busy = busy;

  // An abort clears the arithmetic units through their synchronous reset,
  // so no result of the aborted solve reaches the control afterwards.
  logic arith_rst_n;

  assign arith_rst_n = i_rst_n && !(i_abort && busy);

  // ---------------------------------------------------------------------------
  // Diagonal copy for the Tikhonov term
  // ---------------------------------------------------------------------------
  // The real diagonal is kept in flops as it is loaded, so preparation needs
  // no store reads. Like the store, it keeps its contents through reset.
  logic signed [DIAG_W-1:0] diag_r[MAX_UNKNOWNS];
  logic                     load_ok;

  assign load_ok = i_load_en && !busy;

  always_ff @(posedge i_clk) begin
    if (load_ok && !i_load_rhs && (i_load_row == i_load_col)) begin
      diag_r[i_load_row] <= i_load_data.i;
    end
  end

  tdv_solver_prep u_prep (
      .i_clk     (i_clk),
      .i_rst_n   (arith_rst_n),
      .i_start   (prep_start),
      .i_size    (i_size),
      .i_lambda  (i_lambda),
      .i_epsilon (i_epsilon),
      .i_diag    (diag_r),
      .o_wr_valid(prep_wr_valid),
      .o_wr_index(prep_wr_index),
      .o_wr_diag (prep_wr_diag),
      .o_wr_scale(prep_wr_scale),
      .o_done    (prep_done),
      .o_bad     (prep_bad)
  );

  // ---------------------------------------------------------------------------
  // Matrix store: upper triangle by columns, then the cross vector
  // ---------------------------------------------------------------------------
  logic                  m_en;
  logic                  m_wr;
  logic [RAM_ADDR_W-1:0] m_addr;
  logic [     RAM_W-1:0] m_wdata_low;
  logic [     RAM_W-1:0] m_wdata_high;
  logic [     RAM_W-1:0] m_rdata_low;
  // The upper bits of the second word are padding.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     RAM_W-1:0] m_rdata_high;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    m_en         = m_rd_en;
    m_wr         = 1'b0;
    m_addr       = m_rd_addr;
    m_wdata_low  = {i_load_data.q[RAM_W-GRAM_W-1:0], i_load_data.i};
    m_wdata_high = RAM_W'(i_load_data.q[GRAM_W-1:RAM_W-GRAM_W]);
    if (load_ok) begin
      m_en   = 1'b1;
      m_wr   = 1'b1;
      m_addr = i_load_rhs ? RAM_ADDR_W'(RHS_BASE) + RAM_ADDR_W'(i_load_row)
                          : upper_base(i_load_col) + RAM_ADDR_W'(i_load_row);
    end
  end

  tdv_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_m_low (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (m_en),
      .i_wr   (m_wr),
      .i_addr (m_addr),
      .i_wdata(m_wdata_low),
      .i_wmask('1),
      .o_rdata(m_rdata_low)
  );

  tdv_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_m_high (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (m_en),
      .i_wr   (m_wr),
      .i_addr (m_addr),
      .i_wdata(m_wdata_high),
      .i_wmask('1),
      .o_rdata(m_rdata_high)
  );

  assign m_rd_data.i = $signed(m_rdata_low[GRAM_W-1:0]);
  assign m_rd_data.q = $signed({m_rdata_high[M_HIGH_W-1:0], m_rdata_low[RAM_W-1:GRAM_W]});

  // ---------------------------------------------------------------------------
  // Factor store: strict lower triangle by rows
  // ---------------------------------------------------------------------------
  logic [RAM_W-1:0] l_rdata_low;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_W-1:0] l_rdata_high;
  /* verilator lint_on UNUSEDSIGNAL */

  tdv_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_l_low (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (l_en),
      .i_wr   (l_wr),
      .i_addr (l_addr),
      .i_wdata({l_wdata.q[RAM_W-MANT_W-1:0], l_wdata.i}),
      .i_wmask('1),
      .o_rdata(l_rdata_low)
  );

  tdv_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_W)
  ) u_l_high (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (l_en),
      .i_wr   (l_wr),
      .i_addr (l_addr),
      .i_wdata({{(RAM_W - L_HIGH_W) {1'b0}}, l_wdata.q[MANT_W-1:RAM_W-MANT_W]}),
      .i_wmask('1),
      .o_rdata(l_rdata_high)
  );

  assign l_rdata.i = $signed(l_rdata_low[MANT_W-1:0]);
  assign l_rdata.q = $signed({l_rdata_high[L_HIGH_W-1:0], l_rdata_low[RAM_W-1:MANT_W]});

  // ---------------------------------------------------------------------------
  // Arithmetic
  // ---------------------------------------------------------------------------
  tdv_solver_mac u_mac (
      .i_clk  (i_clk),
      .i_rst_n(arith_rst_n),
      .i_valid(mac_in_valid),
      .i_a    (mac_a),
      .i_b    (mac_b),
      .i_init (mac_init),
      .i_tag  (mac_in_tag),
      .o_valid(mac_out_valid),
      .o_sum  (mac_sum),
      .o_tag  (mac_out_tag)
  );

  // The reciprocal square root and the scaling stage share one multiplier,
  // because a pivot is only computed while no scaled result is in flight.
  logic                         rsqrt_busy;
  logic                         rsqrt_mult_start;
  logic signed [ MULT_IN_W-1:0] rsqrt_mult_a;
  logic signed [ MULT_IN_W-1:0] rsqrt_mult_b;
  logic                         scale_mult_start;
  logic signed [ MULT_IN_W-1:0] scale_mult_a;
  logic signed [ MULT_IN_W-1:0] scale_mult_b;
  logic signed [MULT_OUT_W-1:0] mult_product;
  // The product is taken at a fixed latency by each user.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                         mult_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  tdv_solver_rsqrt u_rsqrt (
      .i_clk         (i_clk),
      .i_rst_n       (arith_rst_n),
      .i_valid       (mac_out_valid && mac_out_tag.op == OP_DIAG),
      .i_value       (mac_sum.i),
      .o_valid       (pivot_valid),
      .o_bad         (pivot_bad),
      .o_recip       (pivot_recip),
      .o_norm        (pivot_norm),
      .o_norm_exp    (pivot_norm_exp),
      .o_busy        (rsqrt_busy),
      .o_mult_start  (rsqrt_mult_start),
      .o_mult_a      (rsqrt_mult_a),
      .o_mult_b      (rsqrt_mult_b),
      .i_mult_product(mult_product)
  );

  tdv_solver_mult_serial #(
      .IN_W(MULT_IN_W)
  ) u_mult (
      .i_clk    (i_clk),
      .i_rst_n  (arith_rst_n),
      .i_start  (rsqrt_mult_start || scale_mult_start),
      .i_a      (rsqrt_busy ? rsqrt_mult_a : scale_mult_a),
      .i_b      (rsqrt_busy ? rsqrt_mult_b : scale_mult_b),
      .o_valid  (mult_valid),
      .o_product(mult_product)
  );

  dest_t mac_dest;

  assign mac_dest.op  = mac_out_tag.op;
  assign mac_dest.row = mac_out_tag.row;

  tdv_solver_scale u_scale (
      .i_clk  (i_clk),
      .i_rst_n(arith_rst_n),
      .i_valid(mac_out_valid && mac_out_tag.op != OP_DIAG),
      .i_sum  (mac_sum),
      .i_exp  (mac_out_tag.exp),
      .i_scale(mac_out_tag.scale),
      .i_dest (mac_dest),
      .o_valid(scale_valid),
      .o_dest (scale_dest),
      .o_fixed(scale_fixed),
      .o_float(scale_float),
      .o_mult_start  (scale_mult_start),
      .o_mult_a      (scale_mult_a),
      .o_mult_b      (scale_mult_b),
      .i_mult_product(mult_product)
  );

  // ---------------------------------------------------------------------------
  // Solution store and read port
  // ---------------------------------------------------------------------------
  csolution_t sol_r[MAX_UNKNOWNS];
  csolution_t sol_out_r;
  csolution_t sol_read;
  select_t    sol_sel;

  assign sol_sel = one_hot(i_sol_idx);

  always_comb begin
    sol_read = '0;
    for (int index = 0; index < MAX_UNKNOWNS; index++) begin
      sol_read |= sol_r[index] & {$bits(csolution_t){sol_sel[index]}};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int index = 0; index < MAX_UNKNOWNS; index++) sol_r[index] <= '0;
      sol_out_r <= '0;
    end else begin
      if (sol_wr) sol_r[sol_wr_index] <= sol_wr_data;
      sol_out_r <= sol_read;
    end
  end

  assign o_sol = sol_out_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_en |-> !busy);
  a_load_upper :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_load_en && !i_load_rhs) |-> (i_load_row <= i_load_col));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy);
  a_done_ends_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !busy);
  a_sol_write_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sol_wr |-> busy);
  a_mult_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(rsqrt_busy && scale_mult_start));
  a_no_x_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_load_en, i_start, busy, o_done}));
`endif

endmodule
