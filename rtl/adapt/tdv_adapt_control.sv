// =============================================================================
// tdv_adapt_control.sv : sequencer rounds, bank checks, update and writer
// =============================================================================
module tdv_adapt_control
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_adapt_seq_pkg::*;
#(
    parameter int WATCHDOG_BITS = WATCHDOG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and commands. The solver and regression fields of the
    // settings are wired to those units directly.
    /* verilator lint_off UNUSEDSIGNAL */
    input adapt_cfg_t                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [COARSE_W-1:0] i_coarse_delay,
    input dpd_mode_e                 i_mode,
    input logic                      i_cmd_start,
    input logic                      i_cmd_stop,
    input logic                      i_cmd_capture,

    // DPD banks and switch
    input logic                     i_active_bank,
    input logic [DPD_NUM_BANKS-1:0] i_bank_locked,
    input logic                     i_switch_done,
    input logic                     i_switch_timeout,
    input logic                     i_sw_wr_en,
    input logic                     i_sw_wr_bank,

    output logic                    o_coef_wr_en,
    output logic                    o_coef_wr_bank,
    output logic [BANK_INDEX_W-1:0] o_coef_wr_index,
    output logic [ COEF_DATA_W-1:0] o_coef_wr_data,
    output logic                    o_switch_req,

    // Capture and alignment
    output logic            o_capture_start,
    input  logic            i_capture_busy,
    input  logic            i_capture_aligning,
    input  logic            i_capture_done,
    // Only the cause, the bank, E and P of a capture decide anything here
    /* verilator lint_off UNUSEDSIGNAL */
    input  capture_result_t i_capture_result,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            i_read_active,

    // Abort of the capture, regression and solver
    output logic o_abort,

    // Regression
    output logic                            o_regress_start,
    output problem_e                        o_problem,
    input  logic                            i_regress_done,
    input  logic                            i_knot_reject,
    input  logic        [UNKNOWN_CNT_W-1:0] i_regress_size,
    input  logic        [    NUM_KNOTS-1:0] i_trained,
    input  logic signed [    BFP_EXP_W-1:0] i_col_exp      [MAX_UNKNOWNS],
    input  logic signed [    BFP_EXP_W-1:0] i_rhs_exp,

    // Solver
    output logic                           o_solver_start,
    output logic       [UNKNOWN_CNT_W-1:0] o_solver_size,
    output logic       [UNKNOWN_IDX_W-1:0] o_sol_idx,
    input  logic                           i_solver_done,
    input  logic                           i_solver_reject,
    input  csolution_t                     i_sol,

    // Knot scale of both banks and of the working set
    input  logic [DPD_NUM_BANKS-1:0][KNOT_SCALE_W-1:0] i_bank_scale,
    output logic [ KNOT_SCALE_W-1:0]                   o_work_scale,

    // Working set planes
    output logic                       o_coef_load,
    output logic                       o_live_bank,
    output pair_idx_t                  o_read_pair,
    input  coef_t                      i_read_work  [NUM_PLANES],
    input  coef_t                      i_read_live  [NUM_PLANES],
    output logic                       o_write_en   [NUM_PLANES],
    output pair_idx_t                  o_write_pair,
    output coef_t                      o_write_data [NUM_PLANES],
    output logic                       o_extend,
    output logic      [KNOT_IDX_W-1:0] o_extend_knot,
    output logic      [ NUM_KNOTS-1:0] o_extend_mask,
    output pair_idx_t                  o_word_pair,
    output logic                       o_word_hold,
    input  coef_t                      i_word       [NUM_PLANES],

    // Status
    output adapt_step_e                 o_step,
    output logic         [ROUNDS_W-1:0] o_round_count,
    output logic                        o_busy,
    output logic                        o_unchecked,
    output logic                        o_prev_bank,
    output adapt_phase_e                o_phase,

    // One-cycle events
    output logic o_evt_capture_done,
    output logic o_evt_capture_reject,
    output logic o_evt_knot_reject,
    output logic o_evt_solver_reject,
    output logic o_evt_round_done,
    output logic o_evt_rollback,
    output logic o_evt_adapt_done,
    output logic o_evt_check_failed,
    output logic o_evt_timeout
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  seq_state_e                      state;
  problem_e                        problem;
  logic                            prev_bank;
  logic                            live_bank;
  logic                            unchecked;
  logic                            pending;
  logic                            stop_r;

  logic        [UNKNOWN_CNT_W-1:0] size_r;
  logic        [    NUM_KNOTS-1:0] trained_r;
  logic signed [    BFP_EXP_W-1:0] col_exp_r            [ MAX_UNKNOWNS];
  logic signed [    BFP_EXP_W-1:0] rhs_exp_r;

  logic        [         EP_W-1:0] ep_err_r             [DPD_NUM_BANKS];
  logic        [         EP_W-1:0] ep_pwr_r             [DPD_NUM_BANKS];
  logic        [DPD_NUM_BANKS-1:0] ep_valid_r;

  logic                            capture_start;
  logic                            regress_start;
  logic                            solver_start;
  logic                            compare_start;
  logic                            update_start;
  logic                            damp_start;
  logic                            write_start;
  logic                            switch_req;
  logic                            abort;
  logic                            load;

  logic                            evt_capture_done_r;
  logic                            evt_capture_reject_r;

  logic                            adaptive;
  logic                            halt;
  logic                            start_accept;
  logic                            command_capture;
  logic                            capture_free;
  logic                            capture_accepted;
  logic                            new_bank;
  logic                            write_target;
  logic                            write_allow;
  logic                            compare_done;
  logic                            compare_worse;
  logic                            writer_done;
  logic                            writer_abandoned;

  logic                            coef_done;
  ccoef_t                          read_work;
  ccoef_t                          read_live;
  logic                            write_en;
  pair_mask_t                      write_mask;
  ccoef_t                          write_data;
  logic                            scale_copy;
  logic        [ KNOT_SCALE_W-1:0] scale_r;

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  assign adaptive         = i_mode == DPD_ADAPTIVE;
  assign halt             = stop_r || i_cmd_stop || !adaptive;
  assign start_accept     = i_cmd_start && adaptive && !i_cmd_stop;
  assign capture_free     = !i_capture_busy && !i_read_active;
  assign capture_accepted = i_capture_result.cause == '0;
  assign new_bank         = !prev_bank;
  assign write_target     = !live_bank;
  assign write_allow      = adaptive && !stop_r && !i_cmd_stop && !i_bank_locked[write_target];
  assign load             = state == SEQ_COPY;

  // A STOP or a mode change holds until the round control is idle again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
    end else begin
      stop_r <= (state != SEQ_IDLE) && halt;
    end
  end

  // A software capture starts in the cycle its command completes, so a
  // readback that follows the command already finds the memories busy.
  assign command_capture = state == SEQ_IDLE && i_cmd_capture && !i_cmd_start && capture_free &&
      !pending && !abort;

  // ---------------------------------------------------------------------------
  // Round control
  // ---------------------------------------------------------------------------
  tdv_adapt_round #(
      .WATCHDOG_BITS(WATCHDOG_BITS)
  ) u_round (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rounds            (i_cfg.rounds),
      .i_iters             (i_cfg.iters),
      .i_check_reject_limit(i_cfg.check_reject_limit),
      .i_settle            (i_cfg.settle),
      .i_coarse_delay      (i_coarse_delay),
      .i_start             (start_accept),
      .i_halt              (halt),
      .i_active_bank       (i_active_bank),
      .i_bank_locked       (i_bank_locked),
      .i_switch_done       (i_switch_done),
      .i_switch_timeout    (i_switch_timeout),
      .i_sw_wr_en          (i_sw_wr_en),
      .i_sw_wr_bank        (i_sw_wr_bank),
      .i_capture_free      (capture_free),
      .i_capture_aligning  (i_capture_aligning),
      .i_capture_done      (i_capture_done),
      .i_capture_accepted  (capture_accepted),
      .i_new_ep_valid      (ep_valid_r[new_bank]),
      .i_prev_ep_valid     (ep_valid_r[prev_bank]),
      .i_regress_done      (i_regress_done),
      .i_knot_reject       (i_knot_reject),
      .i_solver_done       (i_solver_done),
      .i_solver_reject     (i_solver_reject),
      .i_compare_done      (compare_done),
      .i_compare_worse     (compare_worse),
      .i_coef_done         (coef_done),
      .i_writer_done       (writer_done),
      .i_writer_abandoned  (writer_abandoned),
      .o_state             (state),
      .o_problem           (problem),
      .o_round_count       (o_round_count),
      .o_unchecked         (unchecked),
      .o_prev_bank         (prev_bank),
      .o_live_bank         (live_bank),
      .o_pending           (pending),
      .o_phase             (o_phase),
      .o_capture_start     (capture_start),
      .o_regress_start     (regress_start),
      .o_solver_start      (solver_start),
      .o_compare_start     (compare_start),
      .o_update_start      (update_start),
      .o_damp_start        (damp_start),
      .o_write_start       (write_start),
      .o_switch_req        (switch_req),
      .o_abort             (abort),
      .o_evt_knot_reject   (o_evt_knot_reject),
      .o_evt_solver_reject (o_evt_solver_reject),
      .o_evt_round_done    (o_evt_round_done),
      .o_evt_rollback      (o_evt_rollback),
      .o_evt_adapt_done    (o_evt_adapt_done),
      .o_evt_check_failed  (o_evt_check_failed),
      .o_evt_timeout       (o_evt_timeout)
  );

  // ---------------------------------------------------------------------------
  // Regression results
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_r    <= '0;
      trained_r <= '0;
      rhs_exp_r <= '0;
      for (int j = 0; j < MAX_UNKNOWNS; j++) begin
        col_exp_r[j] <= '0;
      end
    end else if (state == SEQ_REGRESS && i_regress_done) begin
      size_r    <= i_regress_size;
      trained_r <= i_trained;
      rhs_exp_r <= i_rhs_exp;
      col_exp_r <= i_col_exp;
    end
  end

  // ---------------------------------------------------------------------------
  // E and P per bank
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ep_valid_r <= '0;
      for (int b = 0; b < DPD_NUM_BANKS; b++) begin
        ep_err_r[b] <= '0;
        ep_pwr_r[b] <= '0;
      end
    end else begin
      if (i_capture_done && capture_accepted) begin
        ep_err_r[i_capture_result.bank]   <= i_capture_result.err;
        ep_pwr_r[i_capture_result.bank]   <= i_capture_result.pwr;
        ep_valid_r[i_capture_result.bank] <= 1'b1;
      end
      if (i_sw_wr_en) begin
        ep_valid_r[i_sw_wr_bank] <= 1'b0;
      end
      if (write_start) begin
        ep_valid_r[write_target] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Comparison and bank writer
  // ---------------------------------------------------------------------------
  tdv_adapt_compare u_compare (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_abort   (abort),
      .i_start   (compare_start),
      .i_err_new (ep_err_r[new_bank]),
      .i_pwr_new (ep_pwr_r[new_bank]),
      .i_err_prev(ep_err_r[prev_bank]),
      .i_pwr_prev(ep_pwr_r[prev_bank]),
      .i_margin  (i_cfg.nmse_margin),
      .o_done    (compare_done),
      .o_worse   (compare_worse)
  );

  tdv_adapt_writer u_writer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (write_start),
      .i_bank     (write_target),
      .i_allow    (write_allow),
      .o_word_pair(o_word_pair),
      .o_word_hold(o_word_hold),
      .i_word     (i_word),
      .i_scale    (scale_r),
      .o_wr_en    (o_coef_wr_en),
      .o_wr_bank  (o_coef_wr_bank),
      .o_wr_index (o_coef_wr_index),
      .o_wr_data  (o_coef_wr_data),
      .o_done     (writer_done),
      .o_abandoned(writer_abandoned)
  );

  // ---------------------------------------------------------------------------
  // Solution update and damping
  // ---------------------------------------------------------------------------
  assign read_work.i = i_read_work[PLANE_I];
  assign read_work.q = i_read_work[PLANE_Q];
  assign read_live.i = i_read_live[PLANE_I];
  assign read_live.q = i_read_live[PLANE_Q];

  tdv_adapt_coef_engine u_engine (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (abort),
      .i_update_start(update_start),
      .i_problem     (problem),
      .i_trained     (trained_r),
      .i_col_exp     (col_exp_r),
      .i_rhs_exp     (rhs_exp_r),
      .o_sol_idx     (o_sol_idx),
      .i_sol         (i_sol),
      .i_damp_start  (damp_start),
      .i_damping     (i_cfg.damping),
      .o_read_pair   (o_read_pair),
      .i_read_work   (read_work),
      .i_read_live   (read_live),
      .o_write_en    (write_en),
      .o_write_pair  (o_write_pair),
      .o_write_mask  (write_mask),
      .o_write_data  (write_data),
      .o_extend      (o_extend),
      .o_extend_knot (o_extend_knot),
      .o_extend_mask (o_extend_mask),
      .o_scale_copy  (scale_copy),
      .o_done        (coef_done)
  );

  assign o_write_en[PLANE_I]   = write_en && write_mask.i;
  assign o_write_en[PLANE_Q]   = write_en && write_mask.q;
  assign o_write_data[PLANE_I] = write_data.i;
  assign o_write_data[PLANE_Q] = write_data.q;

  // Knot scale of the working set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scale_r <= '0;
    end else if (load) begin
      scale_r <= i_bank_scale[i_active_bank];
    end else if (scale_copy) begin
      scale_r <= i_bank_scale[live_bank];
    end
  end

  assign o_work_scale = scale_r;

  // ---------------------------------------------------------------------------
  // Capture events
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_capture_done_r   <= 1'b0;
      evt_capture_reject_r <= 1'b0;
    end else begin
      evt_capture_done_r   <= i_capture_done && capture_accepted;
      evt_capture_reject_r <= i_capture_done && !capture_accepted;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  always_comb begin
    case (state)
      SEQ_IDLE:                            o_step = STEP_IDLE;
      SEQ_SETTLE:                          o_step = STEP_SETTLE;
      SEQ_CAP_START, SEQ_CAP_WAIT:         o_step = STEP_CAPTURE;
      SEQ_CHECK_START, SEQ_CHECK_WAIT:     o_step = STEP_CHECK;
      SEQ_ROLLBACK_REQ, SEQ_ROLLBACK_WAIT: o_step = STEP_ROLLBACK;
      SEQ_COPY:                            o_step = STEP_KNOTS;
      SEQ_REGRESS, SEQ_SOLVE, SEQ_UPDATE: begin
        case (problem)
          PROB_KNOTS: o_step = STEP_KNOTS;
          PROB_HOUT:  o_step = STEP_HOUT;
          default:    o_step = STEP_HIN;
        endcase
      end
      SEQ_DAMP:                            o_step = STEP_DAMP;
      SEQ_WRITE:                           o_step = STEP_WRITE;
      default:                             o_step = STEP_SWITCH;
    endcase
  end

  assign o_switch_req = switch_req;
  assign o_capture_start = capture_start || command_capture;
  assign o_regress_start = regress_start;
  assign o_problem = problem;
  assign o_solver_start = solver_start;
  assign o_solver_size = size_r;
  assign o_busy = state != SEQ_IDLE;
  assign o_unchecked = unchecked;
  assign o_prev_bank = prev_bank;
  assign o_evt_capture_done = evt_capture_done_r;
  assign o_evt_capture_reject = evt_capture_reject_r;
  assign o_abort = abort;
  assign o_coef_load = load;
  assign o_live_bank = live_bank;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  function automatic logic phase_in_step(input adapt_phase_e phase, input adapt_step_e step);
    case (phase)
      PHASE_IDLE:                 return step == STEP_IDLE;
      PHASE_SETTLE:               return step == STEP_SETTLE;
      PHASE_CAPTURE, PHASE_ALIGN: return step == STEP_CAPTURE;
      PHASE_CHECK:                return step inside {STEP_CHECK, STEP_ROLLBACK};
      PHASE_REGRESS, PHASE_SOLVE, PHASE_UPDATE: begin
        return step inside {STEP_KNOTS, STEP_HOUT, STEP_HIN};
      end
      PHASE_WRITE:                return step inside {STEP_DAMP, STEP_WRITE, STEP_SWITCH};
      default:                    return 1'b0;
    endcase
  endfunction

  // The shadow is never written while the bank in use is unjudged
  a_no_write_unchecked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coef_wr_en |-> !unchecked);
  a_write_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coef_wr_en |-> !i_bank_locked[o_coef_wr_bank] && adaptive);
  a_write_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coef_wr_en |-> o_coef_wr_bank != i_active_bank);
  a_capture_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture_start |-> !i_capture_busy);
  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_busy |-> !o_coef_wr_en && !o_switch_req && !o_regress_start && !o_solver_start);

  // Working set requests
  a_one_coef_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {load, update_start, damp_start}
  ));
  a_no_x_coef :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {load, update_start, damp_start, coef_done}
  ));
  a_scale_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load && scale_copy));
  a_write_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_en |-> write_mask != '0);

  // Phase idle exactly when the sequencer is, and only in the steps that allow it
  a_phase_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy == (o_phase != PHASE_IDLE));
  a_phase_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) phase_in_step(o_phase, o_step));
`endif

endmodule
