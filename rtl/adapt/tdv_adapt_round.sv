// =============================================================================
// tdv_adapt_round.sv : adaptation round control and watchdog
// =============================================================================
module tdv_adapt_round
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_adapt_seq_pkg::*;
#(
    parameter int WATCHDOG_BITS = WATCHDOG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and commands
    input logic [ROUNDS_W-1:0] i_rounds,
    input logic [ ITERS_W-1:0] i_iters,
    input logic [ ITERS_W-1:0] i_check_reject_limit,
    input logic [SETTLE_W-1:0] i_settle,
    input logic [COARSE_W-1:0] i_coarse_delay,
    input logic                i_start,
    input logic                i_halt,

    // DPD banks and switch
    input logic                     i_active_bank,
    input logic [DPD_NUM_BANKS-1:0] i_bank_locked,
    input logic                     i_switch_done,
    input logic                     i_switch_timeout,
    input logic                     i_sw_wr_en,
    input logic                     i_sw_wr_bank,

    // Neighbouring units
    input logic i_capture_free,
    input logic i_capture_aligning,
    input logic i_capture_done,
    input logic i_capture_accepted,
    input logic i_new_ep_valid,
    input logic i_prev_ep_valid,
    input logic i_regress_done,
    input logic i_knot_reject,
    input logic i_solver_done,
    input logic i_solver_reject,
    input logic i_compare_done,
    input logic i_compare_worse,
    input logic i_coef_done,
    input logic i_writer_done,
    input logic i_writer_abandoned,

    // Round state
    output seq_state_e                o_state,
    output problem_e                  o_problem,
    output logic       [ROUNDS_W-1:0] o_round_count,
    output logic                      o_unchecked,
    output logic                      o_prev_bank,
    output logic                      o_live_bank,
    output logic                      o_pending,

    // Phase of the round, registered
    output adapt_phase_e o_phase,

    // Starts and requests, one cycle each
    output logic o_capture_start,
    output logic o_regress_start,
    output logic o_solver_start,
    output logic o_compare_start,
    output logic o_update_start,
    output logic o_damp_start,
    output logic o_write_start,
    output logic o_switch_req,
    output logic o_abort,

    // One-cycle events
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
  seq_state_e                      state_r;
  seq_state_e                      state_nxt;
  problem_e                        problem_r;
  problem_e                        problem_nxt;
  logic       [       ITERS_W-1:0] iter_r;
  logic       [       ITERS_W-1:0] iter_nxt;
  logic       [      ROUNDS_W-1:0] round_r;
  logic       [      ROUNDS_W-1:0] round_nxt;
  logic       [       ITERS_W-1:0] fail_r;
  logic       [       ITERS_W-1:0] fail_nxt;
  logic                            unchecked_r;
  logic                            unchecked_nxt;
  logic                            prev_bank_r;
  logic                            prev_bank_nxt;
  logic                            live_bank_r;
  logic                            live_bank_nxt;
  logic                            final_r;
  logic                            final_nxt;
  logic                            check_failed_r;
  logic                            check_failed_nxt;
  logic       [SETTLE_COUNT_W-1:0] settle_r;
  logic       [SETTLE_COUNT_W-1:0] settle_nxt;
  logic       [SETTLE_COUNT_W-1:0] settle_total_r;
  logic                            pending_r;
  logic                            pending_nxt;
  logic                            rollback_due_r;
  logic                            rollback_due_nxt;
  logic       [ WATCHDOG_BITS-1:0] watchdog_r;
  logic                            watchdog_expired;
  logic                            waiting;

  logic                            capture_start_nxt;
  logic                            capture_start_r;
  logic                            regress_start_nxt;
  logic                            regress_start_r;
  logic                            solver_start_nxt;
  logic                            solver_start_r;
  logic                            compare_start_nxt;
  logic                            compare_start_r;
  logic                            update_start_nxt;
  logic                            update_start_r;
  logic                            damp_start_nxt;
  logic                            damp_start_r;
  logic                            write_start_nxt;
  logic                            write_start_r;
  logic                            switch_req_nxt;
  logic                            switch_req_r;
  logic                            abort_nxt;
  logic                            abort_r;

  logic                            evt_knot_reject_nxt;
  logic                            evt_solver_reject_nxt;
  logic                            evt_round_done_nxt;
  logic                            evt_rollback_nxt;
  logic                            evt_adapt_done_nxt;
  logic                            evt_check_failed_nxt;
  logic                            evt_timeout_nxt;
  logic                            evt_knot_reject_r;
  logic                            evt_solver_reject_r;
  logic                            evt_round_done_r;
  logic                            evt_rollback_r;
  logic                            evt_adapt_done_r;
  logic                            evt_check_failed_r;
  logic                            evt_timeout_r;

  logic                            write_target;
  logic                            own_switch_wait;
  logic                            last_round;
  logic                            fail_limit;

  // ---------------------------------------------------------------------------
  // Conditions
  // ---------------------------------------------------------------------------
  assign write_target     = !live_bank_r;
  assign own_switch_wait  = state_r == SEQ_SWITCH_WAIT || state_r == SEQ_ROLLBACK_WAIT || pending_r;
  assign last_round       = round_r + 1'b1 >= i_rounds;
  assign fail_limit       = fail_r + 1'b1 >= i_check_reject_limit;
  assign waiting          = state_r inside {SEQ_CAP_START, SEQ_CAP_WAIT, SEQ_REGRESS, SEQ_SOLVE};
  assign watchdog_expired = watchdog_r == '1;

  // Settling after a switch, summed ahead of use
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_total_r <= '0;
    end else begin
      settle_total_r <= SETTLE_COUNT_W'(unsigned'(DPD_LATENCY + NUM_LAGS + FARROW_SPAN)) +
          SETTLE_COUNT_W'(i_coarse_delay) + SETTLE_COUNT_W'(i_settle);
    end
  end

  // ---------------------------------------------------------------------------
  // Round control
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt             = state_r;
    problem_nxt           = problem_r;
    iter_nxt              = iter_r;
    round_nxt             = round_r;
    fail_nxt              = fail_r;
    unchecked_nxt         = unchecked_r;
    prev_bank_nxt         = prev_bank_r;
    live_bank_nxt         = live_bank_r;
    final_nxt             = final_r;
    check_failed_nxt      = check_failed_r;
    settle_nxt            = settle_r;
    pending_nxt           = pending_r;
    rollback_due_nxt      = rollback_due_r;

    capture_start_nxt     = 1'b0;
    regress_start_nxt     = 1'b0;
    solver_start_nxt      = 1'b0;
    compare_start_nxt     = 1'b0;
    update_start_nxt      = 1'b0;
    damp_start_nxt        = 1'b0;
    write_start_nxt       = 1'b0;
    switch_req_nxt        = 1'b0;
    abort_nxt             = 1'b0;

    evt_knot_reject_nxt   = 1'b0;
    evt_solver_reject_nxt = 1'b0;
    evt_round_done_nxt    = 1'b0;
    evt_rollback_nxt      = 1'b0;
    evt_adapt_done_nxt    = 1'b0;
    evt_check_failed_nxt  = 1'b0;
    evt_timeout_nxt       = 1'b0;

    // A switch left outstanding by a i_halt is finished here when the DPD
    // answers, so its round is counted or its rollback reported.
    if (pending_r && i_switch_done) begin
      pending_nxt = 1'b0;
      fail_nxt    = '0;
      if (rollback_due_r) begin
        unchecked_nxt        = 1'b0;
        check_failed_nxt     = 1'b0;
        evt_rollback_nxt     = 1'b1;
        evt_check_failed_nxt = check_failed_r;
      end else begin
        prev_bank_nxt      = live_bank_r;
        unchecked_nxt      = 1'b1;
        round_nxt          = round_r + 1'b1;
        final_nxt          = last_round;
        evt_round_done_nxt = 1'b1;
      end
    end else if (pending_r && i_switch_timeout) begin
      pending_nxt      = 1'b0;
      check_failed_nxt = 1'b0;
    end

    case (state_r)
      SEQ_IDLE: begin
        if (i_start) begin
          state_nxt        = SEQ_SETTLE;
          settle_nxt       = settle_total_r;
          round_nxt        = '0;
          fail_nxt         = '0;
          final_nxt        = 1'b0;
          check_failed_nxt = pending_r && rollback_due_r && check_failed_r;
        end
      end

      // Step 1: settle, capture and align. The settling count starts only
      // once no switch of the sequencer is outstanding.
      SEQ_SETTLE: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
        end else if (pending_r) begin
          settle_nxt = settle_total_r;
        end else if (settle_r == '0) begin
          state_nxt = SEQ_CAP_START;
        end else begin
          settle_nxt = settle_r - 1'b1;
        end
      end

      SEQ_CAP_START: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
        end else if (watchdog_expired) begin
          state_nxt       = SEQ_IDLE;
          abort_nxt       = 1'b1;
          evt_timeout_nxt = 1'b1;
        end else if (i_capture_free) begin
          state_nxt         = SEQ_CAP_WAIT;
          capture_start_nxt = 1'b1;
        end
      end

      SEQ_CAP_WAIT: begin
        if (i_capture_done) begin
          if (!unchecked_r && final_r) begin
            state_nxt          = SEQ_IDLE;
            evt_adapt_done_nxt = 1'b1;
          end else if (i_halt) begin
            state_nxt = SEQ_IDLE;
          end else if (i_capture_accepted) begin
            state_nxt = unchecked_r ? SEQ_CHECK_START : SEQ_COPY;
          end else if (!unchecked_r) begin
            state_nxt  = SEQ_SETTLE;
            settle_nxt = settle_total_r;
          end else if (fail_limit) begin
            state_nxt        = SEQ_ROLLBACK_REQ;
            check_failed_nxt = 1'b1;
          end else begin
            state_nxt  = SEQ_SETTLE;
            settle_nxt = settle_total_r;
            fail_nxt   = fail_r + 1'b1;
          end
        end else if (i_halt || watchdog_expired) begin
          state_nxt       = SEQ_IDLE;
          abort_nxt       = 1'b1;
          evt_timeout_nxt = !i_halt;
        end
      end

      // Steps 2 and 3: judge the bank in use against the previous one
      SEQ_CHECK_START: begin
        if (!i_new_ep_valid) begin
          // The accepted capture carried another bank, so it cannot judge
          if (fail_limit) begin
            state_nxt        = SEQ_ROLLBACK_REQ;
            check_failed_nxt = 1'b1;
          end else begin
            state_nxt  = SEQ_SETTLE;
            settle_nxt = settle_total_r;
            fail_nxt   = fail_r + 1'b1;
          end
        end else begin
          state_nxt         = SEQ_CHECK_WAIT;
          compare_start_nxt = 1'b1;
        end
      end

      SEQ_CHECK_WAIT: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
          abort_nxt = 1'b1;
        end else if (i_compare_done) begin
          if (i_compare_worse && i_prev_ep_valid) begin
            state_nxt = SEQ_ROLLBACK_REQ;
          end else begin
            unchecked_nxt = 1'b0;
            fail_nxt      = '0;
            if (final_r) begin
              state_nxt          = SEQ_IDLE;
              evt_adapt_done_nxt = 1'b1;
            end else begin
              state_nxt = SEQ_COPY;
            end
          end
        end
      end

      SEQ_ROLLBACK_REQ: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
        end else if (!i_bank_locked[!i_active_bank]) begin
          state_nxt      = SEQ_ROLLBACK_WAIT;
          switch_req_nxt = 1'b1;
        end
      end

      SEQ_ROLLBACK_WAIT: begin
        if (i_switch_done) begin
          unchecked_nxt        = 1'b0;
          fail_nxt             = '0;
          check_failed_nxt     = 1'b0;
          evt_rollback_nxt     = 1'b1;
          evt_check_failed_nxt = check_failed_r;
          if (final_r) begin
            state_nxt          = SEQ_IDLE;
            evt_adapt_done_nxt = 1'b1;
          end else if (i_halt) begin
            state_nxt = SEQ_IDLE;
          end else begin
            state_nxt  = SEQ_SETTLE;
            settle_nxt = settle_total_r;
          end
        end else if (i_switch_timeout) begin
          state_nxt        = SEQ_IDLE;
          check_failed_nxt = 1'b0;
        end else if (i_halt) begin
          state_nxt        = SEQ_IDLE;
          pending_nxt      = 1'b1;
          rollback_due_nxt = 1'b1;
        end
      end

      // Step 4: solve the three problems on the working set
      SEQ_COPY: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
        end else begin
          state_nxt         = SEQ_REGRESS;
          live_bank_nxt     = i_active_bank;
          problem_nxt       = PROB_KNOTS;
          iter_nxt          = '0;
          regress_start_nxt = 1'b1;
        end
      end

      SEQ_REGRESS: begin
        if (i_halt || (watchdog_expired && !i_regress_done)) begin
          state_nxt       = SEQ_IDLE;
          abort_nxt       = 1'b1;
          evt_timeout_nxt = !i_halt;
        end else if (i_regress_done) begin
          if (i_knot_reject) begin
            evt_knot_reject_nxt = 1'b1;
            state_nxt           = SEQ_SETTLE;
            settle_nxt          = settle_total_r;
          end else begin
            state_nxt        = SEQ_SOLVE;
            solver_start_nxt = 1'b1;
          end
        end
      end

      SEQ_SOLVE: begin
        if (i_halt || (watchdog_expired && !i_solver_done)) begin
          state_nxt       = SEQ_IDLE;
          abort_nxt       = 1'b1;
          evt_timeout_nxt = !i_halt;
        end else if (i_solver_done) begin
          if (i_solver_reject) begin
            evt_solver_reject_nxt = 1'b1;
            state_nxt             = SEQ_SETTLE;
            settle_nxt            = settle_total_r;
          end else begin
            state_nxt        = SEQ_UPDATE;
            update_start_nxt = 1'b1;
          end
        end
      end

      // The update and damping stop with the sequence, and the working set
      // is copied again before the next problem.
      SEQ_UPDATE: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
          abort_nxt = 1'b1;
        end else if (i_coef_done) begin
          if (iter_r + 1'b1 < i_iters) begin
            iter_nxt          = iter_r + 1'b1;
            state_nxt         = SEQ_REGRESS;
            regress_start_nxt = 1'b1;
          end else if (problem_r == PROB_HIN) begin
            state_nxt      = SEQ_DAMP;
            damp_start_nxt = 1'b1;
          end else begin
            iter_nxt          = '0;
            problem_nxt       = (problem_r == PROB_KNOTS) ? PROB_HOUT : PROB_HIN;
            state_nxt         = SEQ_REGRESS;
            regress_start_nxt = 1'b1;
          end
        end
      end

      // Step 5: damp toward the live bank
      SEQ_DAMP: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
          abort_nxt = 1'b1;
        end else if (i_coef_done) begin
          state_nxt       = SEQ_WRITE;
          write_start_nxt = 1'b1;
        end
      end

      // Step 6: write the shadow bank and switch to it
      SEQ_WRITE: begin
        if (i_writer_abandoned) begin
          state_nxt = SEQ_IDLE;
        end else if (i_writer_done) begin
          state_nxt = i_halt ? SEQ_IDLE : SEQ_SWITCH_REQ;
        end
      end

      SEQ_SWITCH_REQ: begin
        if (i_halt) begin
          state_nxt = SEQ_IDLE;
        end else if (!i_bank_locked[write_target]) begin
          state_nxt      = SEQ_SWITCH_WAIT;
          switch_req_nxt = 1'b1;
        end
      end

      SEQ_SWITCH_WAIT: begin
        if (i_switch_done) begin
          prev_bank_nxt      = live_bank_r;
          unchecked_nxt      = 1'b1;
          fail_nxt           = '0;
          round_nxt          = round_r + 1'b1;
          final_nxt          = last_round;
          evt_round_done_nxt = 1'b1;
          state_nxt          = i_halt ? SEQ_IDLE : SEQ_SETTLE;
          settle_nxt         = settle_total_r;
        end else if (i_switch_timeout) begin
          state_nxt = SEQ_IDLE;
        end else if (i_halt) begin
          state_nxt        = SEQ_IDLE;
          pending_nxt      = 1'b1;
          rollback_due_nxt = 1'b0;
        end
      end

      default: state_nxt = SEQ_IDLE;
    endcase

    // A software write to the previous bank or a switch made by software
    // leaves no known good bank to return to.
    if (i_sw_wr_en && i_sw_wr_bank == prev_bank_r) begin
      unchecked_nxt = 1'b0;
    end
    if (i_switch_done && !own_switch_wait) begin
      unchecked_nxt = 1'b0;
    end
  end

  // Cycles spent waiting for a neighbouring unit in the present state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watchdog_r <= '0;
    end else if (!waiting || state_nxt != state_r) begin
      watchdog_r <= '0;
    end else if (!watchdog_expired) begin
      watchdog_r <= watchdog_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= SEQ_IDLE;
      problem_r       <= PROB_KNOTS;
      iter_r          <= '0;
      round_r         <= '0;
      fail_r          <= '0;
      unchecked_r     <= 1'b0;
      prev_bank_r     <= 1'b0;
      live_bank_r     <= 1'b0;
      final_r         <= 1'b0;
      check_failed_r  <= 1'b0;
      settle_r        <= '0;
      capture_start_r <= 1'b0;
      regress_start_r <= 1'b0;
      solver_start_r  <= 1'b0;
      compare_start_r <= 1'b0;
      update_start_r  <= 1'b0;
      damp_start_r    <= 1'b0;
      write_start_r   <= 1'b0;
      switch_req_r    <= 1'b0;
      abort_r         <= 1'b0;
      pending_r       <= 1'b0;
      rollback_due_r  <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      problem_r       <= problem_nxt;
      iter_r          <= iter_nxt;
      round_r         <= round_nxt;
      fail_r          <= fail_nxt;
      unchecked_r     <= unchecked_nxt;
      prev_bank_r     <= prev_bank_nxt;
      live_bank_r     <= live_bank_nxt;
      final_r         <= final_nxt;
      check_failed_r  <= check_failed_nxt;
      settle_r        <= settle_nxt;
      capture_start_r <= capture_start_nxt;
      regress_start_r <= regress_start_nxt;
      solver_start_r  <= solver_start_nxt;
      compare_start_r <= compare_start_nxt;
      update_start_r  <= update_start_nxt;
      damp_start_r    <= damp_start_nxt;
      write_start_r   <= write_start_nxt;
      switch_req_r    <= switch_req_nxt;
      abort_r         <= abort_nxt;
      pending_r       <= pending_nxt;
      rollback_due_r  <= rollback_due_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Phase
  // ---------------------------------------------------------------------------
  // Taken from the next state, so the phase register changes with the state
  // register and reads idle exactly when the sequencer does. Alignment shows
  // one cycle after the capture unit reports it.
  adapt_phase_e phase_r;
  adapt_phase_e phase_nxt;

  always_comb begin
    case (state_nxt)
      SEQ_IDLE:              phase_nxt = PHASE_IDLE;
      SEQ_SETTLE:            phase_nxt = PHASE_SETTLE;
      SEQ_CAP_START:         phase_nxt = PHASE_CAPTURE;
      SEQ_CAP_WAIT:          phase_nxt = i_capture_aligning ? PHASE_ALIGN : PHASE_CAPTURE;
      SEQ_CHECK_START, SEQ_CHECK_WAIT, SEQ_ROLLBACK_REQ, SEQ_ROLLBACK_WAIT: begin
        phase_nxt = PHASE_CHECK;
      end
      SEQ_COPY, SEQ_REGRESS: phase_nxt = PHASE_REGRESS;
      SEQ_SOLVE:             phase_nxt = PHASE_SOLVE;
      SEQ_UPDATE:            phase_nxt = PHASE_UPDATE;
      default:               phase_nxt = PHASE_WRITE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
    end else begin
      phase_r <= phase_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_knot_reject_r   <= 1'b0;
      evt_solver_reject_r <= 1'b0;
      evt_round_done_r    <= 1'b0;
      evt_rollback_r      <= 1'b0;
      evt_adapt_done_r    <= 1'b0;
      evt_check_failed_r  <= 1'b0;
      evt_timeout_r       <= 1'b0;
    end else begin
      evt_knot_reject_r   <= evt_knot_reject_nxt;
      evt_solver_reject_r <= evt_solver_reject_nxt;
      evt_round_done_r    <= evt_round_done_nxt;
      evt_rollback_r      <= evt_rollback_nxt;
      evt_adapt_done_r    <= evt_adapt_done_nxt;
      evt_check_failed_r  <= evt_check_failed_nxt;
      evt_timeout_r       <= evt_timeout_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_state             = state_r;
  assign o_phase             = phase_r;
  assign o_problem           = problem_r;
  assign o_round_count       = round_r;
  assign o_unchecked         = unchecked_r;
  assign o_prev_bank         = prev_bank_r;
  assign o_live_bank         = live_bank_r;
  assign o_pending           = pending_r;
  assign o_capture_start     = capture_start_r;
  assign o_regress_start     = regress_start_r;
  assign o_solver_start      = solver_start_r;
  assign o_compare_start     = compare_start_r;
  assign o_update_start      = update_start_r;
  assign o_damp_start        = damp_start_r;
  assign o_write_start       = write_start_r;
  assign o_switch_req        = switch_req_r;
  assign o_abort             = abort_r;
  assign o_evt_knot_reject   = evt_knot_reject_r;
  assign o_evt_solver_reject = evt_solver_reject_r;
  assign o_evt_round_done    = evt_round_done_r;
  assign o_evt_rollback      = evt_rollback_r;
  assign o_evt_adapt_done    = evt_adapt_done_r;
  assign o_evt_check_failed  = evt_check_failed_r;
  assign o_evt_timeout       = evt_timeout_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_switch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      switch_req_r |-> !i_bank_locked[!i_active_bank]);
  a_switch_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) switch_req_r |=> !switch_req_r);
  a_capture_after_own_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_start_r && state_r != SEQ_IDLE |-> !own_switch_wait);
  a_rollback_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == SEQ_ROLLBACK_REQ && switch_req_nxt |-> i_active_bank == !prev_bank_r);
  a_regress_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      regress_start_r |-> state_r == SEQ_REGRESS);
  a_events_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) evt_round_done_r |=> !evt_round_done_r);
  a_abort_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r |=> !abort_r);
  a_abort_on_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_r |-> state_r == SEQ_IDLE);
  a_pending_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending_r |-> state_r == SEQ_IDLE || state_r == SEQ_SETTLE);
  a_phase_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == PHASE_ALIGN |-> state_r == SEQ_CAP_WAIT);
`endif

endmodule
