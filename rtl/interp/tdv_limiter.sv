// =============================================================================
// tdv_limiter.sv : windowed final peak limiter
// =============================================================================
module tdv_limiter
  import tdv_pkg::*;
  import tdv_interp_pkg::*;
#(
    parameter int LATENCY = 46
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_enable,
    input  csample_t                  i_sample,
    input  logic                      i_marker,
    input  logic     [LIM_CLIP_W-1:0] i_lim_clip,
    input  logic                      i_lim_bypass,
    output csample_t                  o_sample,
    output logic                      o_marker
);

  // ---------------------------------------------------------------------------
  // Formats and schedule
  // ---------------------------------------------------------------------------
  localparam int POWER_W = 2 * SAMPLE_W;
  localparam int ROOT_W = SAMPLE_W;
  localparam int GAIN_FRAC = SAMPLE_FRAC;
  localparam int GAIN_ONE = 1 << GAIN_FRAC;
  localparam int DIVIDEND_W = LIM_CLIP_W + GAIN_FRAC;
  localparam int QUOTIENT_W = GAIN_FRAC;
  localparam int WINDOW_RADIUS = 7;
  localparam int WINDOW_LEN = 2 * WINDOW_RADIUS + 1;
  localparam int WEIGHT_W = 16;
  localparam int SCALED_W = SAMPLE_W + LIM_GAIN_W + 1;

  // Enabled cycles after the sample reaches the limiter input
  localparam int ROOT_AT = 2 + ROOT_W;
  localparam int QUOTIENT_AT = ROOT_AT + QUOTIENT_W;
  localparam int WEIGHTED_AT = QUOTIENT_AT + 2;
  localparam int WINDOW_AT = WEIGHTED_AT + WINDOW_RADIUS + 1;
  localparam int SCALE_AT = WINDOW_AT + 1;
  localparam int OUT_AT = SCALE_AT + 2;

  // Raised-cosine window, w(k) for k = 0 to 7
  localparam logic [WEIGHT_W-1:0] WINDOW[WINDOW_RADIUS+1] = '{
      16'd32768,
      16'd31521,
      16'd27969,
      16'd22654,
      16'd16384,
      16'd10114,
      16'd4799,
      16'd1247
  };

  // ---------------------------------------------------------------------------
  // Settings sampled at the marker
  // ---------------------------------------------------------------------------
  logic [LIM_CLIP_W-1:0] clip_hold_r;
  logic                  bypass_hold_r;
  logic [LIM_CLIP_W-1:0] clip_now;
  logic                  bypass_now;

  assign clip_now   = i_marker ? i_lim_clip : clip_hold_r;
  assign bypass_now = i_marker ? i_lim_bypass : bypass_hold_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clip_hold_r   <= LIM_CLIP_RESET;
      bypass_hold_r <= 1'b0;
    end else if (i_enable) begin
      clip_hold_r   <= clip_now;
      bypass_hold_r <= bypass_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample and clip delay lines
  // ---------------------------------------------------------------------------
  tag_t                  tag_r [1:OUT_AT-1];
  logic [LIM_CLIP_W-1:0] clip_r[ 1:ROOT_AT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage < OUT_AT; stage++) begin
        tag_r[stage] <= '0;
      end
      for (int stage = 1; stage <= ROOT_AT; stage++) begin
        clip_r[stage] <= '0;
      end
    end else if (i_enable) begin
      tag_r[1] <= '{sample : i_sample, marker: i_marker, bypass: bypass_now};
      for (int stage = 2; stage < OUT_AT; stage++) begin
        tag_r[stage] <= tag_r[stage-1];
      end
      clip_r[1] <= clip_now;
      for (int stage = 2; stage <= ROOT_AT; stage++) begin
        clip_r[stage] <= clip_r[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  logic [POWER_W-1:0] power_r;

  tdv_power #(
      .IN_W(SAMPLE_W)
  ) u_power (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_i     (i_sample.i),
      .i_q     (i_sample.q),
      .o_power (power_r)
  );

  // ---------------------------------------------------------------------------
  // Magnitude and gain
  // ---------------------------------------------------------------------------
  logic [    ROOT_W-1:0] root;
  logic                  limited;
  logic [DIVIDEND_W-1:0] dividend;
  logic                  quotient_valid;
  logic [QUOTIENT_W-1:0] quotient;

  tdv_isqrt #(
      .VALUE_W(POWER_W),
      .ROOT_W (ROOT_W)
  ) u_isqrt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_value (power_r),
      .o_root  (root)
  );

  assign limited  = root > clip_r[ROOT_AT];
  assign dividend = {clip_r[ROOT_AT], GAIN_FRAC'(0)};

  tdv_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (ROOT_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_enable),
      .i_valid   (limited),
      .i_dividend(dividend),
      .i_divisor (root),
      .o_valid   (quotient_valid),
      .o_quotient(quotient)
  );

  // ---------------------------------------------------------------------------
  // Gain reduction and window weights
  // ---------------------------------------------------------------------------
  gain_t reduction_r;
  gain_t weighted_r  [WINDOW_RADIUS+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reduction_r <= '0;
      for (int k = 0; k <= WINDOW_RADIUS; k++) begin
        weighted_r[k] <= '0;
      end
    end else if (i_enable) begin
      reduction_r   <= quotient_valid ? gain_t'(GAIN_ONE) - gain_t'(quotient) : '0;
      weighted_r[0] <= reduction_r;
      for (int k = 1; k <= WINDOW_RADIUS; k++) begin
        weighted_r[k] <= gain_t'((32'(reduction_r) * 32'(WINDOW[k])) >> GAIN_FRAC);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Window maximum
  // ---------------------------------------------------------------------------
  // Transposed form: position j of the chain takes the weight of offset
  // |j - 7| for the newest sample, so the chain head holds the maximum over
  // the seven samples before and after the centre, one compare per stage.
  gain_t chain_r  [WINDOW_LEN-1];
  gain_t window_r;

  function automatic gain_t larger(input gain_t first, input gain_t second);
    return (first > second) ? first : second;
  endfunction

  function automatic int offset_of(input int position);
    return (position > WINDOW_RADIUS) ? position - WINDOW_RADIUS : WINDOW_RADIUS - position;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < WINDOW_LEN - 1; j++) begin
        chain_r[j] <= '0;
      end
      window_r <= '0;
    end else if (i_enable) begin
      chain_r[WINDOW_LEN-2] <= weighted_r[WINDOW_RADIUS];
      for (int j = 0; j < WINDOW_LEN - 2; j++) begin
        chain_r[j] <= larger(chain_r[j+1], weighted_r[offset_of(j+1)]);
      end
      window_r <= larger(chain_r[0], weighted_r[WINDOW_RADIUS]);
    end
  end

  // ---------------------------------------------------------------------------
  // Scale
  // ---------------------------------------------------------------------------
  logic signed [SCALED_W-1:0] scaled_r     [2];
  gain_t                      gain_r;
  csample_t                   out_sample_r;
  logic                       out_marker_r;
  logic signed [SCALED_W-1:0] rounded      [2];

  logic signed [LIM_GAIN_W:0] gain_signed;

  assign gain_signed = $signed({1'b0, gain_r});

  always_comb begin
    for (int rail = 0; rail < 2; rail++) begin
      rounded[rail] = scaled_r[rail] + SCALED_W'(1 << (GAIN_FRAC - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_r       <= '0;
      scaled_r[0]  <= '0;
      scaled_r[1]  <= '0;
      out_sample_r <= '0;
      out_marker_r <= 1'b0;
    end else if (i_enable) begin
      gain_r      <= gain_t'(GAIN_ONE) - window_r;
      scaled_r[0] <= SCALED_W'(tag_r[SCALE_AT].sample.i) * SCALED_W'(gain_signed);
      scaled_r[1] <= SCALED_W'(tag_r[SCALE_AT].sample.q) * SCALED_W'(gain_signed);
      if (tag_r[OUT_AT-1].bypass) begin
        out_sample_r <= tag_r[OUT_AT-1].sample;
      end else begin
        out_sample_r.i <= $signed(rounded[0][GAIN_FRAC+:SAMPLE_W]);
        out_sample_r.q <= $signed(rounded[1][GAIN_FRAC+:SAMPLE_W]);
      end
      out_marker_r <= tag_r[OUT_AT-1].marker;
    end
  end

  assign o_sample = out_sample_r;
  assign o_marker = out_marker_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == OUT_AT)
    else $error("tdv_limiter: LATENCY must be %0d", OUT_AT);
  end

  // Clip level of each output sample, for the magnitude bound only
  logic [LIM_CLIP_W-1:0] bound_clip_r[ROOT_AT+1:OUT_AT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = ROOT_AT + 1; stage <= OUT_AT; stage++) begin
        bound_clip_r[stage] <= '0;
      end
    end else if (i_enable) begin
      bound_clip_r[ROOT_AT+1] <= clip_r[ROOT_AT];
      for (int stage = ROOT_AT + 2; stage <= OUT_AT; stage++) begin
        bound_clip_r[stage] <= bound_clip_r[stage-1];
      end
    end
  end

  logic bound_bypass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_bypass_r <= 1'b1;
    end else if (i_enable) begin
      bound_bypass_r <= tag_r[OUT_AT-1].bypass;
    end
  end

  // Centre weight of sample n, aligned with its window maximum
  gain_t centre_r[WEIGHTED_AT:WINDOW_AT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = WEIGHTED_AT; stage <= WINDOW_AT; stage++) begin
        centre_r[stage] <= '0;
      end
    end else if (i_enable) begin
      centre_r[WEIGHTED_AT] <= reduction_r;
      for (int stage = WEIGHTED_AT + 1; stage <= WINDOW_AT; stage++) begin
        centre_r[stage] <= centre_r[stage-1];
      end
    end
  end

  longint bound_power;
  longint bound_limit;

  always_comb begin
    bound_power = longint'(o_sample.i) * longint'(o_sample.i)
        + longint'(o_sample.q) * longint'(o_sample.q);
    bound_limit = (longint'(bound_clip_r[OUT_AT]) + 2) * (longint'(bound_clip_r[OUT_AT]) + 2);
  end

  // Every gain is at most A / r with r = isqrt(|x|^2) > A, so a limited
  // sample stays below A + 1 before rounding, and each part rounds by half.
  a_output_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !bound_bypass_r |-> bound_power < bound_limit);

  a_window_covers_centre :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window_r >= centre_r[WINDOW_AT]);

  a_gain_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_r <= gain_t'(GAIN_ONE));
`endif

endmodule
