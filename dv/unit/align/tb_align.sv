// =============================================================================
// tb_align.sv : observation alignment unit testbench
// =============================================================================
module tb_align;
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;

  localparam int MAX_CASES = 96;
  localparam int MAX_ROWS = 16384 + 65536 + 256;
  localparam int Y_WORDS = CAP_MAX + Y_EXTRA;
  localparam longint WATCHDOG_CYCLES = 20_000_000;
  localparam int DONE_TIMEOUT = 450_000;
  localparam real DELTA_BOUND = 1.0 / 1024.0;
  localparam real BEST_BOUND = 0.003;
  localparam real NO_BEST = 9.0;
  localparam int SCOPE_DELTA = 1;
  localparam int SCOPE_REPORTED = 2;
  localparam real GAIN_SCALE = real'(1 << GAIN_FRAC);
  localparam real GAIN_BOUND = 1.0 / 4096.0;
  localparam real Z_BOUND = 1.0 / 1048576.0;
  localparam real E_RELATIVE = 0.02;
  localparam real E_POWER = 1.0 / 4194304.0;
  localparam real GAIN_LOW = 0.25;
  localparam real GAIN_HIGH = 2.0;
  localparam int TAP_FRAC = 16;
  localparam longint SIXTH = 43691;
  localparam int SIXTH_SHIFT = 18;
  localparam int TAP_W = 18;
  localparam int YR_W = 18;
  localparam int Z_W = 18;
  localparam longint DIFF_MIN = -65536;
  localparam longint DIFF_MAX = 65535;
  localparam int REPLAY_FIRST = 17;
  localparam int REJECT_CYCLES = 72;
  localparam int ALIGN_CAP_PASSES = 15;
  localparam int ALIGN_CYCLES = 887;
  localparam int REPLAY_TAIL_MAX = 4;
  localparam int ABORT_IDLE_MAX = 16;
  localparam int ABORT_QUIET = 3000;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #6.836 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog: no finish after %0d cycles", cycle);
      $finish;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  csample_t                        tap_x;
  csample_t                        tap_u;
  logic                            tap_valid;
  logic                            tap_bank;
  logic                            obs_tvalid;
  logic                            obs_tready;
  logic            [CSAMPLE_W-1:0] obs_tdata;
  capture_cfg_t                    cfg;
  logic                            abort;
  logic                            capture_start;
  logic                            busy;
  logic                            aligning;
  logic                            capture_done;
  capture_result_t                 result;
  logic                            replay_start;
  logic                            replay_valid;
  logic                            replay_ready;
  replay_t                         replay;
  logic                            rd_en;
  logic            [          1:0] rd_sel;
  logic            [  Y_IDX_W-1:0] rd_addr;
  logic            [CSAMPLE_W-1:0] rd_data;

  tdv_obs_align u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_tap_x        (tap_x),
      .i_tap_u        (tap_u),
      .i_tap_valid    (tap_valid),
      .i_tap_bank     (tap_bank),
      .i_obs_tvalid   (obs_tvalid),
      .o_obs_tready   (obs_tready),
      .i_obs_tdata    (obs_tdata),
      .i_cfg          (cfg),
      .i_abort        (abort),
      .i_capture_start(capture_start),
      .o_busy         (busy),
      .o_aligning     (aligning),
      .o_capture_done (capture_done),
      .o_result       (result),
      .i_replay_start (replay_start),
      .o_replay_valid (replay_valid),
      .i_replay_ready (replay_ready),
      .o_replay       (replay),
      .i_rd_en        (rd_en),
      .i_rd_sel       (rd_sel),
      .i_rd_addr      (rd_addr),
      .o_rd_data      (rd_data)
  );

  // ---------------------------------------------------------------------------
  // Case table and stimulus
  // ---------------------------------------------------------------------------
  string         vector_dir;
  int            case_count;
  string         case_name    [MAX_CASES];
  int            case_cap     [MAX_CASES];
  int            case_corr    [MAX_CASES];
  int            case_coarse  [MAX_CASES];
  int            case_limit   [MAX_CASES];
  int            case_rows    [MAX_CASES];
  int            exp_cause    [MAX_CASES];
  int            exp_bank     [MAX_CASES];
  int            exp_clip     [MAX_CASES];
  int            exp_d0       [MAX_CASES];
  real           exp_delta    [MAX_CASES];
  real           exp_g_i      [MAX_CASES];
  real           exp_g_q      [MAX_CASES];
  real           exp_err      [MAX_CASES];
  longint        exp_pwr      [MAX_CASES];
  real           exp_best     [MAX_CASES];
  int            exp_scope    [MAX_CASES];

  logic   [31:0] row_x        [ MAX_ROWS];
  logic   [31:0] row_u        [ MAX_ROWS];
  logic   [ 3:0] row_flags    [ MAX_ROWS];
  logic   [31:0] row_obs      [ MAX_ROWS];
  real           z_ref_i      [  CAP_MAX];
  real           z_ref_q      [  CAP_MAX];
  int            loaded_rows;
  bit            bounds_held;

  int            errors;
  int            checks;
  int            first_errors;

  task automatic fail(input string what);
    errors++;
    $display("FAIL %s", what);
  endtask

  task automatic load_cases();
    int handle;
    int count;
    handle = $fopen({vector_dir, "/cases.txt"}, "r");
    if (handle == 0) begin
      $display("FAIL vectors: cannot open %s/cases.txt", vector_dir);
      $finish;
    end
    case_count = 0;
    while (!$feof(
        handle
    )) begin
      int index;
      count = $fscanf(
          handle,
          "%d %s %d %d %d %d %d %d %d %d %d %f %f %f %f %d %f %d\n",
          index,
          case_name[case_count],
          case_cap[case_count],
          case_corr[case_count],
          case_coarse[case_count],
          case_limit[case_count],
          case_rows[case_count],
          exp_cause[case_count],
          exp_bank[case_count],
          exp_clip[case_count],
          exp_d0[case_count],
          exp_delta[case_count],
          exp_g_i[case_count],
          exp_g_q[case_count],
          exp_err[case_count],
          exp_pwr[case_count],
          exp_best[case_count],
          exp_scope[case_count]
      );
      if (count == 18) case_count++;
    end
    $fclose(handle);
  endtask

  task automatic load_stimulus(input int index);
    int handle;
    int count;
    handle = $fopen($sformatf("%s/stim_%0d.txt", vector_dir, index), "r");
    if (handle == 0) begin
      $display("FAIL vectors: cannot open stimulus %0d", index);
      $finish;
    end
    loaded_rows = 0;
    while (!$feof(
        handle
    ) && loaded_rows < MAX_ROWS) begin
      count = $fscanf(
          handle,
          "%h %h %h %h\n",
          row_x[loaded_rows],
          row_u[loaded_rows],
          row_flags[loaded_rows],
          row_obs[loaded_rows]
      );
      if (count == 4) loaded_rows++;
    end
    $fclose(handle);
    if (exp_cause[index] == 0) begin
      handle = $fopen($sformatf("%s/z_%0d.txt", vector_dir, index), "r");
      for (int n = 0; n < case_cap[index]; n++) begin
        count = $fscanf(handle, "%f %f\n", z_ref_i[n], z_ref_q[n]);
      end
      $fclose(handle);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stream drivers
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge. Row r is sampled on the rising edge r
  // cycles after the one that samples the start pulse.
  int playing_row;
  bit playing;
  bit start_pending;
  bit pulse_pending;
  bit release_pending;
  bit first_start_seen;

  task automatic drive_row(input int row);
    tap_x      = row_x[row];
    tap_u      = row_u[row];
    tap_valid  = row_flags[row][0];
    tap_bank   = row_flags[row][1];
    obs_tvalid = row_flags[row][2];
    obs_tdata  = row_obs[row];
  endtask

  task automatic drive_idle();
    tap_x      = csample_t'($urandom);
    tap_u      = csample_t'($urandom);
    tap_valid  = 1'($urandom);
    tap_bank   = 1'($urandom);
    obs_tvalid = 1'($urandom);
    obs_tdata  = $urandom;
  endtask

  // Reset release and a pending start are applied on the same falling edge,
  // so the start is sampled in the first cycle after reset.
  always @(negedge clk) begin
    capture_start = 1'b0;
    if (release_pending) begin
      release_pending = 1'b0;
      rst_n           = 1'b1;
    end
    if (start_pending) begin
      start_pending = 1'b0;
      capture_start = 1'b1;
      playing       = 1'b1;
      playing_row   = 0;
    end
    if (pulse_pending) begin
      pulse_pending = 1'b0;
      capture_start = 1'b1;
    end
    if (playing) begin
      if (playing_row < loaded_rows) begin
        drive_row(playing_row);
        playing_row++;
      end else begin
        drive_idle();
        playing = 1'b0;
      end
    end else begin
      drive_idle();
    end
  end

  // ---------------------------------------------------------------------------
  // Written-location monitor
  // ---------------------------------------------------------------------------
  // Every x, u and y index that the engine reads must have been written by
  // the current capture.
  bit y_written[Y_WORDS];
  bit x_written[CAP_MAX];
  int unwritten_reads;

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_dut.u_store.u_capture.i_start) begin
        y_written = '{default: 1'b0};
        x_written = '{default: 1'b0};
      end
      if (u_dut.u_store.u_capture.o_y_wr) y_written[u_dut.u_store.u_capture.y_index_r] = 1'b1;
      if (u_dut.u_store.u_capture.o_xu_wr) x_written[u_dut.u_store.u_capture.x_index_r] = 1'b1;
      if (u_dut.u_corr.o_y_rd && !y_written[u_dut.u_corr.u_feed.y_index]) unwritten_reads++;
      if (u_dut.u_corr.o_u_rd && !x_written[u_dut.u_corr.o_u_addr]) unwritten_reads++;
      if (u_dut.u_stream.o_y_rd && !y_written[u_dut.u_stream.u_ctrl.y_index]) unwritten_reads++;
      if (u_dut.u_stream.o_xu_rd && !x_written[u_dut.u_stream.o_xu_addr]) unwritten_reads++;
    end
  end

  // ---------------------------------------------------------------------------
  // Done monitor
  // ---------------------------------------------------------------------------
  int done_pulses;
  bit rst_n_past;

  always @(posedge clk) begin
    if (rst_n && !rst_n_past && capture_start && !busy) first_start_seen = 1'b1;
    rst_n_past <= rst_n;
  end

  always @(negedge clk) begin
    if (rst_n && capture_done) done_pulses++;
  end

  // Alignment flag of the last capture
  bit aligning_seen;

  always @(posedge clk) begin
    if (!rst_n || (capture_start && !busy)) aligning_seen <= 1'b0;
    else if (aligning) aligning_seen <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Capture, check, replay and readback
  // ---------------------------------------------------------------------------
  task automatic start_capture(input int index);
    cfg.cap_len      = CAP_LEN_W'(case_cap[index]);
    cfg.corr_len     = CAP_LEN_W'(case_corr[index]);
    cfg.coarse_delay = COARSE_W'(case_coarse[index]);
    cfg.clip_limit   = CLIP_COUNT_W'(case_limit[index]);
    start_pending    = 1'b1;
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic pulse_start();
    pulse_pending = 1'b1;
    @(posedge clk);
    @(negedge clk);
  endtask

  task automatic wait_done(input int index, output int cycles);
    cycles = 0;
    while (!capture_done && cycles < DONE_TIMEOUT) begin
      @(posedge clk);
      #1;
      cycles++;
    end
    if (!capture_done) fail($sformatf("%s: no capture done", case_name[index]));
  endtask

  // ---------------------------------------------------------------------------
  // Reference at the reported delay
  // ---------------------------------------------------------------------------
  // Above -20 dB E/P the delay is not bounded, so G, z and E are held against
  // the double-precision equations at the delay that the unit reports, with
  // the Farrow taps, yr and z in their internal formats.
  function automatic longint saturate(input longint value, input int width);
    longint high;
    high = (longint'(1) <<< (width - 1)) - 1;
    if (value > high) return high;
    if (value < -high - 1) return -high - 1;
    return value;
  endfunction

  function automatic longint part(input logic [31:0] word, input bit quadrature);
    return quadrature ? longint'($signed(word[31:16])) : longint'($signed(word[15:0]));
  endfunction

  task automatic reference_at(input int index, input longint total_code, output real g_i,
                              output real g_q, output longint err);
    longint one;
    longint mu;
    longint m;
    longint square;
    longint taps    [      4];
    longint yr_i    [CAP_MAX];
    longint yr_q    [CAP_MAX];
    longint cross_i;
    longint cross_q;
    longint power;
    real    g_norm;
    one = longint'(1) <<< TAP_FRAC;
    m = total_code >>> TAP_FRAC;
    mu = total_code - (m <<< TAP_FRAC);

    // Farrow taps
    square = (mu * mu) >>> TAP_FRAC;
    taps[0] = ((((square - mu) * (2 * one - mu)) >>> TAP_FRAC) * SIXTH) >>> SIXTH_SHIFT;
    taps[1] = ((one - square) * (2 * one - mu)) >>> (TAP_FRAC + 1);
    taps[2] = ((2 * mu - square) * (one + mu)) >>> (TAP_FRAC + 1);
    taps[3] = ((((square - mu) * (one + mu)) >>> TAP_FRAC) * SIXTH) >>> SIXTH_SHIFT;
    foreach (taps[k]) taps[k] = saturate(taps[k], TAP_W);

    // Resampled observation and least-squares gain
    cross_i = 0;
    cross_q = 0;
    power   = 0;
    for (int n = 0; n < case_cap[index]; n++) begin
      longint sum_i;
      longint sum_q;
      longint x_i;
      longint x_q;
      int     base;
      sum_i = 0;
      sum_q = 0;
      base  = case_coarse[index] + n + int'(m) + 4 - 1;
      for (int k = 0; k < 4; k++) begin
        sum_i += taps[k] * part(row_obs[base+k], 1'b0);
        sum_q += taps[k] * part(row_obs[base+k], 1'b1);
      end
      yr_i[n] = saturate((sum_i + (one >>> 1)) >>> TAP_FRAC, YR_W);
      yr_q[n] = saturate((sum_q + (one >>> 1)) >>> TAP_FRAC, YR_W);
      x_i     = part(row_x[n+4], 1'b0);
      x_q     = part(row_x[n+4], 1'b1);
      cross_i += yr_i[n] * x_i + yr_q[n] * x_q;
      cross_q += yr_q[n] * x_i - yr_i[n] * x_q;
      power += x_i * x_i + x_q * x_q;
    end
    g_i = 0.0;
    g_q = 0.0;
    if (cross_i != 0 || cross_q != 0) begin
      g_i = real'(cross_i) / real'(power);
      g_q = real'(cross_q) / real'(power);
    end
    g_norm = g_i * g_i + g_q * g_q;

    // Normalized observation and error
    err = 0;
    for (int n = 0; n < case_cap[index]; n++) begin
      longint z_i;
      longint z_q;
      longint d_i;
      longint d_q;
      z_i = 0;
      z_q = 0;
      if (g_norm > 0.0) begin
        z_i = saturate(
            longint'($floor((real'(yr_i[n]) * g_i + real'(yr_q[n]) * g_q) / g_norm + 0.5)), Z_W);
        z_q = saturate(
            longint'($floor((real'(yr_q[n]) * g_i - real'(yr_i[n]) * g_q) / g_norm + 0.5)), Z_W);
      end
      z_ref_i[n] = real'(z_i);
      z_ref_q[n] = real'(z_q);
      d_i = z_i - part(row_x[n+4], 1'b0);
      d_q = z_q - part(row_x[n+4], 1'b1);
      d_i = (d_i < DIFF_MIN) ? DIFF_MIN : (d_i > DIFF_MAX) ? DIFF_MAX : d_i;
      d_q = (d_q < DIFF_MIN) ? DIFF_MIN : (d_q > DIFF_MAX) ? DIFF_MAX : d_q;
      err += d_i * d_i + d_q * d_q;
    end
  endtask

  function automatic bit gain_in_range(input real g_i, input real g_q);
    real g_abs;
    g_abs = $sqrt(g_i * g_i + g_q * g_q);
    if (g_abs == 0.0) return 1'b1;
    return g_abs >= GAIN_LOW && g_abs <= GAIN_HIGH && g_i < GAIN_HIGH && -g_i < GAIN_HIGH &&
        g_q < GAIN_HIGH && -g_q < GAIN_HIGH;
  endfunction

  task automatic check_result(input int index);
    real delta;
    real g_i;
    real g_q;
    real g_err;
    real g_abs;
    real e_err;
    real held_g_i;
    real held_g_q;
    real held_err;
    longint held_code;
    string name;
    name = case_name[index];
    bounds_held = 1'b0;
    checks++;
    if (int'(result.cause) != exp_cause[index])
      fail($sformatf("%s: cause %0d, expected %0d", name, result.cause, exp_cause[index]));
    if (int'(result.bank) != exp_bank[index])
      fail($sformatf("%s: bank %0d, expected %0d", name, result.bank, exp_bank[index]));
    if (int'(result.clip_count) != exp_clip[index])
      fail($sformatf("%s: clip count %0d, expected %0d", name, result.clip_count, exp_clip[index]));
    if (exp_cause[index] != 0) return;
    delta = real'(result.frac) / 65536.0;
    g_i = real'(result.gain.i) / GAIN_SCALE;
    g_q = real'(result.gain.q) / GAIN_SCALE;

    // Reference of G, z and E
    held_g_i = exp_g_i[index];
    held_g_q = exp_g_q[index];
    held_err = exp_err[index];
    bounds_held = (exp_scope[index] & SCOPE_DELTA) != 0;
    if ((exp_scope[index] & SCOPE_REPORTED) != 0) begin
      longint reported_err;
      held_code = (longint'(exp_d0[index]) <<< TAP_FRAC) + longint'(result.frac);
      reference_at(index, held_code, held_g_i, held_g_q, reported_err);
      held_err = real'(reported_err);
      bounds_held = gain_in_range(held_g_i, held_g_q);
    end
    g_abs = $sqrt(held_g_i ** 2 + held_g_q ** 2);
    g_err = $sqrt((g_i - held_g_i) ** 2 + (g_q - held_g_q) ** 2);
    e_err = real'(result.err) - held_err;
    if (e_err < 0) e_err = -e_err;
    if (int'(result.delay) != exp_d0[index])
      fail($sformatf("%s: d0 %0d, expected %0d", name, result.delay, exp_d0[index]));
    if (longint'(result.pwr) != exp_pwr[index])
      fail($sformatf("%s: P %0d, expected %0d", name, result.pwr, exp_pwr[index]));
    if ((exp_scope[index] & SCOPE_DELTA) != 0 &&
        ((delta - exp_delta[index]) > DELTA_BOUND || (exp_delta[index] - delta) > DELTA_BOUND))
      fail($sformatf("%s: delta %f, expected %f", name, delta, exp_delta[index]));
    if (exp_best[index] < NO_BEST &&
        ((delta - exp_best[index]) > BEST_BOUND || (exp_best[index] - delta) > BEST_BOUND))
      fail($sformatf("%s: delta %f, least error at %f", name, delta, exp_best[index]));
    if (bounds_held && g_err > GAIN_BOUND * g_abs)
      fail($sformatf("%s: G (%f, %f), expected (%f, %f)", name, g_i, g_q, held_g_i, held_g_q));
    if (bounds_held && e_err > E_RELATIVE * held_err + E_POWER * real'(exp_pwr[index]))
      fail($sformatf("%s: E %0d, expected %f", name, result.err, held_err));
    $display(
        "INFO %s: d0 %0d delta %f (ref %f, least error %f) G (%f, %f) err %0d (ref %.1f) P %0d",
        name, result.delay, delta, exp_delta[index], exp_best[index], g_i, g_q, result.err,
        exp_err[index], result.pwr);
    if ((exp_scope[index] & SCOPE_REPORTED) != 0)
      $display(
          "INFO %s: E/P above -20 dB, no delta bound, G (%f, %f) and E %.1f at the reported delta",
          name,
          held_g_i,
          held_g_q,
          held_err
      );
    if (!bounds_held) $display("INFO %s: gain out of range, no G, z or E bound", name);
  endtask

  task automatic run_replay(input int index, input int ready_percent);
    int  received;
    real error_sum;
    real ref_sum;
    int  cycles;
    int  bad_fields;
    int  first_valid;
    int  tail;
    replay_start = 1'b1;
    @(negedge clk);
    replay_start = 1'b0;
    received     = 0;
    error_sum    = 0.0;
    ref_sum      = 0.0;
    cycles       = 0;
    bad_fields   = 0;
    first_valid  = 0;
    while (received < case_cap[index] && cycles < DONE_TIMEOUT) begin
      replay_ready = ($urandom_range(99) < ready_percent);
      @(posedge clk);
      cycles++;
      if (replay_valid && first_valid == 0) first_valid = cycles;
      if (replay_valid && replay_ready) begin
        real dz_i;
        real dz_q;
        dz_i = real'(replay.z.i) - z_ref_i[received];
        dz_q = real'(replay.z.q) - z_ref_q[received];
        error_sum += dz_i * dz_i + dz_q * dz_q;
        ref_sum += z_ref_i[received] ** 2 + z_ref_q[received] ** 2;
        if (replay.x != row_x[received+4] || replay.u != row_u[received+4]) bad_fields++;
        if (replay.first != (received == 0) || replay.last != (received == case_cap[index] - 1))
          bad_fields++;
        received++;
      end
      @(negedge clk);
    end
    replay_ready = 1'b0;
    checks++;
    if (received != case_cap[index])
      fail($sformatf("%s: replay delivered %0d of %0d", case_name[index], received, case_cap[index]
           ));
    if (bad_fields != 0)
      fail($sformatf("%s: replay x, u or flags wrong on %0d triples", case_name[index], bad_fields
           ));
    if (bounds_held && error_sum > Z_BOUND * ref_sum)
      fail($sformatf(
           "%s: z error %e of the reference power, bound %e",
           case_name[index],
           error_sum / ref_sum,
           Z_BOUND
           ));
    $display("INFO %s: replay z error %.2f dB of the reference at %0d%% ready", case_name[index],
             10.0 * $log10((error_sum + 1e-30) / (ref_sum + 1e-30)), ready_percent);
    tail = 0;
    while (busy && tail < 40) begin
      @(negedge clk);
      tail++;
    end
    $display(
        "INFO %s: first triple %0d cycles after the request, busy low %0d cycles after the last",
        case_name[index], first_valid, tail);
    if (ready_percent == 100 && cycles != case_cap[index] + REPLAY_FIRST - 1)
      fail($sformatf(
           "%s: %0d cycles for %0d triples at full ready", case_name[index], cycles, case_cap[index]
           ));
    if (first_valid != REPLAY_FIRST)
      fail($sformatf("%s: first triple after %0d cycles", case_name[index], first_valid));
    if (tail > REPLAY_TAIL_MAX)
      fail($sformatf("%s: busy %0d cycles after the last triple", case_name[index], tail));
    if (replay_valid) fail($sformatf("%s: replay valid after the pass", case_name[index]));
  endtask

  task automatic read_word(input logic [1:0] sel, input int addr, output logic [31:0] data);
    rd_en   = 1'b1;
    rd_sel  = sel;
    rd_addr = Y_IDX_W'(addr);
    @(negedge clk);
    rd_en   = 1'b0;
    rd_sel  = 2'($urandom);
    rd_addr = Y_IDX_W'($urandom);
    @(negedge clk);
    @(negedge clk);
    // The word is present in the third cycle after the request.
    data = rd_data;
  endtask

  task automatic check_readback(input int index);
    int          addresses[6];
    logic [31:0] data;
    int          y_len;
    y_len = case_cap[index] + Y_EXTRA;
    addresses = '{0, 1, 2, case_cap[index] / 2 + 1, case_cap[index] - 2, case_cap[index] - 1};
    checks++;
    foreach (addresses[slot]) begin
      int n;
      n = addresses[slot];
      read_word(2'd0, n, data);
      if (data != row_x[n+4])
        fail($sformatf("%s: CAP_X[%0d] %h, expected %h", case_name[index], n, data, row_x[n+4]));
      read_word(2'd1, n, data);
      if (data != row_u[n+4])
        fail($sformatf("%s: CAP_U[%0d] %h, expected %h", case_name[index], n, data, row_u[n+4]));
    end
    addresses = '{0, 1, 71, y_len / 2, y_len - 2, y_len - 1};
    foreach (addresses[slot]) begin
      int k;
      k = addresses[slot];
      read_word(2'd2, k, data);
      if (data != row_obs[case_coarse[index]+k]) begin
        fail($sformatf(
             "%s: CAP_Y[%0d] %h, expected %h",
             case_name[index],
             k,
             data,
             row_obs[case_coarse[index]+k]
             ));
      end
    end
  endtask

  // One capture with its checks, replay and readback
  task automatic run_case(input int index, input int ready_percent);
    load_stimulus(index);
    unwritten_reads = 0;
    start_capture(index);
    finish_case(index, ready_percent, done_pulses);
  endtask

  // The checks of a capture whose start was sampled on the last rising edge
  task automatic finish_case(input int index, input int ready_percent, input int pulses_before);
    int cycles;
    int expected_cycles;
    wait_done(index, cycles);
    @(negedge clk);
    #1;
    check_result(index);
    // The done pulse is seen in the cycle after the edge that counted it.
    expected_cycles = case_coarse[index] + case_cap[index] + REJECT_CYCLES;
    if (exp_cause[index] == 0) begin
      expected_cycles = case_coarse[index] + ALIGN_CAP_PASSES * case_cap[index] +
          CORR_PASSES * case_corr[index] + ALIGN_CYCLES;
    end
    $display("INFO %s: done %0d cycles after the start", case_name[index], cycles);
    if (cycles != expected_cycles)
      fail($sformatf(
           "%s: done %0d cycles after the start, expected %0d",
           case_name[index],
           cycles,
           expected_cycles
           ));
    if (done_pulses != pulses_before + 1)
      fail($sformatf("%s: %0d done pulses", case_name[index], done_pulses - pulses_before));
    if (busy) fail($sformatf("%s: busy after done", case_name[index]));
    if (aligning_seen != (exp_cause[index] == 0))
      fail($sformatf("%s: alignment flag seen %0d", case_name[index], aligning_seen));
    if (exp_cause[index] == 0) begin
      run_replay(index, ready_percent);
    end
    check_readback(index);
    if (unwritten_reads != 0)
      fail($sformatf(
           "%s: %0d reads of unwritten capture locations", case_name[index], unwritten_reads));
  endtask

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  // No done pulse, replay triple or busy cycle may follow an abort.
  task automatic expect_quiet(input string name, input int cycles);
    int pulses_before;
    pulses_before = done_pulses;
    repeat (cycles) begin
      @(negedge clk);
      if (busy || replay_valid) begin
        fail($sformatf("%s: busy or replay valid after the abort", name));
        break;
      end
    end
    if (done_pulses != pulses_before) fail($sformatf("%s: done pulse after the abort", name));
  endtask

  // Abort a capture of case index some cycles into a step, of the first or
  // the second refinement. With restart set, a new capture of the same case
  // starts in the first cycle after busy falls and is checked in full.
  // Otherwise the unit must stay quiet, and the case then runs again from the
  // start.
  task automatic abort_capture(input string name, input int index, input align_state_e state,
                               input bit refined, input int delay, input bit restart);
    int pulses_before;
    first_errors = errors;
    load_stimulus(index);
    unwritten_reads = 0;
    start_capture(index);
    while (u_dut.u_sequence.state_r != state || u_dut.u_sequence.refine_r != refined)
      @(negedge clk);
    repeat (delay) @(negedge clk);
    pulses_before = done_pulses;
    abort = 1'b1;
    if (restart) begin
      #1;
      start_pending = 1'b1;
    end
    @(negedge clk);
    abort = 1'b0;
    if (busy) fail($sformatf("%s: busy in the cycle after the abort", name));
    if (restart) begin
      @(posedge clk);
      @(negedge clk);
      if (!busy) fail($sformatf("%s: start in the first cycle after the abort refused", name));
      finish_case(index, 100, pulses_before);
    end else begin
      expect_quiet(name, ABORT_QUIET);
      run_case(index, 100);
    end
    if (errors == first_errors) $display("PASS %s", name);
  endtask

  // Abort a replay pass of the last accepted case, then replay again in the
  // first cycle after busy falls
  task automatic abort_replay(input string name, input int index);
    first_errors = errors;
    replay_start = 1'b1;
    @(negedge clk);
    replay_start = 1'b0;
    replay_ready = 1'b1;
    repeat (200) @(negedge clk);
    replay_ready = 1'b0;
    abort        = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    if (busy || replay_valid) fail($sformatf("%s: busy or replay valid after the abort", name));
    run_replay(index, 100);
    check_readback(index);
    if (errors == first_errors) $display("PASS %s", name);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = "build/align/vectors";
    errors           = 0;
    checks           = 0;
    abort            = 1'b0;
    cycle            = 0;
    done_pulses      = 0;
    playing          = 1'b0;
    start_pending    = 1'b0;
    pulse_pending    = 1'b0;
    release_pending  = 1'b0;
    first_start_seen = 1'b0;
    capture_start    = 1'b0;
    replay_start     = 1'b0;
    replay_ready     = 1'b0;
    rd_en            = 1'b0;
    rd_sel           = '0;
    rd_addr          = '0;
    cfg              = '0;
    rst_n            = 1'b0;
    load_cases();
    repeat (5) @(negedge clk);
    if (obs_tready) fail("o_obs_tready high in reset");
    rst_n = 1'b1;
    @(negedge clk);
    if (!obs_tready) fail("o_obs_tready low after reset");

    // Every case, replay at full and at random ready
    for (int index = 0; index < case_count; index++) begin
      first_errors = errors;
      run_case(index, (index % 2) ? 40 : 100);
      if (errors == first_errors) $display("PASS %s", case_name[index]);
    end

    // A start while busy is ignored
    begin
      int cycles;
      int pulses_before;
      first_errors = errors;
      load_stimulus(8);
      pulses_before = done_pulses;
      start_capture(8);
      repeat (9000) @(negedge clk);
      pulse_start();
      repeat (5000) @(negedge clk);
      pulse_start();
      wait_done(8, cycles);
      @(negedge clk);
      check_result(8);
      repeat (200) @(negedge clk);
      if (done_pulses != pulses_before + 1) fail("start_while_busy: extra done pulse");
      run_replay(8, 70);
      if (errors == first_errors) $display("PASS start_while_busy");
    end

    // Reset in mid-capture, then a start in the first cycle after reset
    begin
      int cycles;
      first_errors = errors;
      load_stimulus(3);
      start_capture(3);
      repeat (700) @(negedge clk);
      rst_n   = 1'b0;
      playing = 1'b0;
      repeat (3) @(negedge clk);
      if (obs_tready) fail("reset_mid_capture: o_obs_tready high in reset");
      if (busy) fail("reset_mid_capture: busy in reset");
      release_pending = 1'b1;
      start_capture(3);
      if (!first_start_seen) fail("reset_mid_capture: start not in the first cycle after reset");
      wait_done(3, cycles);
      @(negedge clk);
      check_result(3);
      run_replay(3, 55);
      if (errors == first_errors) $display("PASS reset_mid_capture");
    end

    // A replay after a rejected capture is ignored
    begin
      int cycles;
      first_errors = errors;
      load_stimulus(9);
      start_capture(9);
      wait_done(9, cycles);
      @(negedge clk);
      replay_start = 1'b1;
      @(negedge clk);
      replay_start = 1'b0;
      repeat (20) @(negedge clk);
      if (busy || replay_valid) fail("replay_after_reject: replay ran");
      if (errors == first_errors) $display("PASS replay_after_reject");
    end

    // Aborts in each step of a capture and in a replay pass
    abort_capture("abort_capture_window", 3, ALIGN_CAPTURE, 1'b0, 900, 1'b0);
    abort_capture("abort_correlator", 3, ALIGN_CORRELATE, 1'b0, 1500, 1'b1);
    abort_capture("abort_fit", 24, ALIGN_FIT, 1'b0, 20, 1'b1);
    abort_capture("abort_gain_pass", 24, ALIGN_GAIN_PASS, 1'b0, 700, 1'b0);
    abort_capture("abort_gain_solve", 3, ALIGN_GAIN_SOLVE, 1'b0, 12, 1'b1);
    abort_capture("abort_error_pass", 24, ALIGN_ERROR_PASS, 1'b0, 1000, 1'b1);
    abort_capture("abort_vertex_fit", 24, ALIGN_FIT, 1'b1, 20, 1'b1);
    abort_capture("abort_refine_error_pass", 24, ALIGN_ERROR_PASS, 1'b1, 300, 1'b0);
    abort_replay("abort_replay", 24);

    // An abort while idle does nothing, and an abort wins over a start
    begin
      first_errors = errors;
      @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      if (busy) fail("abort_idle: busy after an abort while idle");
      run_replay(24, 100);
      check_readback(24);
      #1;
      start_pending = 1'b1;
      @(negedge clk);
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      expect_quiet("abort_idle", 100);
      run_replay(24, 100);
      if (errors == first_errors) $display("PASS abort_idle");
    end

    $display("INFO %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0) $display("PASS run");
    else $display("FAIL run: %0d errors", errors);
    $finish;
  end

endmodule
