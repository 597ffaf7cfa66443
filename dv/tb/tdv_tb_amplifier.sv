// =============================================================================
// tdv_tb_amplifier.sv : Wiener-Hammerstein amplifier model in real arithmetic
// =============================================================================
module tdv_tb_amplifier
  import tdv_tb_pkg::*;
#(
    parameter int DATA_W = 32,
    parameter int FILTER_TAPS = 3,
    parameter int DELAY_LINE = 256,
    parameter int LAGRANGE_TAPS = 4
) (
    input logic i_clk,

    // DAC stream as seen on the wire
    input logic              i_dac_tvalid,
    input logic [DATA_W-1:0] i_dac_tdata,
    input logic              i_dac_tuser,

    // Amplifier output in full-scale units, with observation noise
    output real o_out_i,
    output real o_out_q
);

  localparam real FULL_SCALE = 32768.0;
  localparam real PI = 3.14159265358979323846;

  // ---------------------------------------------------------------------------
  // Model settings
  // ---------------------------------------------------------------------------
  real in_tap_i[FILTER_TAPS] = '{1.0, 0.08, -0.02};
  real in_tap_q[FILTER_TAPS] = '{0.0, -0.04, 0.015};
  real out_tap_i[FILTER_TAPS] = '{1.0, -0.06, 0.012};
  real out_tap_q[FILTER_TAPS] = '{0.0, 0.03, -0.01};
  real saturation = 1.0;  // Rapp saturation amplitude
  real smoothness = 2.0;  // Rapp knee parameter p
  real am_pm_rad = 10.0 * PI / 180.0;  // phase shift approached at saturation
  real delay = 9.3;  // cycles, integer and fractional part
  real gain = 0.8;
  real phase_rad = 25.0 * PI / 180.0;
  real noise_rms = 0.0;  // complex noise, total over I and Q
  real noise_db = -55.0;
  real reference_rms = 0.2;
  real cubic = 0.0;  // u (1 - cubic |u|^2) in place of the Rapp curve when non-zero

  int unsigned noise_state = 5;

  // Pre-noise output log, one line per cycle while cycles remain
  int record_fd = 0;
  longint record_left = 0;

  task automatic set_filters(input real in_i[FILTER_TAPS], input real in_q[FILTER_TAPS],
                             input real out_i[FILTER_TAPS], input real out_q[FILTER_TAPS]);
    in_tap_i  = in_i;
    in_tap_q  = in_q;
    out_tap_i = out_i;
    out_tap_q = out_q;
  endtask

  // Noise level in dB relative to a reference rms amplitude
  task automatic configure(input real sat_level, input real knee, input real am_pm_deg,
                           input real delay_cycles, input real out_gain, input real phase_deg,
                           input real noise_level_db, input real noise_reference_rms,
                           input real cubic_term, input int seed);
    saturation = sat_level;
    smoothness = knee;
    am_pm_rad = am_pm_deg * PI / 180.0;
    delay = delay_cycles;
    gain = out_gain;
    phase_rad = phase_deg * PI / 180.0;
    noise_db = noise_level_db;
    reference_rms = noise_reference_rms;
    noise_rms = reference_rms * $pow(10.0, noise_db / 20.0);
    cubic = cubic_term;
    noise_state = seed_state(seed, 4);
  endtask

  // The log goes to an open file, so the caller owns and closes it
  task automatic record(input int fd, input longint cycles);
    record_fd   = fd;
    record_left = cycles;
  endtask

  // One setting changed in mid-run, by its case name
  function automatic bit set_value(input string key, input real value);
    case (key)
      "saturation": saturation = value;
      "smoothness", "knee": smoothness = value;
      "am_pm_deg": am_pm_rad = value * PI / 180.0;
      "delay": delay = value;
      "gain": gain = value;
      "phase_deg": phase_rad = value * PI / 180.0;
      "noise_db": noise_db = value;
      "reference_rms": reference_rms = value;
      "cubic": cubic = value;
      default: return 1'b0;
    endcase
    noise_rms = reference_rms * $pow(10.0, noise_db / 20.0);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic real signed_part(input logic [15:0] code);
    return real'($signed(code)) / FULL_SCALE;
  endfunction

  function automatic real uniform_open();
    return (real'(next_random(noise_state)) + 0.5) / 4294967296.0;
  endfunction

  // Lagrange coefficient k of a four-tap fractional delay of frac + 1 samples
  function automatic real lagrange(input int k, input real frac);
    real position = frac + 1.0;
    real product = 1.0;
    for (int m = 0; m < LAGRANGE_TAPS; m++) begin
      if (m != k) product = product * (position - real'(m)) / real'(k - m);
    end
    return product;
  endfunction

  // ---------------------------------------------------------------------------
  // Signal chain
  // ---------------------------------------------------------------------------
  real x_i[FILTER_TAPS];
  real x_q[FILTER_TAPS];
  real z_i[FILTER_TAPS];
  real z_q[FILTER_TAPS];
  real w_i[ DELAY_LINE];
  real w_q[ DELAY_LINE];
  int  w_head = 0;

  initial begin
    for (int k = 0; k < FILTER_TAPS; k++) begin
      x_i[k] = 0.0;
      x_q[k] = 0.0;
      z_i[k] = 0.0;
      z_q[k] = 0.0;
    end
    for (int k = 0; k < DELAY_LINE; k++) begin
      w_i[k] = 0.0;
      w_q[k] = 0.0;
    end
    o_out_i = 0.0;
    o_out_q = 0.0;
  end

  always @(posedge i_clk) begin
    real u_i, u_q, magnitude, ratio, compress, turn, c_i, c_q;
    real acc_i, acc_q, y_i, y_q, frac, coef, radius, angle;
    int whole, slot;

    // DAC output, held through a stall and zero while invalid
    for (int k = FILTER_TAPS - 1; k > 0; k--) begin
      x_i[k] = x_i[k-1];
      x_q[k] = x_q[k-1];
    end
    x_i[0] = i_dac_tvalid ? signed_part(i_dac_tdata[15:0]) : 0.0;
    x_q[0] = i_dac_tvalid ? signed_part(i_dac_tdata[31:16]) : 0.0;

    // Input filter
    u_i = 0.0;
    u_q = 0.0;
    for (int k = 0; k < FILTER_TAPS; k++) begin
      u_i += in_tap_i[k] * x_i[k] - in_tap_q[k] * x_q[k];
      u_q += in_tap_i[k] * x_q[k] + in_tap_q[k] * x_i[k];
    end

    // Soft compression, Rapp AM/AM with a saturating AM/PM
    magnitude = $sqrt(u_i * u_i + u_q * u_q);
    ratio = magnitude / saturation;
    compress = 1.0 / $pow(1.0 + $pow(ratio, 2.0 * smoothness), 1.0 / (2.0 * smoothness));
    turn = am_pm_rad * ratio * ratio / (1.0 + ratio * ratio);
    if (cubic != 0.0) begin
      compress = 1.0 - cubic * magnitude * magnitude;
      turn = 0.0;
    end
    c_i = compress * (u_i * $cos(turn) - u_q * $sin(turn));
    c_q = compress * (u_i * $sin(turn) + u_q * $cos(turn));
    for (int k = FILTER_TAPS - 1; k > 0; k--) begin
      z_i[k] = z_i[k-1];
      z_q[k] = z_q[k-1];
    end
    z_i[0] = c_i;
    z_q[0] = c_q;

    // Output filter into the delay line
    acc_i  = 0.0;
    acc_q  = 0.0;
    for (int k = 0; k < FILTER_TAPS; k++) begin
      acc_i += out_tap_i[k] * z_i[k] - out_tap_q[k] * z_q[k];
      acc_q += out_tap_i[k] * z_q[k] + out_tap_q[k] * z_i[k];
    end
    // Circular delay line, element k is w_head - k
    w_head = (w_head + 1) % DELAY_LINE;
    w_i[w_head] = acc_i;
    w_q[w_head] = acc_q;

    // Fractional delay, taps at whole - 1 to whole + 2
    whole  = int'($floor(delay));
    frac   = delay - real'(whole);
    if (whole < 1) whole = 1;
    if (whole > DELAY_LINE - LAGRANGE_TAPS) whole = DELAY_LINE - LAGRANGE_TAPS;
    y_i = 0.0;
    y_q = 0.0;
    for (int k = 0; k < LAGRANGE_TAPS; k++) begin
      slot = (w_head - (whole - 1 + k) + DELAY_LINE) % DELAY_LINE;
      coef = lagrange(k, frac);
      y_i += coef * w_i[slot];
      y_q += coef * w_q[slot];
    end

    // Gain and phase offset, then observation noise
    acc_i = gain * (y_i * $cos(phase_rad) - y_q * $sin(phase_rad));
    acc_q = gain * (y_i * $sin(phase_rad) + y_q * $cos(phase_rad));
    if (record_fd != 0 && record_left > 0) begin
      $fdisplay(record_fd, "%0d %0d %08h %0d %.17e %.17e", tdv_tb_top.cycle, i_dac_tvalid,
                i_dac_tdata, i_dac_tuser, acc_i, acc_q);
      record_left--;
    end
    if (noise_rms > 0.0) begin
      radius = noise_rms * $sqrt(-$ln(uniform_open()));
      angle  = 2.0 * PI * uniform_open();
      acc_i += radius * $cos(angle);
      acc_q += radius * $sin(angle);
    end
    o_out_i <= acc_i;
    o_out_q <= acc_q;
  end

endmodule
