// =============================================================================
// tdv_tb_dac_sink.sv : DAC sink with back-pressure and protocol monitor
// =============================================================================
module tdv_tb_dac_sink
  import tdv_tb_pkg::*;
#(
    parameter int DATA_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_tvalid,
    output logic              o_tready,
    input  logic [DATA_W-1:0] i_tdata,
    input  logic              i_tuser,

    // High once a symbol has closed at the input since reset
    input logic i_symbol_closed,

    output longint o_transfers
);

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int          ready_pct = 100;
  int unsigned ready_state = 1;
  longint      stall_at = -1;
  int          stall_cycles = 0;
  int          dac_fd = 0;
  longint      markers = 0;
  longint      nonzero_before_symbol = 0;
  int          reset_low = 0;

  // reset_low_cycles holds ready low in reset and for that many cycles after it
  task automatic configure(input int fd, input int pct, input int seed, input longint stall_start,
                           input int stall_length, input int reset_low_cycles);
    dac_fd = fd;
    ready_pct = pct;
    ready_state = seed_state(seed, 1);
    stall_at = stall_start;
    stall_cycles = stall_length;
    reset_low = reset_low_cycles;
  endtask

  // Forced stalls, as [first, last] cycles in which ready is low
  longint stall_first[$];
  longint stall_last [$];

  task automatic schedule_stall(input longint first, input int length);
    if (length <= 0) return;
    stall_first.push_back(first);
    stall_last.push_back(first + longint'(length) - 1);
    log_event($sformatf("dac_stall %0d %0d", first, length));
  endtask

  function automatic bit forced_stall(input longint at);
    for (int k = 0; k < stall_first.size(); k++) begin
      if (at >= stall_first[k] && at <= stall_last[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Back-pressure
  // ---------------------------------------------------------------------------
  // The forced stall starts once stall_at transfers have been taken since
  // reset, so a case can place it inside a symbol.
  int   stall_left = 0;
  bit   stall_done = 1'b0;
  int   reset_low_left = 0;
  logic rst_sampled_r;
  logic rst_sampled_2r;

  always @(posedge i_clk) begin
    automatic bit random_ready;
    automatic bit transfer = i_rst_n && i_tvalid && o_tready;

    if (stall_left > 0) stall_left--;
    if (transfer && !stall_done && stall_at > 0 && o_transfers == stall_at - 1) begin
      stall_left = stall_cycles;
      stall_done = 1'b1;
    end
    if (!i_rst_n) reset_low_left = reset_low;
    else if (reset_low_left > 0) reset_low_left--;

    random_ready = ready_pct >= 100 || int'(next_random(ready_state) % 100) < ready_pct;
    o_tready <= random_ready && stall_left == 0 && reset_low_left == 0 && !forced_stall(
        tdv_tb_top.cycle + 1
    );
  end

  // Cycle whose edge first samples reset released, from which the checker
  // counts enabled cycles
  always @(posedge i_clk) begin
    if (i_rst_n && rst_sampled_r === 1'b0) log_event($sformatf("dac_run %0d", tdv_tb_top.cycle));
  end

  // ---------------------------------------------------------------------------
  // Transfer log
  // ---------------------------------------------------------------------------
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_transfers <= 0;
    end else if (i_tvalid && o_tready) begin
      if (dac_fd != 0) $fdisplay(dac_fd, "%08h %0d %0d", i_tdata, i_tuser, tdv_tb_top.cycle);
      if (i_tuser) begin
        log_event($sformatf("marker %0d %0d", tdv_tb_top.cycle, o_transfers));
        markers++;
      end

      // Nothing can drain before the first symbol after reset has closed
      if (!i_symbol_closed && (i_tdata != '0 || i_tuser)) begin
        if (nonzero_before_symbol == 0)
          tb_error($sformatf(
                   "DAC sample %08h marker %0d at time %0d before any symbol closed",
                   i_tdata,
                   i_tuser,
                   o_transfers
                   ));
        nonzero_before_symbol++;
      end
      o_transfers <= o_transfers + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The stream starts in the second cycle after reset, because the first
  // sample enters the output buffer in the first.
  always_ff @(posedge i_clk) begin
    rst_sampled_r  <= i_rst_n;
    rst_sampled_2r <= rst_sampled_r;
  end

  dac_valid_low_in_reset :
  assert property (@(posedge i_clk) tdv_tb_top.cycle > 1 && !(rst_sampled_r && rst_sampled_2r)
                   |-> !i_tvalid)
  else tb_error("o_dac_tvalid high in reset or in the first cycle after it");

  dac_valid_high_outside_reset :
  assert property (@(posedge i_clk) tdv_tb_top.cycle > 1 && rst_sampled_r && rst_sampled_2r
                   |-> i_tvalid)
  else tb_error("o_dac_tvalid low outside reset");

  dac_known :
  assert property (@(posedge i_clk) tdv_tb_top.cycle > 1 && rst_sampled_r && rst_sampled_2r
                   |-> !$isunknown(
      {i_tvalid, i_tdata, i_tuser}
  ))
  else tb_error("DAC stream unknown outside reset");

  dac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tvalid && !o_tready |=> $stable(
      i_tdata
  ) && $stable(
      i_tuser
  ))
  else tb_error("DAC sample changed while stalled");

endmodule
