// =============================================================================
// tdv_regress_reset_tb.sv : regression netlist from unknown state
// =============================================================================
module tdv_regress_reset_tb;
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 200;
  localparam int CAP_LEN = 64;
  localparam int RUN_LIMIT = 200000;
  localparam int UNITY_GAIN = 2 ** (COEF_W - 2);
  localparam int UNITY_SCALE = 2 ** 12;

  logic                            clk;
  logic                            rst_n;
  logic                            start;
  logic                            abort;
  problem_e                        problem;
  dpd_bank_t                       work;
  logic                            busy;
  logic                            done;
  logic                            knot_reject;
  logic        [UNKNOWN_CNT_W-1:0] size;
  logic        [    NUM_KNOTS-1:0] trained;
  logic signed [    BFP_EXP_W-1:0] col_exp      [MAX_UNKNOWNS];
  logic signed [    BFP_EXP_W-1:0] rhs_exp;
  logic                            replay_start;
  logic                            replay_valid;
  logic                            replay_ready;
  replay_t                         replay;
  logic                            load_en;
  logic                            load_rhs;
  logic        [UNKNOWN_IDX_W-1:0] load_row;
  logic        [UNKNOWN_IDX_W-1:0] load_col;
  cgram_t                          load_data;
  logic                            pass_active;
  int                              pass_index;
  int                              passes;
  int                              loads;
  int                              errors;
  int                              waited;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Unity bank
  // ---------------------------------------------------------------------------
  // Built as one vector, because Icarus takes no variable index into a struct
  // member array.
  localparam logic [2*COEF_W-1:0] UNITY_COEF = {COEF_W'(0), COEF_W'(UNITY_GAIN)};
  localparam logic [FIR_TAPS*2*COEF_W-1:0] UNITY_FIR = {
    {((FIR_TAPS - 1) * 2 * COEF_W) {1'b0}}, UNITY_COEF
  };

  assign work    = {UNITY_FIR, {NUM_KNOTS{UNITY_COEF}}, UNITY_FIR, KNOT_SCALE_W'(UNITY_SCALE)};
  assign problem = PROB_KNOTS;

  tdv_regress u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_abort            (abort),
      .i_problem          (problem),
      .i_work             (work),
      .i_cap_len          (CAP_LEN_W'(CAP_LEN)),
      .i_knot_min_count   (KNOT_COUNT_W'(0)),
      .i_knot_min_occupied(UNKNOWN_CNT_W'(0)),
      .o_busy             (busy),
      .o_done             (done),
      .o_knot_reject      (knot_reject),
      .o_size             (size),
      .o_trained          (trained),
      .o_col_exp          (col_exp),
      .o_rhs_exp          (rhs_exp),
      .o_replay_start     (replay_start),
      .i_replay_valid     (replay_valid),
      .o_replay_ready     (replay_ready),
      .i_replay           (replay),
      .o_load_en          (load_en),
      .o_load_rhs         (load_rhs),
      .o_load_row         (load_row),
      .o_load_col         (load_col),
      .o_load_data        (load_data)
  );

  // ---------------------------------------------------------------------------
  // Replay source, one pass per request, a beat every cycle
  // ---------------------------------------------------------------------------
  function automatic replay_t beat(input int n);
    replay_t result;
    result.x.i   = SAMPLE_W'(1200 * ((n * 37) % 23) - 9000);
    result.x.q   = SAMPLE_W'(800 * ((n * 11) % 29) - 11000);
    result.u     = result.x;
    result.z.i   = Z_W'(result.x.i);
    result.z.q   = Z_W'(result.x.q);
    result.first = n == 0;
    result.last  = n == CAP_LEN - 1;
    return result;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active = 1'b0;
      pass_index  = 0;
      passes      = 0;
      loads       = 0;
      replay_valid <= 1'b0;
      replay       <= '0;
    end else begin
      if (replay_valid === 1'b1 && replay_ready === 1'b1) begin
        pass_index++;
        if (pass_index == CAP_LEN) pass_active = 1'b0;
      end
      if (replay_start === 1'b1) begin
        pass_active = 1'b1;
        pass_index  = 0;
        passes++;
      end
      if (load_en === 1'b1) begin
        loads++;
        if (^{load_rhs, load_row, load_col, load_data} === 1'bx) begin
          errors++;
          $display("FAIL: unknown solver load %b %h %h %h", load_rhs, load_row, load_col,
                   load_data);
        end
      end
      replay_valid <= pass_active;
      replay       <= pass_active ? beat(pass_index) : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset from unknown state, idle, then one knot problem
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    start  = 1'b0;
    abort  = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);

    #1 start = 1'b1;
    @(posedge clk);
    #1 start = 1'b0;
    waited = 0;
    while (done !== 1'b1 && waited < RUN_LIMIT) begin
      @(posedge clk);
      #1 waited++;
    end
    if (done !== 1'b1) begin
      errors++;
      $display("FAIL: no done within %0d cycles", RUN_LIMIT);
    end else if (^{knot_reject, size, trained, rhs_exp} === 1'bx) begin
      errors++;
      $display("FAIL: unknown result %b %h %h %h", knot_reject, size, trained, rhs_exp);
    end
    if (passes == 0) begin
      errors++;
      $display("FAIL: no replay pass requested");
    end

    repeat (IDLE_CYCLES) @(posedge clk);
    #1;
    if (u_dut.unknown_cycles != 0 || errors != 0) begin
      $display("FAIL: %0d cycles with an unknown control output, %0d errors", u_dut.unknown_cycles,
               errors);
    end else begin
      $display("PASS: %0d passes, %0d solver loads, %0d cycles to done", passes, loads, waited);
    end
    $finish;
  end

endmodule
