// =============================================================================
// tdv_solver_reset_tb.sv : solver netlist from unknown state
// =============================================================================
module tdv_solver_reset_tb;
  import tdv_adapt_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 200;
  localparam int SOLVE_LIMIT = 20000;
  localparam int UNKNOWNS = 4;
  localparam int PIVOT_DEFAULT = 'h40;

  logic                           clk;
  logic                           rst_n;
  logic                           load_en;
  logic                           load_rhs;
  logic       [UNKNOWN_IDX_W-1:0] load_row;
  logic       [UNKNOWN_IDX_W-1:0] load_col;
  cgram_t                         load_data;
  logic                           start;
  logic                           abort;
  logic                           busy;
  logic                           done;
  logic                           reject;
  logic       [UNKNOWN_IDX_W-1:0] sol_idx;
  csolution_t                     sol;
  int                             errors;
  int                             waited;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tdv_solver u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_load_en  (load_en),
      .i_load_rhs (load_rhs),
      .i_load_row (load_row),
      .i_load_col (load_col),
      .i_load_data(load_data),
      .i_start    (start),
      .i_abort    (abort),
      .i_size     (UNKNOWN_CNT_W'(UNKNOWNS)),
      .i_lambda   (LAMBDA_W'(0)),
      .i_epsilon  (LAMBDA_W'(0)),
      .i_pivot_min(PIVOT_W'(PIVOT_DEFAULT)),
      .o_busy     (busy),
      .o_done     (done),
      .o_reject   (reject),
      .i_sol_idx  (sol_idx),
      .o_sol      (sol)
  );

  task automatic load_entry(input logic rhs, input int row, input int col, input longint re,
                            input longint im);
    #1;
    load_en     = 1'b1;
    load_rhs    = rhs;
    load_row    = UNKNOWN_IDX_W'(row);
    load_col    = UNKNOWN_IDX_W'(col);
    load_data.i = GRAM_W'(re);
    load_data.q = GRAM_W'(im);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Reset from unknown state, idle, then a diagonally dominant solve
  // ---------------------------------------------------------------------------
  initial begin
    errors    = 0;
    rst_n     = 1'b0;
    load_en   = 1'b0;
    load_rhs  = 1'b0;
    load_row  = '0;
    load_col  = '0;
    load_data = '0;
    start     = 1'b0;
    abort     = 1'b0;
    sol_idx   = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);

    for (int row = 0; row < UNKNOWNS; row++) begin
      for (int col = row; col < UNKNOWNS; col++) begin
        load_entry(1'b0, row, col, (row == col) ? 64'sd1 <<< 40 : 64'sd3 <<< 34,
                   (row == col) ? 0 : 64'sd1 <<< 33);
      end
    end
    for (int row = 0; row < UNKNOWNS; row++) begin
      load_entry(1'b1, row, 0, (64'sd1 <<< 38) * (row + 1), -(64'sd1 <<< 36));
    end
    #1 load_en = 1'b0;
    @(posedge clk);
    #1 start = 1'b1;
    @(posedge clk);
    #1 start = 1'b0;
    waited = 0;
    while (done !== 1'b1 && waited < SOLVE_LIMIT) begin
      @(posedge clk);
      #1 waited++;
    end
    if (done !== 1'b1) begin
      errors++;
      $display("FAIL: no done within %0d cycles", SOLVE_LIMIT);
    end else if (reject !== 1'b0) begin
      errors++;
      $display("FAIL: diagonally dominant system rejected");
    end
    @(posedge clk);

    // -------------------------------------------------------------------------
    // Solution read-back
    // -------------------------------------------------------------------------
    for (int unknown = 0; unknown < UNKNOWNS; unknown++) begin
      #1 sol_idx = UNKNOWN_IDX_W'(unknown);
      @(posedge clk);
      #1;
      if (^sol === 1'bx) begin
        errors++;
        $display("FAIL: unknown %0d read back as %h", unknown, sol);
      end
    end

    repeat (IDLE_CYCLES) @(posedge clk);
    #1;
    if (u_dut.unknown_cycles != 0 || errors != 0) begin
      $display("FAIL: %0d cycles with an unknown control output, %0d errors", u_dut.unknown_cycles,
               errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
