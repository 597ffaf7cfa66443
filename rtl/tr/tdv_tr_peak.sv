// =============================================================================
// tdv_tr_peak.sv : sixteen-lane peak power search over a TR sweep
// =============================================================================
module tdv_tr_peak
  import tdv_pkg::*;
#(
    localparam int LANES      = 2 * SAMPLES_PER_WORD,
    localparam int LANE_SEL_W = $clog2(LANES),
    localparam int POWER_W    = PEAK_POWER_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Written samples of one pair
    input logic                       i_valid,
    input logic                       i_first,
    input logic                       i_last,
    input logic     [PAIR_ADDR_W-1:0] i_pair,
    input csample_t                   i_sample[LANES],

    // Peak of the sweep, held until the next sweep
    output logic                        o_valid,
    output logic     [     POWER_W-1:0] o_power,
    output logic     [SAMPLE_IDX_W-1:0] o_index,
    output csample_t                    o_sample
);

  localparam int SQUARE_W = 2 * SAMPLE_W - 1;
  localparam int MAGNITUDE_W = SAMPLE_W - 1;
  localparam int STAGES = 4;
  localparam int HALF_LANES = LANES / 2;
  localparam int QUARTER_LANES = LANES / 4;

  typedef struct packed {
    logic [POWER_W-1:0]    power;
    logic [LANE_SEL_W-1:0] lane;
    csample_t sample;
  } candidate_t;

  // The square is taken from the ones' complement v of x as v^2 + s (2v + 1),
  // with each cross product of v formed once. That halves the partial products
  // of a general multiplier, and the value is exact.
  function automatic logic [SQUARE_W-1:0] square(input sample_t value);
    logic [   SAMPLE_W-1:0] bits;
    logic                   negative;
    logic [MAGNITUDE_W-1:0] magnitude;
    logic [   SQUARE_W-1:0] row       [MAGNITUDE_W+1];
    logic [   SQUARE_W-1:0] sum;

    bits      = unsigned'(value);
    negative  = bits[SAMPLE_W-1];
    magnitude = bits[MAGNITUDE_W-1:0] ^ {MAGNITUDE_W{negative}};

    for (int i = 0; i < MAGNITUDE_W; i++) begin
      row[i] = {SQUARE_W{magnitude[i]}} &
          ((SQUARE_W'(magnitude >> (i + 1)) << (2 * i + 2)) | (SQUARE_W'(1) << (2 * i)));
    end
    row[MAGNITUDE_W] = {SQUARE_W{negative}} & SQUARE_W'({magnitude, 1'b1});

    sum = '0;
    for (int i = 0; i <= MAGNITUDE_W; i++) begin
      sum = sum + row[i];
    end
    return sum;
  endfunction

  // Keep the lower lane unless the upper one is strictly larger
  function automatic candidate_t pick(input candidate_t lower, input candidate_t upper);
    return (upper.power > lower.power) ? upper : lower;
  endfunction

  // ---------------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------------
  logic [     STAGES-1:0] valid_r;
  logic [     STAGES-2:0] first_r;
  logic [     STAGES-1:0] last_r;
  logic [PAIR_ADDR_W-1:0] pair_r  [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      first_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
      first_r <= {first_r[STAGES-3:0], i_valid && i_first};
      last_r  <= {last_r[STAGES-2:0], i_valid && i_last};
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r[0] <= i_pair;
    for (int s = 1; s < STAGES; s++) begin
      pair_r[s] <= pair_r[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  logic     [SQUARE_W-1:0] square_i_r [LANES];
  logic     [SQUARE_W-1:0] square_q_r [LANES];
  csample_t                sample_s1_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LANES; b++) begin
      square_i_r[b]  <= square(i_sample[b].i);
      square_q_r[b]  <= square(i_sample[b].q);
      sample_s1_r[b] <= i_sample[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  candidate_t lane_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LANES; b++) begin
      lane_r[b].power  <= POWER_W'(square_i_r[b]) + POWER_W'(square_q_r[b]);
      lane_r[b].lane   <= LANE_SEL_W'(unsigned'(b));
      lane_r[b].sample <= sample_s1_r[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Tree, sixteen to four
  // ---------------------------------------------------------------------------
  candidate_t level1[HALF_LANES];
  candidate_t level2_r[QUARTER_LANES];

  always_comb begin
    for (int k = 0; k < HALF_LANES; k++) begin
      level1[k] = pick(lane_r[2*k], lane_r[2*k+1]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < QUARTER_LANES; k++) begin
      level2_r[k] <= pick(level1[2*k], level1[2*k+1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Tree, four to one, and running peak
  // ---------------------------------------------------------------------------
  candidate_t                   level3           [2];
  candidate_t                   winner;
  logic                         upper_wins;
  logic                         lower_beats_peak;
  logic                         upper_beats_peak;
  logic                         take_winner;
  candidate_t                   peak_r;
  logic       [PAIR_ADDR_W-1:0] peak_pair_r;

  assign level3[0] = pick(level2_r[0], level2_r[1]);
  assign level3[1] = pick(level2_r[2], level2_r[3]);

  // The last level and the running peak are compared side by side to keep
  // two comparators in series. Earlier pairs hold lower indices, so a later
  // pair must be strictly larger.
  assign upper_wins = level3[1].power > level3[0].power;
  assign lower_beats_peak = level3[0].power > peak_r.power;
  assign upper_beats_peak = level3[1].power > peak_r.power;
  assign winner = upper_wins ? level3[1] : level3[0];
  assign take_winner      = valid_r[2] &&
      (first_r[2] || (upper_wins ? upper_beats_peak : lower_beats_peak));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_r      <= '0;
      peak_pair_r <= '0;
    end else if (take_winner) begin
      peak_r      <= winner;
      peak_pair_r <= pair_r[2];
    end
  end

  assign o_valid  = last_r[3];
  assign o_power  = peak_r.power;
  assign o_index  = {peak_pair_r, peak_r.lane};
  assign o_sample = peak_r.sample;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (SAMPLE_IDX_W == PAIR_ADDR_W + LANE_SEL_W)
    else $error("tdv_tr_peak: index width must be pair plus lane");
  end

  a_first_before_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && i_first |-> !(valid_r[0] && !last_r[0]));
  a_power_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[3] |-> peak_r.power <= {1'b1, (POWER_W - 1)'(0)});
  a_pairs_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_first |-> valid_r[0] && (i_pair == pair_r[0] + 1'b1));
`endif

endmodule
