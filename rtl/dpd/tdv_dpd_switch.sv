// =============================================================================
// tdv_dpd_switch.sv : DPD bank switch, mode select and bank locks
// =============================================================================
module tdv_dpd_switch
  import tdv_pkg::*;
#(
    parameter int TIMEOUT_W = SWITCH_TIMEOUT_W
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_enable,
    input  logic                          i_marker,
    input  dpd_mode_e                     i_mode,
    input  logic                          i_switch_req,
    input  logic      [    TIMEOUT_W-1:0] i_switch_timeout,
    input  logic                          i_switch_on_output,
    output logic                          o_sample_bank,
    output dpd_mode_e                     o_sample_mode,
    output logic                          o_sample_switch,
    output logic                          o_switch_pending,
    output logic                          o_switch_transition,
    output logic                          o_switch_done,
    output logic                          o_switch_timeout,
    output logic                          o_active_bank,
    output logic      [DPD_NUM_BANKS-1:0] o_bank_locked,
    output dpd_mode_e                     o_active_mode
);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic                      pending_r;
  logic                      transition_r;
  logic                      active_r;
  dpd_mode_e                 mode_r;
  logic      [TIMEOUT_W-1:0] elapsed_r;

  logic                      marker_in;
  logic                      expired;
  logic                      take;
  logic                      leave;
  logic                      accept;
  logic                      mode_legal;

  // Done needs no enable. It fires in the first cycle the switch sample is on
  // the output, and the cleared transition_r ends the pulse while a stalled
  // DAC holds that sample.
  assign marker_in  = i_enable && i_marker;
  assign expired    = pending_r && (elapsed_r >= i_switch_timeout);
  assign take       = pending_r && !expired && marker_in;
  assign leave      = transition_r && i_switch_on_output;
  assign accept     = i_switch_req && !pending_r && !transition_r;
  assign mode_legal = i_mode inside {DPD_BYPASS, DPD_FROZEN, DPD_ADAPTIVE};

  // ---------------------------------------------------------------------------
  // Switch state
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r    <= 1'b0;
      transition_r <= 1'b0;
      active_r     <= 1'b0;
      elapsed_r    <= '0;
    end else begin
      if (take || expired) begin
        pending_r <= 1'b0;
      end else if (accept) begin
        pending_r <= 1'b1;
      end

      if (take) begin
        transition_r <= 1'b1;
        active_r     <= !active_r;
      end else if (leave) begin
        transition_r <= 1'b0;
      end

      if (!pending_r) begin
        elapsed_r <= '0;
      end else if (elapsed_r != '1) begin
        elapsed_r <= elapsed_r + TIMEOUT_W'(1'b1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Mode at the input
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r <= DPD_BYPASS;
    end else if (marker_in && mode_legal) begin
      mode_r <= i_mode;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_sample_bank       = take ? !active_r : active_r;
  assign o_sample_mode       = (marker_in && mode_legal) ? i_mode : mode_r;
  assign o_sample_switch     = take;
  assign o_switch_pending    = pending_r;
  assign o_switch_transition = transition_r;
  assign o_switch_done       = leave;
  assign o_switch_timeout    = expired;
  assign o_active_bank       = active_r;
  assign o_active_mode       = mode_r;

  always_comb begin
    if (pending_r || transition_r) begin
      o_bank_locked = 2'b11;
    end else begin
      o_bank_locked = active_r ? 2'b10 : 2'b01;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pending_or_transition :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pending_r && transition_r));

  a_active_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bank_locked[active_r]);

  a_switch_on_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> i_marker && i_enable ##1 active_r != $past(
      active_r
  ) && transition_r);

  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take |=> $stable(active_r));

  a_mode_at_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !marker_in |=> $stable(mode_r));

  a_events_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({take, leave, expired}));

  a_timeout_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) expired |=> !pending_r);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |=> !transition_r);

  a_shadow_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) leave |=> !o_bank_locked[!active_r]);
`endif

endmodule
