// =============================================================================
// tdv_solver_shell.sv : solver netlist behind the RTL ports
// =============================================================================
module tdv_solver
  import tdv_adapt_pkg::*;
  import tdv_solver_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_load_en,
    input  logic                           i_load_rhs,
    input  logic       [UNKNOWN_IDX_W-1:0] i_load_row,
    input  logic       [UNKNOWN_IDX_W-1:0] i_load_col,
    input  cgram_t                         i_load_data,
    input  logic                           i_start,
    input  logic                           i_abort,
    input  logic       [UNKNOWN_CNT_W-1:0] i_size,
    input  logic       [     LAMBDA_W-1:0] i_lambda,
    input  logic       [     LAMBDA_W-1:0] i_epsilon,
    input  logic       [      PIVOT_W-1:0] i_pivot_min,
    output logic                           o_busy,
    output logic                           o_done,
    output logic                           o_reject,
    input  logic       [UNKNOWN_IDX_W-1:0] i_sol_idx,
    output csolution_t                     o_sol
);

  tdv_solver_netlist u_netlist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load_en  (i_load_en),
      .i_load_rhs (i_load_rhs),
      .i_load_row (i_load_row),
      .i_load_col (i_load_col),
      .i_load_data(i_load_data),
      .i_start    (i_start),
      .i_abort    (i_abort),
      .i_size     (i_size),
      .i_lambda   (i_lambda),
      .i_epsilon  (i_epsilon),
      .i_pivot_min(i_pivot_min),
      .o_busy     (o_busy),
      .o_done     (o_done),
      .o_reject   (o_reject),
      .i_sol_idx  (i_sol_idx),
      .o_sol      (o_sol)
  );

  // ---------------------------------------------------------------------------
  // Known control outputs
  // ---------------------------------------------------------------------------
  logic [2:0] control;
  int         unknown_cycles;

  assign control = {o_busy, o_done, o_reject};

  initial unknown_cycles = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && ^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      $display("FAIL: unknown control output %b at %0t", control, $time);
    end
  end

endmodule
