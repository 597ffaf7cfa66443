// =============================================================================
// tdv_tb_adapt_monitor.sv : sequencer steps, events and capture taps log
// =============================================================================
module tdv_tb_adapt_monitor
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Sequencer state
    input adapt_step_e                i_step,
    input logic        [ROUNDS_W-1:0] i_round_count,
    input logic                       i_unchecked,
    input logic                       i_prev_bank,
    input logic                       i_active_bank,
    input logic                       i_switch_done,

    // Status events, STATUS bits 16 to 24 in order
    input logic [8:0] i_events,

    // Capture unit
    input logic                   i_capture_start,
    input logic                   i_capture_done,
    input capture_result_t        i_result,
    input capture_cfg_t           i_capture_cfg,
    input csample_t               i_tap_x,
    input csample_t               i_tap_u,
    input logic                   i_tap_valid,
    input logic                   i_obs_valid,
    input logic                   i_obs_ready,
    input logic            [31:0] i_obs_data
);

  // Taps are logged from the start pulse for the capture, the coarse delay
  // and this many cycles more, which covers the y lead and tail.
  localparam int TAP_TAIL = 128;

  localparam string EVENT_NAME[9] = '{
      "CAPTURE_DONE",
      "CAPTURE_REJECT",
      "KNOT_REJECT",
      "SOLVER_REJECT",
      "ROUND_DONE",
      "ROLLBACK",
      "ADAPT_DONE",
      "CHECK_FAILED",
      "ADAPT_TIMEOUT"
  };

  int          log_fd = 0;
  longint      tap_left = 0;
  adapt_step_e step_seen = STEP_IDLE;
  logic        active_seen = 1'b0;

  task automatic open_log(input string path);
    log_fd = $fopen(path, "w");
  endtask

  task automatic close_log();
    if (log_fd != 0) $fclose(log_fd);
    log_fd = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Log lines
  // ---------------------------------------------------------------------------
  // step CYCLE STEP ROUNDS UNCHECKED PREV_BANK ACTIVE_BANK
  // event CYCLE NAME
  // start CYCLE CAP_LEN COARSE_DELAY
  // tap CYCLE TAP_VALID X U OBS_VALID OBS
  // done CYCLE CAUSE BANK D0 FRAC GAIN E P CLIPPED
  // switch CYCLE ACTIVE_BANK
  always @(posedge i_clk) begin
    longint cycle;
    cycle = tdv_tb_top.cycle;
    if (log_fd != 0 && i_rst_n) begin
      if (i_step != step_seen)
        $fdisplay(
            log_fd,
            "step %0d %s %0d %0d %0d %0d",
            cycle,
            i_step.name(),
            i_round_count,
            i_unchecked,
            i_prev_bank,
            i_active_bank
        );

      for (int k = 0; k < 9; k++) begin
        if (i_events[k]) $fdisplay(log_fd, "event %0d %s", cycle, EVENT_NAME[k]);
      end

      if (i_switch_done || i_active_bank != active_seen)
        $fdisplay(log_fd, "switch %0d %0d", cycle, i_active_bank);

      if (i_capture_done)
        $fdisplay(
            log_fd,
            "done %0d %0d %0d %0d %0d %08h %0d %0d %0d",
            cycle,
            i_result.cause,
            i_result.bank,
            i_result.delay,
            i_result.frac,
            i_result.gain,
            i_result.err,
            i_result.pwr,
            i_result.clip_count
        );

      if (i_capture_start) begin
        $fdisplay(log_fd, "start %0d %0d %0d", cycle, i_capture_cfg.cap_len,
                  i_capture_cfg.coarse_delay);
        tap_left <= longint'(i_capture_cfg.cap_len) + longint'(i_capture_cfg.coarse_delay) +
                    longint'(TAP_TAIL);
      end else if (tap_left > 0) begin
        tap_left <= tap_left - 1;
      end

      if (i_capture_start || tap_left > 0)
        $fdisplay(
            log_fd,
            "tap %0d %0d %08h %08h %0d %08h",
            cycle,
            i_tap_valid,
            i_tap_x,
            i_tap_u,
            i_obs_valid && i_obs_ready,
            i_obs_data
        );
    end
    step_seen   <= i_step;
    active_seen <= i_active_bank;
  end

endmodule
