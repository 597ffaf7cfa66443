// =============================================================================
// tdv_adapt_formal.sv : adaptation sequencer proof harness
// =============================================================================
module tdv_adapt_formal
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_adapt_seq_pkg::*;
#(
    parameter int RESPONSE   = 3,
    parameter int WORK_BOUND = 5,
    parameter int SINCE_W    = 10,
    parameter int AGE_W      = 12,
    parameter int WATCHDOG   = 4,
    parameter int EXIT_LIMIT = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and commands
    input adapt_cfg_t                     i_cfg,
    input logic       [     COARSE_W-1:0] i_coarse_delay,
    input dpd_mode_e                      i_mode,
    input logic                           i_cmd_start,
    input logic                           i_cmd_stop,
    input logic                           i_cmd_capture,
    input dpd_bank_t  [DPD_NUM_BANKS-1:0] i_banks,
    input logic                           i_sw_wr_en,
    input logic                           i_sw_wr_bank,
    input logic                           i_sw_switch_req,

    // DPD switch choices
    input logic i_dpd_take,
    input logic i_dpd_done,
    input logic i_dpd_timeout,

    // Capture, regression and solver choices
    input logic                                               i_capture_finish,
    input logic                                               i_capture_aligning,
    input capture_result_t                                    i_capture_result,
    input logic                                               i_read_active,
    input logic                                               i_regress_finish,
    input logic                                               i_knot_reject,
    input logic            [UNKNOWN_CNT_W-1:0]                i_regress_size,
    input logic            [    NUM_KNOTS-1:0]                i_trained,
    input logic            [ MAX_UNKNOWNS-1:0][BFP_EXP_W-1:0] i_col_exp,
    input logic            [    BFP_EXP_W-1:0]                i_rhs_exp,
    input logic                                               i_solver_finish,
    input logic                                               i_solver_reject,
    input csolution_t                                         i_sol
);

  localparam int LAST_WORD = BANK_SCALE_IDX;
  localparam int SETTLE_BASE = DPD_LATENCY + NUM_LAGS + FARROW_SPAN;

  // ---------------------------------------------------------------------------
  // DPD switch
  // ---------------------------------------------------------------------------
  // A request is pending until the DPD takes it at a marker or times out. A
  // taken switch is in transition until its switch-done. Software requests
  // only outside adaptive mode, as the register file enforces.
  logic                     active_r;
  logic                     pending_r;
  logic                     switching_r;
  logic                     own_r;
  logic [        AGE_W-1:0] dpd_age_r;
  logic                     seq_request;
  logic                     sw_request;
  logic                     take;
  logic                     switch_done;
  logic                     switch_timeout;
  logic [DPD_NUM_BANKS-1:0] locked;

  assign sw_request = i_sw_switch_req && i_mode != DPD_ADAPTIVE && !pending_r && !switching_r &&
      !seq_request;
  assign take = pending_r && i_dpd_take;
  assign switch_timeout = pending_r && !i_dpd_take && i_dpd_timeout;
  assign switch_done = switching_r && i_dpd_done;

  always_comb begin
    locked            = '0;
    locked[active_r]  = 1'b1;
    locked[!active_r] = pending_r || switching_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      pending_r   <= 1'b0;
      switching_r <= 1'b0;
      own_r       <= 1'b0;
      dpd_age_r   <= '0;
    end else begin
      if (seq_request || sw_request) begin
        pending_r <= 1'b1;
        own_r     <= seq_request;
        dpd_age_r <= '0;
      end else if (pending_r || switching_r) begin
        dpd_age_r <= dpd_age_r + 1'b1;
      end
      if (take) begin
        pending_r   <= 1'b0;
        switching_r <= 1'b1;
        active_r    <= !active_r;
      end
      if (switch_timeout) begin
        pending_r <= 1'b0;
        own_r     <= 1'b0;
      end
      if (switch_done) begin
        switching_r <= 1'b0;
        own_r       <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Capture, regression and solver
  // ---------------------------------------------------------------------------
  // Each unit is busy from its start pulse until a free finish. The capture
  // result holds from its done until the next start.
  logic                            capture_start;
  logic                            capture_busy_r;
  logic            [    AGE_W-1:0] capture_age_r;
  logic                            capture_done;
  capture_result_t                 result_r;
  capture_result_t                 result;
  logic                            regress_start;
  logic                            regress_busy_r;
  logic            [    AGE_W-1:0] regress_age_r;
  logic                            regress_done;
  logic                            abort;
  logic                            solver_start;
  logic                            solver_busy_r;
  logic            [    AGE_W-1:0] solver_age_r;
  logic                            solver_done;
  logic            [    AGE_W-1:0] read_age_r;
  logic signed     [BFP_EXP_W-1:0] col_exp        [MAX_UNKNOWNS];

  assign capture_done = capture_busy_r && i_capture_finish;
  assign result       = capture_done ? i_capture_result : result_r;
  assign regress_done = regress_busy_r && i_regress_finish;
  assign solver_done  = solver_busy_r && i_solver_finish;

  always_comb begin
    for (int j = 0; j < MAX_UNKNOWNS; j++) begin
      col_exp[j] = i_col_exp[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_busy_r <= 1'b0;
      capture_age_r  <= '0;
      result_r       <= '0;
      regress_busy_r <= 1'b0;
      regress_age_r  <= '0;
      solver_busy_r  <= 1'b0;
      solver_age_r   <= '0;
      read_age_r     <= '0;
    end else begin
      // An aborted unit is idle in the next cycle and wins over a start
      if (abort) begin
        capture_busy_r <= 1'b0;
      end else if (capture_start && !capture_busy_r) begin
        capture_busy_r <= 1'b1;
        capture_age_r  <= '0;
      end else if (capture_done) begin
        capture_busy_r <= 1'b0;
        result_r       <= i_capture_result;
      end else if (capture_busy_r) begin
        capture_age_r <= capture_age_r + 1'b1;
      end

      if (abort) begin
        regress_busy_r <= 1'b0;
      end else if (regress_start) begin
        regress_busy_r <= 1'b1;
        regress_age_r  <= '0;
      end else if (regress_done) begin
        regress_busy_r <= 1'b0;
      end else if (regress_busy_r) begin
        regress_age_r <= regress_age_r + 1'b1;
      end

      if (abort) begin
        solver_busy_r <= 1'b0;
      end else if (solver_start) begin
        solver_busy_r <= 1'b1;
        solver_age_r  <= '0;
      end else if (solver_done) begin
        solver_busy_r <= 1'b0;
      end else if (solver_busy_r) begin
        solver_age_r <= solver_age_r + 1'b1;
      end

      read_age_r <= i_read_active ? read_age_r + 1'b1 : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                             coef_wr_en;
  logic                             coef_wr_bank;
  logic         [ BANK_INDEX_W-1:0] coef_wr_index;
  logic         [  COEF_DATA_W-1:0] coef_wr_data;
  problem_e                         problem;
  dpd_bank_t                        work;
  logic         [UNKNOWN_CNT_W-1:0] solver_size;
  logic         [UNKNOWN_IDX_W-1:0] sol_idx;
  adapt_step_e                      step;
  logic         [     ROUNDS_W-1:0] round_count;
  logic                             busy;
  logic                             unchecked;
  logic                             prev_bank;
  adapt_phase_e                     phase;
  logic                             evt_capture_done;
  logic                             evt_capture_reject;
  logic                             evt_knot_reject;
  logic                             evt_solver_reject;
  logic                             evt_round_done;
  logic                             evt_rollback;
  logic                             evt_adapt_done;
  logic                             evt_check_failed;
  logic                             evt_timeout;

  tdv_adapt #(
      .WATCHDOG_BITS(WATCHDOG)
  ) u_adapt (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_coarse_delay      (i_coarse_delay),
      .i_mode              (i_mode),
      .i_cmd_start         (i_cmd_start),
      .i_cmd_stop          (i_cmd_stop),
      .i_cmd_capture       (i_cmd_capture),
      .i_banks             (i_banks),
      .i_active_bank       (active_r),
      .i_bank_locked       (locked),
      .i_switch_done       (switch_done),
      .i_switch_timeout    (switch_timeout),
      .i_sw_wr_en          (i_sw_wr_en),
      .i_sw_wr_bank        (i_sw_wr_bank),
      .o_coef_wr_en        (coef_wr_en),
      .o_coef_wr_bank      (coef_wr_bank),
      .o_coef_wr_index     (coef_wr_index),
      .o_coef_wr_data      (coef_wr_data),
      .o_switch_req        (seq_request),
      .o_capture_start     (capture_start),
      .i_capture_busy      (capture_busy_r),
      .i_capture_aligning  (capture_busy_r && i_capture_aligning),
      .i_capture_done      (capture_done),
      .i_capture_result    (result),
      .i_read_active       (i_read_active),
      .o_abort             (abort),
      .o_regress_start     (regress_start),
      .o_problem           (problem),
      .o_work              (work),
      .i_regress_done      (regress_done),
      .i_knot_reject       (i_knot_reject),
      .i_regress_size      (i_regress_size),
      .i_trained           (i_trained),
      .i_col_exp           (col_exp),
      .i_rhs_exp           (i_rhs_exp),
      .o_solver_start      (solver_start),
      .o_solver_size       (solver_size),
      .o_sol_idx           (sol_idx),
      .i_solver_done       (solver_done),
      .i_solver_reject     (i_solver_reject),
      .i_sol               (i_sol),
      .o_step              (step),
      .o_round_count       (round_count),
      .o_busy              (busy),
      .o_unchecked         (unchecked),
      .o_prev_bank         (prev_bank),
      .o_phase             (phase),
      .o_evt_capture_done  (evt_capture_done),
      .o_evt_capture_reject(evt_capture_reject),
      .o_evt_knot_reject   (evt_knot_reject),
      .o_evt_solver_reject (evt_solver_reject),
      .o_evt_round_done    (evt_round_done),
      .o_evt_rollback      (evt_rollback),
      .o_evt_adapt_done    (evt_adapt_done),
      .o_evt_check_failed  (evt_check_failed),
      .o_evt_timeout       (evt_timeout)
  );

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  // since_r counts the cycles after the last switch-done of a sequencer
  // request or the last accepted START, and saturates.
  logic                          prev_valid_r;
  adapt_cfg_t                    cfg_prev_r;
  logic       [    COARSE_W-1:0] coarse_prev_r;
  logic       [     SINCE_W-1:0] since_r;
  logic       [SETTLE_COUNT_W:0] settle_need;
  logic                          start_accept;
  logic                          own_done;
  logic                          seq_capture;
  seq_state_e                    state;
  seq_state_e                    state_prev_r;
  logic       [       AGE_W-1:0] dwell_r;
  logic       [       AGE_W-1:0] dwell_limit;

  assign state = u_adapt.u_control.u_round.state_r;
  assign settle_need = (SETTLE_COUNT_W + 1)'(SETTLE_BASE) + (SETTLE_COUNT_W + 1)'(i_coarse_delay) +
      (SETTLE_COUNT_W + 1)'(i_cfg.settle);
  assign start_accept = !busy && i_cmd_start && i_mode == DPD_ADAPTIVE && !i_cmd_stop;
  assign own_done = own_r && switch_done;
  assign seq_capture = capture_start && busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r  <= 1'b0;
      cfg_prev_r    <= '0;
      coarse_prev_r <= '0;
      since_r       <= '1;
      state_prev_r  <= SEQ_IDLE;
      dwell_r       <= '0;
    end else begin
      prev_valid_r  <= 1'b1;
      cfg_prev_r    <= i_cfg;
      coarse_prev_r <= i_coarse_delay;
      state_prev_r  <= state;

      if (start_accept || own_done) begin
        since_r <= SINCE_W'(1);
      end else if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end

      // Cycles spent in the present state, zero in its first cycle
      if (state != state_prev_r || !prev_valid_r) begin
        dwell_r <= AGE_W'(1);
      end else if (dwell_r != '1) begin
        dwell_r <= dwell_r + 1'b1;
      end
    end
  end

  // Cycles since a STOP or a mode change met a running sequence
  logic             halt_cmd;
  logic             exiting_r;
  logic [AGE_W-1:0] exit_age_r;

  assign halt_cmd = busy && (i_cmd_stop || i_mode != DPD_ADAPTIVE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exiting_r  <= 1'b0;
      exit_age_r <= '0;
    end else if (!busy) begin
      exiting_r  <= 1'b0;
      exit_age_r <= '0;
    end else if (halt_cmd && !exiting_r) begin
      exiting_r  <= 1'b1;
      exit_age_r <= AGE_W'(1);
    end else if (exiting_r && exit_age_r != '1) begin
      exit_age_r <= exit_age_r + 1'b1;
    end
  end

  // Longest stay in each state when every neighbour answers within RESPONSE
  always_comb begin
    case (state)
      SEQ_SETTLE:                           dwell_limit = AGE_W'(settle_need + 2 * RESPONSE + 2);
      SEQ_CAP_START:                        dwell_limit = AGE_W'(RESPONSE + 1);
      SEQ_CAP_WAIT, SEQ_REGRESS, SEQ_SOLVE: dwell_limit = AGE_W'(RESPONSE + 2);
      SEQ_CHECK_WAIT, SEQ_UPDATE, SEQ_DAMP: dwell_limit = AGE_W'(WORK_BOUND + 1);
      SEQ_SWITCH_WAIT, SEQ_ROLLBACK_WAIT:   dwell_limit = AGE_W'(2 * RESPONSE + 2);
      SEQ_WRITE:                            dwell_limit = AGE_W'(LAST_WORD + 3);
      SEQ_IDLE:                             dwell_limit = '1;
      default:                              dwell_limit = '0;
    endcase
  end

  // Present-cycle view of the dwell count
  logic [AGE_W-1:0] dwell;
  assign dwell = (state != state_prev_r || !prev_valid_r) ? '0 : dwell_r;

  // Phase values allowed in each step
  logic phase_allowed;

  always_comb begin
    case (phase)
      PHASE_IDLE:                 phase_allowed = step == STEP_IDLE;
      PHASE_SETTLE:               phase_allowed = step == STEP_SETTLE;
      PHASE_CAPTURE, PHASE_ALIGN: phase_allowed = step == STEP_CAPTURE;
      PHASE_CHECK:                phase_allowed = step == STEP_CHECK || step == STEP_ROLLBACK;
      PHASE_REGRESS, PHASE_SOLVE, PHASE_UPDATE: begin
        phase_allowed = step == STEP_KNOTS || step == STEP_HOUT || step == STEP_HIN;
      end
      PHASE_WRITE: begin
        phase_allowed = step == STEP_DAMP || step == STEP_WRITE || step == STEP_SWITCH;
      end
      default:                    phase_allowed = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Properties for the proof
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Environment
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    // Reset selects bypass, so adaptive mode needs a register write first
    if (!prev_valid_r) assume (i_mode != DPD_ADAPTIVE);
    if (prev_valid_r) assume (i_cfg == cfg_prev_r && i_coarse_delay == coarse_prev_r);
    assume (i_cfg.settle <= SETTLE_W'(3) && i_coarse_delay <= COARSE_W'(3));
    assume (!i_sw_wr_en || (i_mode != DPD_ADAPTIVE && !locked[i_sw_wr_bank]));
  end

`ifdef FORMAL_BOUNDED
  // Every neighbour answers within RESPONSE cycles. Software switches and
  // captures are left out, so the sequencer alone decides its progress.
  always_comb begin
    assume (!i_sw_switch_req && !i_cmd_capture);
    if (capture_busy_r && capture_age_r == AGE_W'(RESPONSE)) assume (i_capture_finish);
    if (regress_busy_r && regress_age_r == AGE_W'(RESPONSE)) assume (i_regress_finish);
    if (solver_busy_r && solver_age_r == AGE_W'(RESPONSE)) assume (i_solver_finish);
    if (pending_r && dpd_age_r == AGE_W'(RESPONSE)) assume (i_dpd_take || i_dpd_timeout);
    if (switching_r && dpd_age_r == AGE_W'(2 * RESPONSE)) assume (i_dpd_done);
    if (read_age_r == AGE_W'(RESPONSE)) assume (!i_read_active);
  end
`endif

  // Properties
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      p_write_unlocked : assert (!coef_wr_en || !locked[coef_wr_bank]);
      p_write_not_active : assert (!coef_wr_en || coef_wr_bank != active_r);
      p_write_checked : assert (!coef_wr_en || !unchecked);
      p_write_adaptive : assert (!coef_wr_en || (i_mode == DPD_ADAPTIVE && !i_cmd_stop));
      p_request_free : assert (!seq_request || !(pending_r || switching_r));
      p_capture_free : assert (!capture_start || !capture_busy_r);
      p_capture_no_request : assert (!capture_start || !own_r);
      p_capture_settled : assert (!seq_capture || ((SETTLE_COUNT_W + 1)'(since_r) >= settle_need));
      p_exit_bound : assert (!exiting_r || exit_age_r <= AGE_W'(EXIT_LIMIT));
      p_abort_on_exit : assert (!abort || !busy);
      p_phase_idle : assert (busy == (phase != PHASE_IDLE));
      p_phase_step : assert (phase_allowed);
    end
  end

  // Lemmas that make the proof inductive
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      l_total :
      assert (!prev_valid_r || u_adapt.u_control.u_round.settle_total_r == SETTLE_COUNT_W'(settle_need));
      l_settle :
      assert (state != SEQ_SETTLE || ((SETTLE_COUNT_W + 1)'(u_adapt.u_control.u_round.settle_r) <= settle_need
          && (SETTLE_COUNT_W + 1)'(u_adapt.u_control.u_round.settle_r) + (SETTLE_COUNT_W + 1)'(since_r)
          >= settle_need + 1'b1));
      l_since :
      assert (state == SEQ_IDLE || state == SEQ_SETTLE
          || (SETTLE_COUNT_W + 1)'(since_r) >= settle_need + 1'b1);
      l_own_state :
      assert (!own_r || state == SEQ_SWITCH_WAIT || state == SEQ_ROLLBACK_WAIT
          || u_adapt.u_control.u_round.pending_r);
      l_pending_own : assert (!u_adapt.u_control.u_round.pending_r || own_r);
      l_write_active :
      assert (state != SEQ_WRITE || u_adapt.u_control.u_round.write_start_r || u_adapt.u_control.u_writer.fetching_r
          || u_adapt.u_control.u_writer.word_valid_r || u_adapt.u_control.u_writer.done_r
          || u_adapt.u_control.u_writer.abandoned_r);
      l_exit_no_start : assert (!exiting_r || !u_adapt.u_control.u_round.write_start_r);
      l_exit_write :
      assert (!exiting_r || state != SEQ_WRITE || exit_age_r == 1
          || (exit_age_r == 2 && (u_adapt.u_control.u_writer.abandoned_r || u_adapt.u_control.u_writer.fetching_r
          || u_adapt.u_control.u_writer.word_valid_r)) || (exit_age_r == 3 && u_adapt.u_control.u_writer.abandoned_r));
      l_pending_state :
      assert (!u_adapt.u_control.u_round.pending_r || state == SEQ_IDLE || state == SEQ_SETTLE);
      l_abort_state : assert (!u_adapt.u_control.u_round.abort_r || state == SEQ_IDLE || state == SEQ_SETTLE);
      l_exit_stop : assert (!exiting_r || u_adapt.u_control.stop_r || state == SEQ_IDLE);
      l_own_busy : assert (!own_r || pending_r || switching_r);
      l_request_state :
      assert (!seq_request || ((state == SEQ_SWITCH_WAIT || state == SEQ_ROLLBACK_WAIT) && !own_r));
      l_wait_own :
      assert (!(state == SEQ_SWITCH_WAIT || state == SEQ_ROLLBACK_WAIT) || own_r || seq_request);
      l_dpd_exclusive : assert (!(pending_r && switching_r));
      l_writer_state :
      assert (!(u_adapt.u_control.u_writer.fetching_r || u_adapt.u_control.u_writer.word_valid_r
          || u_adapt.u_control.u_round.write_start_r) || state == SEQ_WRITE);
      l_writer_bank :
      assert (!(u_adapt.u_control.u_writer.fetching_r || u_adapt.u_control.u_writer.word_valid_r)
          || u_adapt.u_control.u_writer.bank_r == !u_adapt.u_control.u_round.live_bank_r);
      l_flag_clear :
      assert (!(state inside {SEQ_COPY, SEQ_REGRESS, SEQ_SOLVE, SEQ_UPDATE, SEQ_DAMP, SEQ_WRITE,
          SEQ_SWITCH_REQ, SEQ_SWITCH_WAIT}) || !unchecked);
      l_capture_start_state : assert (!u_adapt.u_control.u_round.capture_start_r || state == SEQ_CAP_WAIT);
      l_compare_start_state : assert (!u_adapt.u_control.u_round.compare_start_r || state == SEQ_CHECK_WAIT);
      l_regress_start_state : assert (!regress_start || state == SEQ_REGRESS);
      l_solver_start_state : assert (!solver_start || state == SEQ_SOLVE);
      l_update_start_state : assert (!u_adapt.u_control.u_round.update_start_r || state == SEQ_UPDATE);
      l_damp_start_state : assert (!u_adapt.u_control.u_round.damp_start_r || state == SEQ_DAMP);
    end
  end

`ifdef FORMAL_BOUNDED
  // Progress: no state outlasts its bound
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      p_dwell : assert (dwell <= dwell_limit);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      l_dpd_own : assert (!(pending_r || switching_r) || own_r);
      l_pending_age : assert (!pending_r || dpd_age_r <= AGE_W'(RESPONSE));
      l_switching_age : assert (!switching_r || dpd_age_r <= AGE_W'(2 * RESPONSE));
      l_wait_dwell :
      assert (!(state == SEQ_SWITCH_WAIT || state == SEQ_ROLLBACK_WAIT)
          || (seq_request && dwell == '0) || (own_r && dwell == dpd_age_r + 1'b1));
      l_capture_busy : assert (!capture_busy_r || state == SEQ_CAP_WAIT || u_adapt.u_control.u_round.abort_r);
      l_capture_age : assert (!capture_busy_r || capture_age_r <= AGE_W'(RESPONSE));
      l_capture_dwell :
      assert (state != SEQ_CAP_WAIT || (u_adapt.u_control.u_round.capture_start_r && dwell == '0)
          || (capture_busy_r && dwell == capture_age_r + 1'b1));
      l_read_dwell : assert (state != SEQ_CAP_START || dwell <= read_age_r);
      l_read_age : assert (read_age_r <= AGE_W'(RESPONSE));
      l_regress_busy : assert (!regress_busy_r || state == SEQ_REGRESS || u_adapt.u_control.u_round.abort_r);
      l_regress_age : assert (!regress_busy_r || regress_age_r <= AGE_W'(RESPONSE));
      l_regress_dwell :
      assert (state != SEQ_REGRESS || (regress_start && dwell == '0)
          || (regress_busy_r && dwell == regress_age_r + 1'b1));
      l_solver_busy : assert (!solver_busy_r || state == SEQ_SOLVE || u_adapt.u_control.u_round.abort_r);
      l_solver_age : assert (!solver_busy_r || solver_age_r <= AGE_W'(RESPONSE));
      l_solver_dwell :
      assert (state != SEQ_SOLVE || (solver_start && dwell == '0)
          || (solver_busy_r && dwell == solver_age_r + 1'b1));
      l_coef_busy :
      assert (!u_adapt.u_control.u_engine.busy_r || state == SEQ_UPDATE || state == SEQ_DAMP
          || u_adapt.u_control.u_round.abort_r);
      l_coef_age : assert (!u_adapt.u_control.u_engine.busy_r || u_adapt.u_control.u_engine.age_r <= 3'(RESPONSE));
      l_coef_dwell :
      assert (!(state == SEQ_UPDATE || state == SEQ_DAMP)
          || ((u_adapt.u_control.u_round.update_start_r || u_adapt.u_control.u_round.damp_start_r) && dwell == '0)
          || (u_adapt.u_control.u_engine.busy_r && dwell == AGE_W'(u_adapt.u_control.u_engine.age_r) + 1'b1));
      l_compare_busy :
      assert (!u_adapt.u_control.u_compare.busy_r || state == SEQ_CHECK_WAIT || u_adapt.u_control.u_round.abort_r);
      l_compare_age : assert (!u_adapt.u_control.u_compare.busy_r || u_adapt.u_control.u_compare.age_r <= 3'(RESPONSE));
      l_compare_dwell :
      assert (state != SEQ_CHECK_WAIT || (u_adapt.u_control.u_round.compare_start_r && dwell == '0)
          || (u_adapt.u_control.u_compare.busy_r && dwell == AGE_W'(u_adapt.u_control.u_compare.age_r) + 1'b1));
      l_settle_dwell :
      assert (state != SEQ_SETTLE || (u_adapt.u_control.u_round.pending_r ?
          (AGE_W'(u_adapt.u_control.u_round.settle_r) == AGE_W'(settle_need) && dwell <= dpd_age_r) :
          (AGE_W'(u_adapt.u_control.u_round.settle_r) + dwell >= AGE_W'(settle_need)
          && AGE_W'(u_adapt.u_control.u_round.settle_r) + dwell <= AGE_W'(settle_need + 2 * RESPONSE + 1))));
      l_write_dwell :
      assert (state != SEQ_WRITE || (u_adapt.u_control.u_round.write_start_r && dwell == '0)
          || (u_adapt.u_control.u_writer.fetching_r
          && dwell == AGE_W'(u_adapt.u_control.u_writer.fetch_idx_r) + 1'b1)
          || (!u_adapt.u_control.u_writer.fetching_r && u_adapt.u_control.u_writer.word_valid_r
          && dwell == AGE_W'(LAST_WORD + 2))
          || ((u_adapt.u_control.u_writer.done_r || u_adapt.u_control.u_writer.abandoned_r)
          && dwell <= AGE_W'(LAST_WORD + 3)));
    end
  end
`endif
`endif

  // ---------------------------------------------------------------------------
  // Concurrent assertions for simulation
  // ---------------------------------------------------------------------------
`ifdef VERILATOR
  // Environment, checked as assertions on the driver
  m_cfg_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      prev_valid_r |-> i_cfg == cfg_prev_r && i_coarse_delay == coarse_prev_r);
  m_mode_after_reset :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !prev_valid_r |-> i_mode != DPD_ADAPTIVE);
  m_sw_write :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sw_wr_en |-> i_mode != DPD_ADAPTIVE && !locked[i_sw_wr_bank]);
  m_capture_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_busy_r && capture_age_r == AGE_W'(RESPONSE) |-> i_capture_finish);
  m_regress_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      regress_busy_r && regress_age_r == AGE_W'(RESPONSE) |-> i_regress_finish);
  m_solver_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      solver_busy_r && solver_age_r == AGE_W'(RESPONSE) |-> i_solver_finish);
  m_pending_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r && dpd_age_r == AGE_W'(RESPONSE) |-> i_dpd_take || i_dpd_timeout);
  m_switching_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      switching_r && dpd_age_r == AGE_W'(2 * RESPONSE) |-> i_dpd_done);
  m_read_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      read_age_r == AGE_W'(RESPONSE) |-> !i_read_active);

  // Bank ownership
  s_write_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coef_wr_en |-> !locked[coef_wr_bank]);
  s_write_not_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coef_wr_en |-> coef_wr_bank != active_r);
  s_write_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coef_wr_en |-> !unchecked);
  s_write_adaptive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      coef_wr_en |-> i_mode == DPD_ADAPTIVE && !i_cmd_stop);

  // Handshakes
  s_request_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_request |-> !pending_r && !switching_r);
  s_capture_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_start |-> !capture_busy_r);

  // Capture after the settling time. The sequence form below states it from
  // the switch-done, and since_r carries the same bound across rounds.
  s_capture_no_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) capture_start |-> !own_r);
  s_capture_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_capture |-> (SETTLE_COUNT_W + 1)'(since_r) >= settle_need);
  s_settle_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_done |=> !seq_capture [* SETTLE_BASE]);

  // Leaving within the bound, with the abort only on the exit
  s_exit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      exiting_r |-> exit_age_r <= AGE_W'(EXIT_LIMIT));
  s_abort_on_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort |-> !busy);

  // Phase against the sequencer state
  s_phase_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy == (phase != PHASE_IDLE));
  s_phase_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_allowed);

  // Progress within the bound of each state
  s_dwell :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) dwell <= dwell_limit);
`endif

endmodule
