// =============================================================================
// tdv_tr_sweep.sv : TR sweep control, lane rotations and write back
// =============================================================================
module tdv_tr_sweep
  import tdv_pkg::*;
#(
    parameter  int STEP_W     = TR_STEP_W,
    localparam int LANES      = 2 * SAMPLES_PER_WORD,
    localparam int LANE_SEL_W = $clog2(LANES),
    localparam int GROUP_W    = KERNEL_ADDR_W - LANE_SEL_W,
    localparam int STEP_SUM_W = STEP_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Step control
    input  logic                            i_fetch,
    input  logic                            i_pass_start,
    input  logic        [  SIZE_CODE_W-1:0] i_size,
    input  logic        [KERNEL_BASE_W-1:0] i_kernel_base,
    input  logic        [ SAMPLE_IDX_W-1:0] i_peak_index,
    input  logic signed [       STEP_W-1:0] i_step_i,
    input  logic signed [       STEP_W-1:0] i_step_q,
    output logic                            o_fetch_valid,
    output csample_t                        o_fetch_sample,
    output logic                            o_busy,

    // Symbol store TR port
    output logic                   o_tr_rd_en,
    output logic [PAIR_ADDR_W-1:0] o_tr_rd_pair,
    input  logic [   2*WORD_W-1:0] i_tr_rd_data,
    output logic                   o_tr_wr_en,
    output logic [PAIR_ADDR_W-1:0] o_tr_wr_pair,
    output logic [   2*WORD_W-1:0] o_tr_wr_data,

    // Kernel sweep read
    output logic                     o_kern_rd_en,
    output logic [KERNEL_BASE_W-1:0] o_kern_rd_base,
    output logic [      GROUP_W-1:0] o_kern_rd_group_low,
    output logic [      GROUP_W-1:0] o_kern_rd_group_high,
    output logic [   LANE_SEL_W-1:0] o_kern_rd_shift,

    // Slots, slot j on kernel bank j
    output logic signed [    STEP_W-1:0] o_step_i,
    output logic signed [STEP_SUM_W-1:0] o_step_sum,
    output logic signed [STEP_SUM_W-1:0] o_step_diff,
    output csample_t                     o_slot_sample[LANES],
    input  csample_t                     i_slot_result[LANES],

    // Written samples to the peak search, in lane order
    output logic                       o_peak_valid,
    output logic                       o_peak_first,
    output logic                       o_peak_last,
    output logic     [PAIR_ADDR_W-1:0] o_peak_pair,
    output csample_t                   o_peak_sample[LANES]
);

  localparam int RMW_DELAY = 9;  // read to write of one pair, odd
  localparam int PEAK_STAGE = RMW_DELAY - 1;  // written samples to the peak search
  localparam int SLOT_SAMPLE_STAGE = STORE_RD_LATENCY + 1;  // gathered samples to the slots

  // ---------------------------------------------------------------------------
  // Sweep control
  // ---------------------------------------------------------------------------
  logic [      GROUP_W-1:0] pass_mask;
  logic [      GROUP_W-1:0] peak_group;
  logic                     sweep_r;
  logic [  PAIR_ADDR_W-1:0] pair_r;
  logic [  PAIR_ADDR_W-1:0] last_pair_r;
  logic [      GROUP_W-1:0] mask_r;
  logic [      GROUP_W-1:0] group_low_r;
  logic [      GROUP_W-1:0] group_high_r;
  logic [   LANE_SEL_W-1:0] shift_r;
  logic [KERNEL_BASE_W-1:0] base_r;
  logic                     sweep_first_r;
  logic                     sweep_last;

  assign pass_mask  = GROUP_W'(fft_points(i_size) >> LANE_SEL_W) - 1'b1;
  assign peak_group = GROUP_W'(i_peak_index >> LANE_SEL_W);
  assign sweep_last = pair_r == last_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r       <= 1'b0;
      sweep_first_r <= 1'b0;
      pair_r        <= '0;
      last_pair_r   <= '0;
      mask_r        <= '0;
      group_low_r   <= '0;
      group_high_r  <= '0;
      shift_r       <= '0;
      base_r        <= '0;
    end else if (i_pass_start) begin
      sweep_r       <= 1'b1;
      sweep_first_r <= 1'b1;
      pair_r        <= '0;
      last_pair_r   <= PAIR_ADDR_W'(pass_mask);
      mask_r        <= pass_mask;
      group_low_r   <= (GROUP_W'(0) - peak_group) & pass_mask;
      group_high_r  <= (GROUP_W'(0) - peak_group - 1'b1) & pass_mask;
      shift_r       <= i_peak_index[LANE_SEL_W-1:0];
      base_r        <= i_kernel_base;
    end else if (sweep_r) begin
      sweep_r       <= !sweep_last;
      sweep_first_r <= 1'b0;
      pair_r        <= pair_r + 1'b1;
      group_low_r   <= (group_low_r + 1'b1) & mask_r;
      group_high_r  <= (group_high_r + 1'b1) & mask_r;
    end
  end

  assign o_kern_rd_en         = sweep_r;
  assign o_kern_rd_base       = base_r;
  assign o_kern_rd_group_low  = group_low_r;
  assign o_kern_rd_group_high = group_high_r;
  assign o_kern_rd_shift      = shift_r;

  // ---------------------------------------------------------------------------
  // Peak sample fetch
  // ---------------------------------------------------------------------------
  logic                   fetch_r;
  logic [PAIR_ADDR_W-1:0] fetch_pair_r;
  logic [ LANE_SEL_W-1:0] fetch_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_r      <= 1'b0;
      fetch_pair_r <= '0;
      fetch_lane_r <= '0;
    end else begin
      fetch_r <= i_fetch;
      if (i_fetch) begin
        fetch_pair_r <= i_peak_index[SAMPLE_IDX_W-1:LANE_SEL_W];
        fetch_lane_r <= i_peak_index[LANE_SEL_W-1:0];
      end
    end
  end

  assign o_tr_rd_en   = sweep_r || fetch_r;
  assign o_tr_rd_pair = sweep_r ? pair_r : fetch_pair_r;

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  logic [       RMW_DELAY:1] stage_valid_r;
  logic [       RMW_DELAY:1] stage_first_r;
  logic [       RMW_DELAY:1] stage_last_r;
  logic [   PAIR_ADDR_W-1:0] stage_pair_r  [1:RMW_DELAY];
  logic [STORE_RD_LATENCY:1] fetch_stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= '0;
      stage_first_r <= '0;
      stage_last_r  <= '0;
      fetch_stage_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[RMW_DELAY-1:1], sweep_r};
      stage_first_r <= {stage_first_r[RMW_DELAY-1:1], sweep_r && sweep_first_r};
      stage_last_r  <= {stage_last_r[RMW_DELAY-1:1], sweep_r && sweep_last};
      fetch_stage_r <= {fetch_stage_r[STORE_RD_LATENCY-1:1], fetch_r};
    end
  end

  always_ff @(posedge i_clk) begin
    stage_pair_r[1] <= pair_r;
    for (int s = 2; s <= RMW_DELAY; s++) begin
      stage_pair_r[s] <= stage_pair_r[s-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch return
  // ---------------------------------------------------------------------------
  logic     fetch_valid_r;
  csample_t fetch_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
    end else begin
      fetch_valid_r <= fetch_stage_r[STORE_RD_LATENCY];
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_stage_r[STORE_RD_LATENCY]) begin
      fetch_sample_r <= i_tr_rd_data[CSAMPLE_W*fetch_lane_r+:CSAMPLE_W];
    end
  end

  assign o_fetch_valid  = fetch_valid_r;
  assign o_fetch_sample = fetch_sample_r;

  // ---------------------------------------------------------------------------
  // Rotation selects
  // ---------------------------------------------------------------------------
  // Slot j works on kernel bank j, which serves lane (j + shift) mod 16. The
  // samples are rotated onto the slots and back, so the kernel reaches the
  // multipliers without a rotation in front of them. The selects hold through
  // a pass.
  logic [LANE_SEL_W-1:0] gather_sel_r [LANES];
  logic [LANE_SEL_W-1:0] scatter_sel_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int j = 0; j < LANES; j++) begin
        gather_sel_r[j]  <= '0;
        scatter_sel_r[j] <= '0;
      end
    end else begin
      for (int j = 0; j < LANES; j++) begin
        gather_sel_r[j]  <= LANE_SEL_W'(unsigned'(j)) + shift_r;
        scatter_sel_r[j] <= LANE_SEL_W'(unsigned'(j)) - shift_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Step
  // ---------------------------------------------------------------------------
  // Step control holds the step from the third cycle after the pass start to
  // the end of the sweep. The registered copies below are valid from the
  // fourth cycle, ahead of the sixth, when the first kernel and samples reach
  // the multipliers.
  logic signed [    STEP_W-1:0] step_i_r;
  logic signed [STEP_SUM_W-1:0] step_sum_r;
  logic signed [STEP_SUM_W-1:0] step_diff_r;

  always_ff @(posedge i_clk) begin
    step_i_r    <= i_step_i;
    step_sum_r  <= STEP_SUM_W'(i_step_i) + STEP_SUM_W'(i_step_q);
    step_diff_r <= STEP_SUM_W'(i_step_q) - STEP_SUM_W'(i_step_i);
  end

  assign o_step_i    = step_i_r;
  assign o_step_sum  = step_sum_r;
  assign o_step_diff = step_diff_r;

  // ---------------------------------------------------------------------------
  // Samples onto the slots
  // ---------------------------------------------------------------------------
  // The gathered samples are registered here, before the wires to the far
  // lanes, because the store's read data arrives late in the cycle. Each slot
  // registers its sample only once, beside its correction, which keeps the
  // samples in step with their kernel products.
  csample_t read_sample  [LANES];
  csample_t slot_sample_r[LANES];

  for (genvar b = 0; b < LANES; b++) begin : g_read
    assign read_sample[b] = i_tr_rd_data[CSAMPLE_W*b+:CSAMPLE_W];
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      slot_sample_r[j] <= read_sample[gather_sel_r[j]];
    end
  end

  assign o_slot_sample = slot_sample_r;

  // ---------------------------------------------------------------------------
  // Write back in lane order
  // ---------------------------------------------------------------------------
  // The write data register makes the read to write distance odd again after
  // the read-data register of the store. The peak search takes the samples a
  // cycle earlier.
  csample_t written_r   [LANES];
  csample_t write_data_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < LANES; b++) begin
      written_r[b]    <= i_slot_result[scatter_sel_r[b]];
      write_data_r[b] <= written_r[b];
    end
  end

  for (genvar b = 0; b < LANES; b++) begin : g_write
    assign o_tr_wr_data[CSAMPLE_W*b+:CSAMPLE_W] = write_data_r[b];
  end

  assign o_tr_wr_en = stage_valid_r[RMW_DELAY];
  assign o_tr_wr_pair = stage_pair_r[RMW_DELAY];

  // ---------------------------------------------------------------------------
  // Peak search inputs
  // ---------------------------------------------------------------------------
  assign o_peak_valid = stage_valid_r[PEAK_STAGE];
  assign o_peak_first = stage_first_r[PEAK_STAGE];
  assign o_peak_last = stage_last_r[PEAK_STAGE];
  assign o_peak_pair = stage_pair_r[PEAK_STAGE];
  assign o_peak_sample = written_r;

  assign o_busy = sweep_r || (|stage_valid_r) || fetch_r || (|fetch_stage_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (RMW_DELAY % 2 == 1)
    else $error("tdv_tr_sweep: read to write delay must be odd");
  end

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pass_start |-> !o_busy);
  a_fetch_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch |-> !o_busy && !i_pass_start);
  a_rd_wr_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tr_rd_en && o_tr_wr_en) |-> (o_tr_rd_pair[0] != o_tr_wr_pair[0]));
  a_fetch_not_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fetch_r && sweep_r));
  // The slots take the step a cycle late through the step registers
  a_step_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stage_valid_r[STORE_RD_LATENCY-1] && !stage_first_r[STORE_RD_LATENCY-1] |-> $stable(
      i_step_i
  ) && $stable(
      i_step_q
  ));
  a_write_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sweep_r |-> ##RMW_DELAY o_tr_wr_en && o_tr_wr_pair == $past(
      pair_r, RMW_DELAY
  ));
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_fetch, i_pass_start, o_tr_rd_en, o_tr_wr_en}
  ));

  // Slot j takes lane (j + shift) mod 16 of the pair read a cycle earlier
  csample_t expected_sample_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < LANES; j++) begin
      expected_sample_r[j] <= read_sample[LANE_SEL_W'(unsigned'(j))+shift_r];
    end
  end

  for (genvar j = 0; j < LANES; j++) begin : g_slot_sample_check
    a_slot_sample_gather :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        stage_valid_r[SLOT_SAMPLE_STAGE] |-> o_slot_sample[j] == expected_sample_r[j]);
  end
`endif

endmodule
