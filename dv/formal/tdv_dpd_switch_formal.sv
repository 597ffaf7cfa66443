// =============================================================================
// tdv_dpd_switch_formal.sv : DPD bank switch and lock proof harness
// =============================================================================
module tdv_dpd_switch_formal
  import tdv_pkg::*;
#(
    parameter int TIMEOUT_W  = 4,
    parameter int PIPE_DEPTH = 4
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_enable,
    input logic                         i_marker,
    input dpd_mode_e                    i_mode,
    input logic                         i_switch_req,
    input logic      [   TIMEOUT_W-1:0] i_switch_timeout,
    input logic                         i_wr_en,
    input logic                         i_wr_bank,
    input logic      [BANK_INDEX_W-1:0] i_wr_index,
    input logic      [            31:0] i_wr_data,
    input logic      [BANK_INDEX_W-1:0] i_watch_index
);

  localparam int NUM_BANKS = 2;
  localparam int AGE_W = TIMEOUT_W + 1;
  localparam int LAST = PIPE_DEPTH - 1;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                      sample_bank;
  dpd_mode_e                 sample_mode;
  logic                      sample_switch;
  logic                      pending;
  logic                      switching;
  logic                      switch_done;
  logic                      switch_timeout;
  logic                      active_bank;
  logic      [          1:0] bank_locked;
  dpd_mode_e                 active_mode;
  logic                      on_output;
  logic      [         31:0] rd_data;
  dpd_bank_t [NUM_BANKS-1:0] banks;

  tdv_dpd_switch #(
      .TIMEOUT_W(TIMEOUT_W)
  ) u_switch (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .i_marker           (i_marker),
      .i_mode             (i_mode),
      .i_switch_req       (i_switch_req),
      .i_switch_timeout   (i_switch_timeout),
      .i_switch_on_output (on_output),
      .o_sample_bank      (sample_bank),
      .o_sample_mode      (sample_mode),
      .o_sample_switch    (sample_switch),
      .o_switch_pending   (pending),
      .o_switch_transition(switching),
      .o_switch_done      (switch_done),
      .o_switch_timeout   (switch_timeout),
      .o_active_bank      (active_bank),
      .o_bank_locked      (bank_locked),
      .o_active_mode      (active_mode)
  );

  tdv_dpd_bank #(
      .NUM_BANKS(NUM_BANKS)
  ) u_bank (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_en   (i_wr_en),
      .i_wr_bank (i_wr_bank),
      .i_wr_index(i_wr_index),
      .i_wr_data (i_wr_data),
      .i_rd_en   (1'b0),
      .i_rd_bank (1'b0),
      .i_rd_index('0),
      .o_rd_data (rd_data),
      .o_banks   (banks)
  );

  // ---------------------------------------------------------------------------
  // Datapath sideband
  // ---------------------------------------------------------------------------
  // The multipliers are left out. Each sample's marker, bank and switch flag
  // move down a shorter pipeline wired as in the datapath, and the switch
  // flag of the output stage drives the on-output input.
  logic [PIPE_DEPTH-1:0] side_marker_r;
  logic [PIPE_DEPTH-1:0] side_bank_r;
  logic [PIPE_DEPTH-1:0] side_switch_r;
  logic                  presented_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_marker_r <= '0;
      side_bank_r   <= '0;
      side_switch_r <= '0;
    end else if (i_enable) begin
      side_marker_r <= {side_marker_r[LAST-1:0], i_marker};
      side_bank_r   <= {side_bank_r[LAST-1:0], sample_bank};
      side_switch_r <= {side_switch_r[LAST-1:0], sample_switch};
    end
  end

  // First cycle of a switch sample on the output, enabled or not
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presented_r <= 1'b0;
    end else begin
      presented_r <= i_enable && side_switch_r[LAST-1];
    end
  end

  assign on_output = side_switch_r[LAST];

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  logic                                           prev_valid_r;
  logic                                           prev_active_r;
  logic                                           prev_take_r;
  logic                                           prev_done_r;
  logic                                           prev_marker_r;
  dpd_mode_e                                      prev_mode_r;
  logic      [   TIMEOUT_W-1:0]                   prev_timeout_r;
  logic      [BANK_INDEX_W-1:0]                   prev_watch_r;
  logic      [       AGE_W-1:0]                   age_r;
  logic                                           taken_r;
  logic      [   NUM_BANKS-1:0]                   in_use;
  logic      [   NUM_BANKS-1:0]                   in_use_r;
  logic      [   NUM_BANKS-1:0][      COEF_W-1:0] watch_word;
  logic      [   NUM_BANKS-1:0][      COEF_W-1:0] watch_word_r;
  logic      [   NUM_BANKS-1:0][KNOT_SCALE_W-1:0] scale_r;
  logic                                           marker_in;
  logic                                           take_expected;
  logic                                           pipe_ok;
  logic                                           in_flight;
  logic                                           first_presented;

  assign marker_in       = i_enable && i_marker;
  assign take_expected   = pending && marker_in && !switch_timeout;
  assign first_presented = presented_r && side_switch_r[LAST];

  // A switch sample held on the output after its first cycle no longer counts
  assign in_flight       = (|side_switch_r[LAST-1:0]) || first_presented;

  always_comb begin
    logic seen;
    in_use              = '0;
    in_use[sample_bank] = 1'b1;
    for (int k = 0; k < PIPE_DEPTH; k++) begin
      in_use[side_bank_r[k]] = 1'b1;
    end

    // The switch marker and samples after it carry the active bank
    pipe_ok = ($countones(side_switch_r) <= 1) && (switching == in_flight);
    if (presented_r && !side_switch_r[LAST]) pipe_ok = 1'b0;
    seen = 1'b0;
    for (int k = LAST; k >= 0; k--) begin
      seen = seen | side_switch_r[k];
      if (side_switch_r[k] && !side_marker_r[k]) pipe_ok = 1'b0;
      if (side_bank_r[k] != ((seen || !switching) ? active_bank : !active_bank)) pipe_ok = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r   <= 1'b0;
      prev_active_r  <= 1'b0;
      prev_take_r    <= 1'b0;
      prev_done_r    <= 1'b0;
      prev_marker_r  <= 1'b0;
      prev_mode_r    <= DPD_BYPASS;
      prev_timeout_r <= '0;
      prev_watch_r   <= '0;
      age_r          <= '0;
      taken_r        <= 1'b0;
      in_use_r       <= '0;
    end else begin
      prev_valid_r   <= 1'b1;
      prev_active_r  <= active_bank;
      prev_take_r    <= take_expected;
      prev_done_r    <= switch_done;
      prev_marker_r  <= marker_in;
      prev_mode_r    <= active_mode;
      prev_timeout_r <= i_switch_timeout;
      prev_watch_r   <= i_watch_index;
      in_use_r       <= in_use;

      // Cycles spent pending
      if (!pending) begin
        age_r <= '0;
      end else if (age_r != '1) begin
        age_r <= age_r + 1'b1;
      end

      // A taken switch waits for its marker to leave
      if (take_expected) begin
        taken_r <= 1'b1;
      end else if (switch_done) begin
        taken_r <= 1'b0;
      end
    end
  end

  // One coefficient word, chosen by the solver, and the knot scale per bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      watch_word[b] = u_bank.word_r[b][i_watch_index];
    end
  end

  always_ff @(posedge i_clk) begin
    watch_word_r <= watch_word;
    for (int b = 0; b < NUM_BANKS; b++) begin
      scale_r[b] <= banks[b].knot_scale;
    end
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
    assume (!i_wr_en || !bank_locked[i_wr_bank]);
    assume (!i_wr_en || (i_wr_index <= BANK_INDEX_W'(BANK_SCALE_IDX)));
    assume (!prev_valid_r || (i_switch_timeout == prev_timeout_r));
    assume (i_watch_index < BANK_INDEX_W'(BANK_SCALE_IDX));
    assume (!prev_valid_r || (i_watch_index == prev_watch_r));
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      p_active_locked : assert (bank_locked[active_bank]);
      p_both_locked : assert (!(pending || switching) || (bank_locked == 2'b11));
      p_shadow_free : assert (pending || switching || !bank_locked[!active_bank]);
      p_exclusive : assert (!(pending && switching));
      p_switch_on_marker : assert (!prev_valid_r || (active_bank == prev_active_r) || prev_take_r);
      p_switch_taken : assert (sample_switch == take_expected);
      p_mode_on_marker : assert (!prev_valid_r || (active_mode == prev_mode_r) || prev_marker_r);
      p_done_presented : assert (switch_done == first_presented);
      p_shadow_after_done : assert (!prev_done_r || !bank_locked[!active_bank]);
      p_done_is_marker : assert (!switch_done || side_marker_r[LAST]);
      p_done_follows_take : assert (taken_r == switching);
      p_events : assert (32'(sample_switch) + 32'(switch_done) + 32'(switch_timeout) <= 1);
      p_timeout_bound : assert (!pending || (age_r <= AGE_W'(i_switch_timeout)));
      p_pending_ends : assert (!(pending && (age_r == AGE_W'(i_switch_timeout))) || switch_timeout);
      p_timeout_exact : assert (!switch_timeout || (age_r == AGE_W'(i_switch_timeout)));
      p_write_unused : assert (!i_wr_en || !in_use[i_wr_bank]);
      p_bank0_stable :
      assert (!prev_valid_r || !in_use_r[0]
          || ((watch_word[0] == watch_word_r[0]) && (banks[0].knot_scale == scale_r[0])));
      p_bank1_stable :
      assert (!prev_valid_r || !in_use_r[1]
          || ((watch_word[1] == watch_word_r[1]) && (banks[1].knot_scale == scale_r[1])));
      p_pipe : assert (pipe_ok);
      p_elapsed : assert (!pending || (AGE_W'(u_switch.elapsed_r) == age_r));
    end
  end

  // Reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      c_switch_done : cover (switch_done && active_bank);
      c_done_stalled : cover (switch_done && !i_enable);
      c_shadow_written_in_stall :
      cover (i_wr_en && (i_wr_bank != active_bank) && side_switch_r[LAST] && !presented_r);
      c_timeout : cover (switch_timeout && (i_switch_timeout > 2));
      c_shadow_written : cover (i_wr_en && (i_wr_bank != active_bank) && active_bank);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Concurrent assertions for simulation
  // ---------------------------------------------------------------------------
`ifdef VERILATOR
  // Environment, checked as assertions on the driver
  m_write_unlocked :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !bank_locked[i_wr_bank]);
  m_timeout_stable :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) ##1 $stable(i_switch_timeout));

  s_active_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_locked[active_bank]);
  s_both_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending || switching |-> bank_locked == 2'b11);
  s_shadow_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pending && !switching |-> !bank_locked[!active_bank]);
  s_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pending && switching));
  s_switch_on_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !take_expected |=> active_bank == $past(
      active_bank
  ));
  s_switch_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_expected |-> sample_switch ##1 active_bank != $past(
      active_bank
  ) && switching);
  s_mode_on_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !marker_in |=> active_mode == $past(
      active_mode
  ));
  s_done_presented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) switch_done == first_presented);
  s_shadow_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      switch_done |=> !bank_locked[!active_bank]);
  s_done_is_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) switch_done |-> side_marker_r[LAST]);
  s_done_follows_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) taken_r == switching);
  s_done_after_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) switch_done |-> taken_r);
  s_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sample_switch, switch_done, switch_timeout}
  ));
  s_pending_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending && (age_r == AGE_W'(i_switch_timeout)) |=> !pending);
  s_timeout_age :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending |-> age_r <= AGE_W'(i_switch_timeout));
  s_timeout_exact :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      switch_timeout |-> age_r == AGE_W'(i_switch_timeout));
  s_write_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> !in_use[i_wr_bank]);
  s_bank0_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use[0] |=> $stable(banks[0]));
  s_bank1_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_use[1] |=> $stable(banks[1]));
  s_pipe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pipe_ok);
  s_elapsed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pending |-> AGE_W'(u_switch.elapsed_r) == age_r);
`endif

endmodule
