// =============================================================================
// tb_tdv_interp.sv : interpolator bring-up testbench
// =============================================================================
module tb_tdv_interp;

  import tdv_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int INPUT_PERIOD = 8;
  localparam int MAX_REPORTS = 10;
  localparam int FLUSH_CYCLES = 400;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic            clk;
  logic            rst_n;
  logic            enable;
  logic            valid;
  csample_t        sample;
  logic            marker;
  logic     [15:0] lim_clip;
  logic            lim_bypass;
  csample_t        out_sample;
  logic            out_marker;

  tdv_interp u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_enable    (enable),
      .i_valid     (valid),
      .i_sample    (sample),
      .i_marker    (marker),
      .i_lim_clip  (lim_clip),
      .i_lim_bypass(lim_bypass),
      .o_sample    (out_sample),
      .o_marker    (out_marker)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Vectors
  // ---------------------------------------------------------------------------
  typedef struct {
    int in_i[$];
    int in_q[$];
    int in_marker[$];
    int in_clip[$];
    int in_bypass[$];
    int exp_i[$];
    int exp_q[$];
    int exp_marker[$];
  } vectors_t;

  int out_i           [$];
  int out_q           [$];
  int out_marker_seen [$];
  int failures;
  int measured_latency[3];
  int output_shift;

  task automatic load(input string stim_file, input string exp_file, ref vectors_t vec);
    int fd;
    int count;
    int fields[5];
    fd = $fopen(stim_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_file);
    void'($fscanf(fd, "%d\n", count));
    for (int m = 0; m < count; m++) begin
      void'($fscanf(fd, "%d %d %d %d %d\n", fields[0], fields[1], fields[2], fields[3], fields[4]));
      vec.in_i.push_back(fields[0]);
      vec.in_q.push_back(fields[1]);
      vec.in_marker.push_back(fields[2]);
      vec.in_clip.push_back(fields[3]);
      vec.in_bypass.push_back(fields[4]);
    end
    $fclose(fd);
    fd = $fopen(exp_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", exp_file);
    void'($fscanf(fd, "%d\n", count));
    for (int n = 0; n < count; n++) begin
      void'($fscanf(fd, "%d %d %d\n", fields[0], fields[1], fields[2]));
      vec.exp_i.push_back(fields[0]);
      vec.exp_q.push_back(fields[1]);
      vec.exp_marker.push_back(fields[2]);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Stall pattern
  // ---------------------------------------------------------------------------
  int stall_mode;
  int stall_left;
  int mode_left;

  function automatic logic next_enable();
    if (mode_left == 0) begin
      stall_mode = $urandom_range(0, 3);
      mode_left  = $urandom_range(50, 400);
    end
    mode_left--;
    if (stall_left > 0) begin
      stall_left--;
      return 1'b0;
    end
    case (stall_mode)
      0: return 1'b1;
      1: return 1'($urandom_range(0, 1));
      2: return $urandom_range(0, 9) != 0;
      default: begin
        if ($urandom_range(0, 15) == 0) stall_left = $urandom_range(1, 30);
        return 1'b1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // One run from reset
  // ---------------------------------------------------------------------------
  // A negative stop_at runs the whole stream and a flush.
  task automatic run(ref vectors_t vec, input int stop_at);
    int   reset_cycles;
    int   ts;
    int   index;
    int   presented;
    int   total;
    logic enable_now;
    out_i.delete();
    out_q.delete();
    out_marker_seen.delete();

    // Reset with the inputs moving
    rst_n        = 1'b0;
    reset_cycles = $urandom_range(2, 6);
    repeat (reset_cycles) begin
      @(negedge clk);
      enable     = 1'($urandom_range(0, 1));
      valid      = 1'($urandom_range(0, 1));
      sample     = $urandom;
      marker     = 1'($urandom_range(0, 1));
      lim_clip   = 16'($urandom);
      lim_bypass = 1'($urandom_range(0, 1));
    end

    ts        = 0;
    presented = -1;
    total     = vec.in_i.size() * INPUT_PERIOD + FLUSH_CYCLES;
    forever begin
      @(negedge clk);
      rst_n = 1'b1;
      index = ts / INPUT_PERIOD;
      if (stop_at >= 0 && index >= stop_at) break;
      if (out_i.size() >= total) break;

      valid = (ts % INPUT_PERIOD) == 0;
      if (valid && index < vec.in_i.size()) begin
        sample.i = 16'(vec.in_i[index]);
        sample.q = 16'(vec.in_q[index]);
        marker   = 1'(vec.in_marker[index]);
        if (presented != index && vec.in_marker[index] != 0) begin
          lim_clip   = 16'(vec.in_clip[index]);
          lim_bypass = 1'(vec.in_bypass[index]);
        end
        presented = index;
      end else if (valid) begin
        sample = '0;
        marker = 1'b0;
      end else begin
        sample = $urandom;
        marker = 1'($urandom_range(0, 1));
      end

      enable_now = next_enable();
      enable     = enable_now;
      if (enable_now) begin
        out_i.push_back(int'(out_sample.i));
        out_q.push_back(int'(out_sample.q));
        out_marker_seen.push_back(int'(out_marker));
        ts++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Compare the collected output with the model
  // ---------------------------------------------------------------------------
  task automatic check(input string name, ref vectors_t vec, input int run_index);
    int first_in;
    int first_exp;
    int first_out;
    int shift;
    int errors;
    int compared;
    int n;
    int exp_i;
    int exp_q;
    int exp_marker;

    first_in  = -1;
    first_exp = -1;
    first_out = -1;
    foreach (vec.in_marker[m]) if (first_in < 0 && vec.in_marker[m] != 0) first_in = m;
    foreach (vec.exp_marker[k]) if (first_exp < 0 && vec.exp_marker[k] != 0) first_exp = k;
    foreach (out_marker_seen[e]) if (first_out < 0 && out_marker_seen[e] != 0) first_out = e;
    if (first_in < 0 || first_exp < 0 || first_out < 0) begin
      $display("FAIL %s: no marker found (input %0d, model %0d, output %0d)", name, first_in,
               first_exp, first_out);
      failures++;
      return;
    end
    measured_latency[run_index] = first_out - first_in * INPUT_PERIOD;
    shift = first_out - first_exp;
    output_shift = shift;

    errors = 0;
    compared = 0;
    foreach (out_i[e]) begin
      n = e - shift;
      if (n >= vec.exp_i.size()) break;
      exp_i      = (n < 0) ? 0 : vec.exp_i[n];
      exp_q      = (n < 0) ? 0 : vec.exp_q[n];
      exp_marker = (n < 0) ? 0 : vec.exp_marker[n];
      compared++;
      if (out_i[e] != exp_i || out_q[e] != exp_q || out_marker_seen[e] != exp_marker) begin
        if (errors < MAX_REPORTS) begin
          $display("  %s: output %0d (model %0d): got (%0d, %0d, %0d), expected (%0d, %0d, %0d)",
                   name, e, n, out_i[e], out_q[e], out_marker_seen[e], exp_i, exp_q, exp_marker);
        end
        errors++;
      end
    end
    if (errors == 0 && compared > 0) begin
      $display("PASS %s: %0d outputs match, latency %0d enabled cycles", name, compared,
               measured_latency[run_index]);
    end else begin
      $display("FAIL %s: %0d of %0d outputs differ", name, errors, compared);
      failures++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Output on the model's sample index, for the spectral checks
  // ---------------------------------------------------------------------------
  task automatic save_output(input string file_name, ref vectors_t vec);
    int fd;
    int count;
    int e;
    count = 0;
    while (count < vec.exp_i.size() && count + output_shift < out_i.size()) count++;
    fd = $fopen(file_name, "w");
    if (fd == 0) $fatal(1, "cannot write %s", file_name);
    $fdisplay(fd, "%0d", count);
    for (int n = 0; n < count; n++) begin
      e = n + output_shift;
      if (e < 0) $fdisplay(fd, "0 0");
      else $fdisplay(fd, "%0d %0d", out_i[e], out_q[e]);
    end
    $fclose(fd);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  vectors_t vec_a;
  vectors_t vec_b;
  vectors_t vec_c;

  initial begin
    string dir;
    string label;
    string suffix;
    int    seed;
    int    stop_at;
    int    spec_latency;
    int    fd;
    failures   = 0;
    stall_mode = 0;
    stall_left = 0;
    mode_left  = 0;
    rst_n      = 1'b0;
    enable     = 1'b0;
    valid      = 1'b0;
    sample     = '0;
    marker     = 1'b0;
    lim_clip   = '0;
    lim_bypass = 1'b0;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("label=%s", label)) label = "";
    suffix = $sformatf("%s_seed%0d", label, seed);
    void'($urandom(seed));
    load({dir, "/stim_a.txt"}, {dir, "/exp_a.txt"}, vec_a);
    load({dir, "/stim_b.txt"}, {dir, "/exp_b.txt"}, vec_b);
    load({dir, "/stim_c.txt"}, {dir, "/exp_c.txt"}, vec_c);
    spec_latency = -1;
    fd = $fopen({dir, "/latency.txt"}, "r");
    if (fd != 0) begin
      void'($fscanf(fd, "%d", spec_latency));
      $fclose(fd);
    end

    // Run A is cut by a reset in mid-traffic, run B starts in the first cycle
    // after that reset and drains completely, and so does run C.
    stop_at = vec_a.in_i.size() - $urandom_range(80, 200);
    run(vec_a, stop_at);
    check({"interp_reset_mid_traffic", suffix}, vec_a, 0);
    run(vec_b, -1);
    check({"interp_random_stalls", suffix}, vec_b, 1);

    // Multitone over the signal band, analysed by check_multitone.py
    run(vec_c, -1);
    check({"interp_multitone", suffix}, vec_c, 2);
    save_output({dir, "/out_c.txt"}, vec_c);

    if (spec_latency < 0) begin
      $display("FAIL interp_latency%s: no L_INTERP in the specification", suffix);
      failures++;
    end else if (measured_latency[0] != spec_latency || measured_latency[1] != spec_latency ||
                 measured_latency[2] != spec_latency) begin
      $display("FAIL interp_latency%s: %0d, %0d and %0d enabled cycles, L_INTERP is %0d", suffix,
               measured_latency[0], measured_latency[1], measured_latency[2], spec_latency);
      failures++;
    end else begin
      $display("PASS interp_latency%s: %0d enabled cycles from i_valid to the direct image",
               suffix, measured_latency[1]);
    end

    if (failures == 0) $display("PASS interp_sim%s", suffix);
    else $display("FAIL interp_sim%s", suffix);
    $finish;
  end

endmodule
