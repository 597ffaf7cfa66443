// =============================================================================
// tdv_dpd_gain_reset_tb.sv : DPD gain netlist from unknown state
// =============================================================================
module tdv_dpd_gain_reset_tb;
  import tdv_pkg::*;

  localparam int NUM_BANKS = 2;
  localparam int LATENCY = 28;
  localparam int RESET_CYCLES = 4;
  localparam int RUN_CYCLES = 200;
  localparam int UNITY_GAIN = 2 ** (COEF_W - 2);
  localparam int UNITY_SCALE = 2 ** 12;

  logic                                                  clk;
  logic                                                  rst_n;
  logic                                                  enable;
  logic signed [        DPD_INT_W-1:0]                   v_i;
  logic signed [        DPD_INT_W-1:0]                   v_q;
  logic        [$clog2(NUM_BANKS)-1:0]                   bank;
  ccoef_t      [        NUM_BANKS-1:0][   NUM_KNOTS-1:0] knots;
  logic        [        NUM_BANKS-1:0][KNOT_SCALE_W-1:0] scale;
  logic signed [        DPD_INT_W-1:0]                   w_i;
  logic signed [        DPD_INT_W-1:0]                   w_q;
  int                                                    known_cycles;
  int                                                    unknown_cycles;
  int                                                    cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Known banks
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar k = 0; k < NUM_KNOTS; k++) begin : g_knot
      assign knots[b][k].i = COEF_W'(UNITY_GAIN - 97 * k - 13 * b);
      assign knots[b][k].q = COEF_W'(31 * k - 5 * b);
    end
    assign scale[b] = KNOT_SCALE_W'(UNITY_SCALE + b);
  end

  tdv_dpd_gain #(
      .NUM_BANKS(NUM_BANKS),
      .LATENCY  (LATENCY)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_enable(enable),
      .i_v_i   (v_i),
      .i_v_q   (v_q),
      .i_bank  (bank),
      .i_knots (knots),
      .i_scale (scale),
      .o_w_i   (w_i),
      .o_w_q   (w_q)
  );

  // ---------------------------------------------------------------------------
  // Known outputs once the pipeline has filled
  // ---------------------------------------------------------------------------
  // The gain stage holds no control state, so the check is that every output
  // is known one latency after reset with known inputs.
  always @(posedge clk) begin
    if (rst_n) begin
      cycle = cycle + 1;
      if (cycle > LATENCY) begin
        if (^{w_i, w_q} === 1'bx) begin
          unknown_cycles = unknown_cycles + 1;
          if (unknown_cycles <= 5) $display("FAIL: unknown output %h %h at %0t", w_i, w_q, $time);
        end else begin
          known_cycles = known_cycles + 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reset, then a ramp of known samples
  // ---------------------------------------------------------------------------
  initial begin
    cycle          = 0;
    known_cycles   = 0;
    unknown_cycles = 0;
    rst_n          = 1'b0;
    enable         = 1'b1;
    bank           = '0;
    v_i            = '0;
    v_q            = '0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int step = 0; step < RUN_CYCLES; step++) begin
      @(posedge clk);
      #1;
      v_i  = DPD_INT_W'(step * 1499 - 90000);
      v_q  = DPD_INT_W'(70000 - step * 977);
      bank = $clog2(NUM_BANKS)'(step / 64);
    end
    if (unknown_cycles != 0 || known_cycles == 0) begin
      $display("FAIL: %0d cycles with an unknown output, %0d known", unknown_cycles, known_cycles);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
