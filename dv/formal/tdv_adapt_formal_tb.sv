// =============================================================================
// tdv_adapt_formal_tb.sv : random driver for the sequencer assertions
// =============================================================================
module tdv_adapt_formal_tb;

  import tdv_pkg::*;
  import tdv_adapt_pkg::*;

  localparam int CYCLES = 400000;
  localparam int RESPONSE = 3;
  localparam int AGE_W = 12;

  logic                                               clk;
  logic                                               rst_n;
  adapt_cfg_t                                         cfg;
  logic            [     COARSE_W-1:0]                coarse_delay;
  dpd_mode_e                                          mode;
  logic                                               cmd_start;
  logic                                               cmd_stop;
  logic                                               cmd_capture;
  dpd_bank_t       [DPD_NUM_BANKS-1:0]                banks;
  logic                                               sw_wr_en;
  logic                                               sw_wr_bank;
  logic                                               sw_switch_req;
  logic                                               dpd_take;
  logic                                               dpd_done;
  logic                                               dpd_timeout;
  logic                                               capture_finish;
  logic                                               capture_aligning;
  capture_result_t                                    capture_result;
  logic                                               read_active;
  logic                                               regress_finish;
  logic                                               knot_reject;
  logic            [UNKNOWN_CNT_W-1:0]                regress_size;
  logic            [    NUM_KNOTS-1:0]                trained;
  logic            [ MAX_UNKNOWNS-1:0][BFP_EXP_W-1:0] col_exp;
  logic            [    BFP_EXP_W-1:0]                rhs_exp;
  logic                                               solver_finish;
  logic                                               solver_reject;
  csolution_t                                         sol;

  // Coefficient updates and the E/P comparison run in the real modules here,
  // so their states get a wide bound.
  tdv_adapt_formal #(
      .RESPONSE  (RESPONSE),
      .WORK_BOUND(4000),
      .AGE_W     (AGE_W)
  ) u_formal (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_coarse_delay    (coarse_delay),
      .i_mode            (mode),
      .i_cmd_start       (cmd_start),
      .i_cmd_stop        (cmd_stop),
      .i_cmd_capture     (cmd_capture),
      .i_banks           (banks),
      .i_sw_wr_en        (sw_wr_en),
      .i_sw_wr_bank      (sw_wr_bank),
      .i_sw_switch_req   (sw_switch_req),
      .i_dpd_take        (dpd_take),
      .i_dpd_done        (dpd_done),
      .i_dpd_timeout     (dpd_timeout),
      .i_capture_finish  (capture_finish),
      .i_capture_aligning(capture_aligning),
      .i_capture_result  (capture_result),
      .i_read_active     (read_active),
      .i_regress_finish  (regress_finish),
      .i_knot_reject     (knot_reject),
      .i_regress_size    (regress_size),
      .i_trained         (trained),
      .i_col_exp         (col_exp),
      .i_rhs_exp         (rhs_exp),
      .i_solver_finish   (solver_finish),
      .i_solver_reject   (solver_reject),
      .i_sol             (sol)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic chance(input int one_in);
    return $urandom_range(one_in - 1) == 0;
  endfunction

  function automatic logic signed [COEF_W-1:0] small_coef();
    return COEF_W'($signed($urandom_range(4095)) - 2048);
  endfunction

  task automatic randomize_settings();
    cfg                    = '0;
    cfg.rounds             = ROUNDS_W'($urandom_range(4, 1));
    cfg.iters              = ITERS_W'($urandom_range(3, 1));
    cfg.damping            = DAMPING_W'($urandom_range(32768));
    cfg.nmse_margin        = MARGIN_W'($urandom_range(4096));
    cfg.check_reject_limit = ITERS_W'($urandom_range(3, 1));
    cfg.settle             = SETTLE_W'($urandom_range(20));
    coarse_delay           = COARSE_W'($urandom_range(20));
    for (int b = 0; b < DPD_NUM_BANKS; b++) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        banks[b].h_in[t].i  = small_coef();
        banks[b].h_in[t].q  = small_coef();
        banks[b].h_out[t].i = small_coef();
        banks[b].h_out[t].q = small_coef();
      end
      for (int k = 0; k < NUM_KNOTS; k++) begin
        banks[b].knot[k].i = small_coef();
        banks[b].knot[k].q = small_coef();
      end
      banks[b].knot_scale = KNOT_SCALE_W'($urandom);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Event counts
  // ---------------------------------------------------------------------------
  int writes = 0;
  int seq_captures = 0;
  int round_dones = 0;
  int rollbacks = 0;
  int adapt_dones = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      writes       <= writes + int'(u_formal.coef_wr_en);
      seq_captures <= seq_captures + int'(u_formal.seq_capture);
      round_dones  <= round_dones + int'(u_formal.evt_round_done);
      rollbacks    <= rollbacks + int'(u_formal.evt_rollback);
      adapt_dones  <= adapt_dones + int'(u_formal.evt_adapt_done);
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Every input changes on the falling edge from the harness state of the last
  // rising edge, so each bounded answer arrives by its last allowed cycle.
  int mode_hold;

  initial begin
    mode_hold        = 0;
    rst_n            = 1'b0;
    mode             = DPD_BYPASS;
    cmd_start        = 1'b0;
    cmd_stop         = 1'b0;
    cmd_capture      = 1'b0;
    sw_wr_en         = 1'b0;
    sw_wr_bank       = 1'b0;
    sw_switch_req    = 1'b0;
    dpd_take         = 1'b0;
    dpd_done         = 1'b0;
    dpd_timeout      = 1'b0;
    capture_finish   = 1'b0;
    capture_aligning = 1'b0;
    capture_result   = '0;
    read_active      = 1'b0;
    regress_finish   = 1'b0;
    knot_reject      = 1'b0;
    regress_size     = '0;
    trained          = '0;
    col_exp          = '0;
    rhs_exp          = '0;
    solver_finish    = 1'b0;
    solver_reject    = 1'b0;
    sol              = '0;
    void'($urandom(31));
    randomize_settings();
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = !chance(20000);
      if (!rst_n || !u_formal.prev_valid_r) begin
        if (!rst_n) randomize_settings();
        mode      = DPD_BYPASS;
        mode_hold = 2;
      end else if (mode_hold > 0) begin
        mode_hold--;
      end else if (mode != DPD_ADAPTIVE) begin
        mode = DPD_ADAPTIVE;
      end else if (chance(4000)) begin
        mode      = chance(2) ? DPD_FROZEN : DPD_BYPASS;
        mode_hold = $urandom_range(30);
      end

      // Commands and software traffic
      cmd_start     = !u_formal.busy && chance(40);
      cmd_stop      = chance(6000);
      cmd_capture   = !u_formal.busy && chance(300);
      sw_wr_bank    = 1'($urandom_range(1));
      sw_wr_en      = mode != DPD_ADAPTIVE && !u_formal.locked[sw_wr_bank] && chance(4);
      sw_switch_req = mode != DPD_ADAPTIVE && chance(8);

      // DPD switch answers
      dpd_take      = chance(3) || u_formal.dpd_age_r == AGE_W'(RESPONSE);
      dpd_timeout   = chance(25);
      if (u_formal.dpd_age_r == AGE_W'(RESPONSE) && chance(5)) begin
        dpd_take    = 1'b0;
        dpd_timeout = 1'b1;
      end
      dpd_done = chance(2) || u_formal.dpd_age_r == AGE_W'(2 * RESPONSE);

      // Capture unit
      capture_finish = chance(3) || u_formal.capture_age_r == AGE_W'(RESPONSE);
      capture_aligning = chance(2);
      capture_result = '0;
      if (chance(5)) capture_result.cause = CAUSE_W'($urandom_range(15, 1));
      capture_result.bank = chance(8) ? !u_formal.active_r : u_formal.active_r;
      capture_result.err  = EP_W'($urandom_range(1000, 1));
      capture_result.pwr  = EP_W'($urandom_range(60000, 20000));
      read_active         = chance(10) && u_formal.read_age_r != AGE_W'(RESPONSE);

      // Regression and solver
      regress_finish      = chance(3) || u_formal.regress_age_r == AGE_W'(RESPONSE);
      knot_reject         = chance(12);
      regress_size        = UNKNOWN_CNT_W'($urandom_range(32, 1));
      trained             = NUM_KNOTS'({$urandom, $urandom});
      for (int j = 0; j < MAX_UNKNOWNS; j++) begin
        col_exp[j] = BFP_EXP_W'($signed($urandom_range(8)) - 4);
      end
      rhs_exp       = BFP_EXP_W'($signed($urandom_range(8)) - 4);
      solver_finish = chance(3) || u_formal.solver_age_r == AGE_W'(RESPONSE);
      solver_reject = chance(12);
      sol.exp       = SOL_EXP_W'($signed($urandom_range(6)) - 30);
      sol.i         = SOL_MANT_W'($urandom);
      sol.q         = SOL_MANT_W'($urandom);
      @(negedge clk);
    end

    $display("Shadow writes %0d, sequencer captures %0d, rounds %0d, rollbacks %0d, done %0d",
             writes, seq_captures, round_dones, rollbacks, adapt_dones);
    if (writes == 0 || seq_captures == 0 || round_dones == 0 || rollbacks == 0 || adapt_dones == 0)
    begin
      $display("FAIL vacuous: a checked event never happened");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
