// =============================================================================
// tb_solver.sv : solver unit testbench
// =============================================================================
module tb_solver;
  import tdv_adapt_pkg::*;

  localparam longint WATCHDOG_CYCLES = 200_000;
  localparam int RESET_CYCLES = 3;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #6.836 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                     load_en;
  logic                     load_rhs;
  logic [UNKNOWN_IDX_W-1:0] load_row;
  logic [UNKNOWN_IDX_W-1:0] load_col;
  cgram_t                   load_data;
  logic                     start;
  logic                     abort;
  logic [UNKNOWN_CNT_W-1:0] size;
  logic [     LAMBDA_W-1:0] lambda;
  logic [     LAMBDA_W-1:0] epsilon;
  logic [      PIVOT_W-1:0] pivot_min;
  logic                     busy;
  logic                     done;
  logic                     reject;
  logic [UNKNOWN_IDX_W-1:0] sol_idx;
  csolution_t               sol;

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
      .i_size     (size),
      .i_lambda   (lambda),
      .i_epsilon  (epsilon),
      .i_pivot_min(pivot_min),
      .o_busy     (busy),
      .o_done     (done),
      .o_reject   (reject),
      .i_sol_idx  (sol_idx),
      .o_sol      (sol)
  );

  // ---------------------------------------------------------------------------
  // Checks on the port protocol
  // ---------------------------------------------------------------------------
  // Done comes in the first cycle after busy falls, and reset clears busy.
  a_done_with_busy :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && $past(busy));
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |=> !busy);

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int           cases_file;
  int           results_file;
  int           case_count;
  int           errors;
  longint       cycle;
  string        vectors;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  task automatic idle_inputs();
    load_en   <= 1'b0;
    load_rhs  <= 1'b0;
    load_row  <= '0;
    load_col  <= '0;
    load_data <= '0;
    start     <= 1'b0;
    abort     <= 1'b0;
  endtask

  task automatic load_entry(input int rhs, input int row, input int col, input longint re, input longint im);
    load_en     <= 1'b1;
    load_rhs    <= rhs[0];
    load_row    <= UNKNOWN_IDX_W'(row);
    load_col    <= UNKNOWN_IDX_W'(col);
    load_data.i <= GRAM_W'(re);
    load_data.q <= GRAM_W'(im);
    @(posedge clk);
  endtask

  // Waits for done and returns the cycles from the start pulse
  task automatic wait_done(output longint cycles, output logic rejected);
    longint begin_cycle;
    begin_cycle = cycle;
    while (!done) begin
      @(posedge clk);
      if (cycle - begin_cycle > WATCHDOG_CYCLES) begin
        $display("FAIL watchdog: no done within %0d cycles", WATCHDOG_CYCLES);
        $fatal(1);
      end
    end
    cycles   = cycle - begin_cycle;
    rejected = reject;
    @(posedge clk);
  endtask

  task automatic pulse_start(input int n, input int lam, input int eps, input int pivot);
    size      <= UNKNOWN_CNT_W'(n);
    lambda    <= LAMBDA_W'(lam);
    epsilon   <= LAMBDA_W'(eps);
    pivot_min <= PIVOT_W'(pivot);
    start     <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
  endtask


  // Abort at a point that moves from case to case, then check the abort
  // contract: idle within 16 cycles, no done afterwards, and a start in the
  // first cycle after busy falls solves normally.
  localparam int ABORT_LIMIT = 16;
  localparam int ABORT_QUIET = 200;
  localparam int ABORT_POINTS[8] = '{1, 2, 3, 12, 40, 150, 700, 4000};
  int aborts_done = 0;

  task automatic abort_mid_solve(input int which, input int n, input int lam, input int eps,
                                 input int pivot);
    int waited;
    // A solve that ends before the abort point is simply run again
    repeat (ABORT_POINTS[which % 8]) @(posedge clk);
    #1;
    if (!busy) begin
      repeat (2) @(posedge clk);
      pulse_start(n, lam, eps, pivot);
      return;
    end
    abort <= 1'b1;
    @(posedge clk);
    abort  <= 1'b0;
    waited = 0;
    while (busy && waited < ABORT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (busy) begin
      $display("FAIL abort: busy %0d cycles after the abort", ABORT_LIMIT);
      errors++;
    end
    for (int quiet = 0; quiet < ((which % 2 == 0) ? ABORT_QUIET : 0); quiet++) begin
      if (done || busy) begin
        $display("FAIL abort: done or busy %0d cycles after the abort", quiet + waited);
        errors++;
        break;
      end
      // An abort while idle changes nothing, and wins over a start
      if (quiet == 2) begin
        abort <= 1'b1;
        start <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        start <= 1'b0;
        #1;
        if (busy) begin
          $display("FAIL abort: a start beside an abort was taken");
          errors++;
        end
      end else begin
        @(posedge clk);
      end
    end
    aborts_done++;
    pulse_start(n, lam, eps, pivot);
  endtask

  task automatic read_solution(input int index);
    for (int unknown = 0; unknown < MAX_UNKNOWNS; unknown++) begin
      sol_idx <= UNKNOWN_IDX_W'(unknown);
      @(posedge clk);
      #1;
      $fdisplay(results_file, "%0d %0d %0d", sol.i, sol.q, sol.exp);
    end
  endtask

  initial begin
    int     index;
    int     n;
    int     lam;
    int     eps;
    int     pivot;
    int     reset_at;
    int     row;
    int     col;
    longint re;
    longint im;
    longint cycles;
    logic   rejected;
    int     cleared;

    errors = 0;
    idle_inputs();
    sol_idx   = '0;
    size      = '0;
    lambda    = '0;
    epsilon   = '0;
    pivot_min = '0;
    rst_n     = 1'b0;
    if (!$value$plusargs("VECTORS=%s", vectors)) vectors = "build/solver/vec";
    cases_file   = $fopen({vectors, "/cases.txt"}, "r");
    results_file = $fopen({vectors, "/results.txt"}, "w");
    if (cases_file == 0 || results_file == 0) begin
      $display("FAIL files: cannot open %s", vectors);
      $fatal(1);
    end
    void'($fscanf(cases_file, "%d", case_count));
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int case_index = 0; case_index < case_count; case_index++) begin
      void'($fscanf(cases_file, "%d %d %d %d %d %d", index, n, lam, eps, pivot, reset_at));
      for (int entry = 0; entry < n * (n + 1) / 2; entry++) begin
        void'($fscanf(cases_file, "%d %d %d %d", row, col, re, im));
        load_entry(0, row, col, re, im);
      end
      for (int entry = 0; entry < n; entry++) begin
        void'($fscanf(cases_file, "%d %d %d", row, re, im));
        load_entry(1, row, 0, re, im);
      end
      load_en <= 1'b0;
      @(posedge clk);
      cleared = 0;
      pulse_start(n, lam, eps, pivot);

      if (reset_at > 0) begin
        // Reset in mid-solve, then start in the first cycle after it and look
        // at the read port in the same cycle.
        repeat (reset_at) @(posedge clk);
        if (!busy) begin
          $display("FAIL reset_mid_solve: solve ended before the reset");
          errors++;
        end
        rst_n <= 1'b0;
        repeat (RESET_CYCLES) @(posedge clk);
        rst_n   <= 1'b1;
        sol_idx <= '0;
        pulse_start(n, lam, eps, pivot);
        #1;
        cleared = (sol == '0) ? 1 : 0;
      end else if (index % 3 == 1) begin
        abort_mid_solve(index / 3, n, lam, eps, pivot);
      end

      wait_done(cycles, rejected);
      $fdisplay(results_file, "case %0d %0d %0d %0d", index, rejected, cycles, cleared);
      read_solution(index);
    end

    $fclose(results_file);
    if (aborts_done == 0) begin
      $display("FAIL abort: no solve was aborted");
      errors++;
    end
    if (errors == 0) $display("PASS simulation: %0d cases run, %0d aborted and solved again",
                              case_count, aborts_done);
    else $display("FAIL simulation: %0d protocol errors", errors);
    $finish;
  end

endmodule
