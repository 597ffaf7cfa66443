// =============================================================================
// tdv_tb_obs_receiver.sv : observation ADC stream driver and monitor
// =============================================================================
module tdv_tb_obs_receiver
  import tdv_tb_pkg::*;
#(
    parameter int DATA_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // Analog input in full-scale units
    input real i_in_i,
    input real i_in_q,

    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [DATA_W-1:0] o_tdata
);

  localparam real FULL_SCALE = 32768.0;
  localparam longint CODE_MAX = 32767;
  localparam longint CODE_MIN = -32768;

  // ---------------------------------------------------------------------------
  // Settings and counts
  // ---------------------------------------------------------------------------
  int          gap_pct = 0;
  int unsigned gap_state = 7;
  real         full_scale = 1.0;
  int          record_fd = 0;
  longint      accepted = 0;
  longint      clipped = 0;
  real         power_sum = 0.0;

  // Forced gaps, as [first, last] cycles in which valid is low
  longint      gap_first[$];
  longint      gap_last[$];

  // Full scale is the input amplitude that maps to code 32768
  task automatic configure(input int gap_percent, input real scale, input int fd, input int seed);
    gap_pct    = gap_percent;
    full_scale = scale > 0.0 ? scale : 1.0;
    record_fd  = fd;
    gap_state  = seed_state(seed, 5);
  endtask

  task automatic schedule_gap(input longint first, input int length);
    if (length <= 0) return;
    gap_first.push_back(first);
    gap_last.push_back(first + longint'(length) - 1);
    log_event($sformatf("obs_gap %0d %0d", first, length));
  endtask

  function automatic bit forced_gap(input longint at);
    for (int k = 0; k < gap_first.size(); k++) begin
      if (at >= gap_first[k] && at <= gap_last[k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Round to the nearest code and clamp at full scale
  function automatic logic [15:0] quantize(input real value, output bit clip);
    real scaled = value / full_scale * FULL_SCALE;
    longint code = longint'(scaled >= 0.0 ? scaled + 0.5 : scaled - 0.5);
    clip = 1'b0;
    if (code >= CODE_MAX) begin
      code = CODE_MAX;
      clip = 1'b1;
    end
    if (code <= CODE_MIN) begin
      code = CODE_MIN;
      clip = 1'b1;
    end
    return 16'(code);
  endfunction

  // Mean power of the accepted samples in dB full scale
  function automatic real power_db();
    if (accepted == 0 || power_sum <= 0.0) return -999.0;
    return 10.0 * $log10(power_sum / real'(accepted));
  endfunction

  // ---------------------------------------------------------------------------
  // ADC output
  // ---------------------------------------------------------------------------
  // The ADC runs on its own, so valid stays high through the block's reset.
  always @(posedge i_clk) begin
    bit clip_i, clip_q;
    logic [15:0] code_i, code_q;

    // Every cycle the block is ready is recorded, so gaps show as valid 0
    if (record_fd != 0 && i_tready === 1'b1)
      $fdisplay(record_fd, "%0d %0d %08h", tdv_tb_top.cycle, o_tvalid, o_tdata);

    if (o_tvalid === 1'b1 && i_tready === 1'b1) begin
      accepted++;
      power_sum += (real'($signed(
          o_tdata[15:0]
      )) ** 2 + real'($signed(
          o_tdata[31:16]
      )) ** 2) / (FULL_SCALE * FULL_SCALE);
    end

    code_i = quantize(i_in_i, clip_i);
    code_q = quantize(i_in_q, clip_q);
    if (clip_i || clip_q) clipped++;
    o_tdata  <= {code_q, code_i};
    o_tvalid <= (gap_pct == 0 || int'(next_random(gap_state) % 100) >= gap_pct) &&
        !forced_gap(tdv_tb_top.cycle + 1);
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic rst_sampled_r;

  always_ff @(posedge i_clk) rst_sampled_r <= i_rst_n;

  obs_ready_low_in_reset :
  assert property (@(posedge i_clk) tdv_tb_top.cycle > 0 && !rst_sampled_r |-> !i_tready)
  else tb_error("o_obs_tready high in reset");

  obs_ready_high_outside_reset :
  assert property (@(posedge i_clk) tdv_tb_top.cycle > 0 && rst_sampled_r |-> i_tready)
  else tb_error("o_obs_tready low outside reset");

endmodule
