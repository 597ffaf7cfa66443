// =============================================================================
// tdv_align_corr.sv : eight-lane correlator and streaming peak search
// =============================================================================
module tdv_align_corr
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_abort,
    input  logic                     i_start,
    input  logic     [CAP_LEN_W-1:0] i_corr_len,
    output logic                     o_u_rd,
    output logic     [XU_ADDR_W-1:0] o_u_addr,
    input  csample_t                 i_u_rdata,
    output logic                     o_y_rd,
    output logic     [ Y_ADDR_W-1:0] o_y_addr,
    input  logic     [    MEM_W-1:0] i_y_rdata,
    output logic                     o_done,
    output logic     [    LAG_W-1:0] o_delay,
    output logic     [   MAG2_W-1:0] o_mag2_before,
    output logic     [   MAG2_W-1:0] o_mag2_peak,
    output logic     [   MAG2_W-1:0] o_mag2_after
);

  localparam int READ_W = CAP_LEN_W + 1;

  // ---------------------------------------------------------------------------
  // Read sequencer
  // ---------------------------------------------------------------------------
  logic                  reading_r;
  logic [PASS_IDX_W-1:0] pass_r;
  logic [    READ_W-1:0] read_r;
  logic [    READ_W-1:0] read_end_r;
  logic [ CAP_LEN_W-1:0] corr_len_r;
  logic [   Y_IDX_W-1:0] y_index;
  logic                  read_last;
  logic                  pass_last;
  logic                  next_pass;

  always_comb begin
    y_index   = Y_IDX_W'(read_r) + Y_IDX_W'(pass_r) * Y_IDX_W'(LANES);
    read_last = reading_r && (read_r == read_end_r);
    pass_last = pass_r == PASS_IDX_W'(CORR_PASSES - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reading_r  <= 1'b0;
      pass_r     <= '0;
      read_r     <= '0;
      read_end_r <= '0;
      corr_len_r <= '0;
    end else if (i_abort) begin
      reading_r <= 1'b0;
    end else if (i_start) begin
      reading_r  <= 1'b1;
      pass_r     <= '0;
      read_r     <= '0;
      read_end_r <= READ_W'(i_corr_len) + READ_W'(LANES - 2);
      corr_len_r <= i_corr_len;
    end else if (next_pass) begin
      reading_r <= 1'b1;
      pass_r    <= pass_r + PASS_IDX_W'(1);
      read_r    <= '0;
    end else if (reading_r) begin
      read_r <= read_r + READ_W'(1);
      if (read_last) begin
        reading_r <= 1'b0;
      end
    end
  end

  assign o_y_rd   = reading_r;
  assign o_y_addr = y_index[Y_IDX_W-1:1];
  assign o_u_rd   = reading_r && (read_r < READ_W'(corr_len_r));
  assign o_u_addr = read_r[XU_ADDR_W-1:0];

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------
  logic [MEM_LATENCY-1:0] tag_valid_r;
  logic [MEM_LATENCY-1:0] tag_u_r;
  logic [MEM_LATENCY-1:0] tag_half_r;
  logic [MEM_LATENCY-1:0] tag_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tag_valid_r <= '0;
      tag_u_r     <= '0;
      tag_half_r  <= '0;
      tag_last_r  <= '0;
    end else begin
      tag_valid_r <= {tag_valid_r[MEM_LATENCY-2:0], reading_r};
      tag_u_r     <= {tag_u_r[MEM_LATENCY-2:0], o_u_rd};
      tag_half_r  <= {tag_half_r[MEM_LATENCY-2:0], y_index[0]};
      tag_last_r  <= {tag_last_r[MEM_LATENCY-2:0], read_last};
    end
  end

  // ---------------------------------------------------------------------------
  // Sample line
  // ---------------------------------------------------------------------------
  // Lane l pairs the newest y with the u read l cycles earlier, so it forms
  // lag pass * 8 - 4 + l. u is zero outside 0 to CORR_LEN - 1.
  csample_t y_sample_r;
  csample_t u_line_r     [LANES];
  logic     line_valid_r;
  logic     line_last_r;


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= 1'b0;
      line_last_r  <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        u_line_r[lane] <= '0;
      end
    end else if (i_abort) begin
      line_valid_r <= 1'b0;
      line_last_r  <= 1'b0;
    end else begin
      line_valid_r <= tag_valid_r[MEM_LATENCY-1];
      line_last_r  <= tag_last_r[MEM_LATENCY-1];
      if (i_start) begin
        for (int lane = 0; lane < LANES; lane++) begin
          u_line_r[lane] <= '0;
        end
      end else if (tag_valid_r[MEM_LATENCY-1]) begin
        u_line_r[0] <= tag_u_r[MEM_LATENCY-1] ? i_u_rdata : '0;
        for (int lane = 1; lane < LANES; lane++) begin
          u_line_r[lane] <= u_line_r[lane-1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    y_sample_r <= tag_half_r[MEM_LATENCY-1] ? i_y_rdata[MEM_W-1:CSAMPLE_W]
                                            : i_y_rdata[CSAMPLE_W-1:0];
  end

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  logic                         prod_valid_r;
  logic                         prod_last_r;
  logic                         sum_valid_r;
  logic                         sum_last_r;
  logic                         acc_done_r;
  logic signed [CORR_ACC_W-1:0] acc_i_r      [LANES];
  logic signed [CORR_ACC_W-1:0] acc_q_r      [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      prod_valid_r <= 1'b0;
      prod_last_r  <= 1'b0;
      sum_valid_r  <= 1'b0;
      sum_last_r   <= 1'b0;
      acc_done_r   <= 1'b0;
    end else begin
      prod_valid_r <= line_valid_r;
      prod_last_r  <= line_valid_r && line_last_r;
      sum_valid_r  <= prod_valid_r;
      sum_last_r   <= prod_last_r;
      acc_done_r   <= sum_last_r;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [CORR_PROD_W-1:0] yi_ui_r;
    logic signed [CORR_PROD_W-1:0] yq_uq_r;
    logic signed [CORR_PROD_W-1:0] yq_ui_r;
    logic signed [CORR_PROD_W-1:0] yi_uq_r;
    logic signed [ CORR_SUM_W-1:0] sum_i_r;
    logic signed [ CORR_SUM_W-1:0] sum_q_r;

    // Products of y conj(u)
    always_ff @(posedge i_clk) begin
      yi_ui_r <= y_sample_r.i * u_line_r[lane].i;
      yq_uq_r <= y_sample_r.q * u_line_r[lane].q;
      yq_ui_r <= y_sample_r.q * u_line_r[lane].i;
      yi_uq_r <= y_sample_r.i * u_line_r[lane].q;
    end

    always_ff @(posedge i_clk) begin
      sum_i_r <= CORR_SUM_W'(yi_ui_r) + CORR_SUM_W'(yq_uq_r);
      sum_q_r <= CORR_SUM_W'(yq_ui_r) - CORR_SUM_W'(yi_uq_r);
    end

    // Accumulate, cleared between passes
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        acc_i_r[lane] <= '0;
        acc_q_r[lane] <= '0;
      end else if (i_start || acc_done_r) begin
        acc_i_r[lane] <= '0;
        acc_q_r[lane] <= '0;
      end else if (sum_valid_r) begin
        acc_i_r[lane] <= acc_i_r[lane] + CORR_ACC_W'(sum_i_r);
        acc_q_r[lane] <= acc_q_r[lane] + CORR_ACC_W'(sum_q_r);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass turnaround
  // ---------------------------------------------------------------------------
  logic running_r;

  assign next_pass = acc_done_r && !pass_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      running_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
    end else if (o_done) begin
      running_r <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Lag drain
  // ---------------------------------------------------------------------------
  // One lag leaves the drain every SQUARE_PARTS cycles, because its square is
  // formed from that many partial products on one multiplier per part.
  localparam int SQUARE_PARTS = 3;
  localparam int PHASE_W = 2;

  logic signed [CORR_ACC_W-1:0] drain_i_r     [LANES];
  logic signed [CORR_ACC_W-1:0] drain_q_r     [LANES];
  logic        [     LANES-1:0] drain_valid_r;
  logic signed [ LAG_TAG_W-1:0] drain_lag_r;
  logic                         drain_final_r;
  logic        [   PHASE_W-1:0] drain_phase_r;
  logic                         drain_step;
  logic                         drain_new;

  assign drain_step = drain_phase_r == PHASE_W'(SQUARE_PARTS - 1);
  assign drain_new  = drain_valid_r[0] && (drain_phase_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_valid_r <= '0;
      drain_lag_r   <= '0;
      drain_final_r <= 1'b0;
      drain_phase_r <= '0;
    end else if (i_abort) begin
      drain_valid_r <= '0;
      drain_final_r <= 1'b0;
      drain_phase_r <= '0;
    end else if (acc_done_r) begin
      drain_valid_r <= '1;
      drain_lag_r   <= $signed(LAG_TAG_W'(FIRST_LAG) + LAG_TAG_W'(pass_r) * LAG_TAG_W'(LANES));
      drain_final_r <= pass_last;
      drain_phase_r <= '0;
    end else if (drain_step) begin
      drain_valid_r <= drain_valid_r >> 1;
      drain_lag_r   <= drain_lag_r + LAG_TAG_W'(1);
      drain_phase_r <= '0;
    end else begin
      drain_phase_r <= drain_phase_r + PHASE_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_done_r) begin
      for (int lane = 0; lane < LANES; lane++) begin
        drain_i_r[lane] <= acc_i_r[lane];
        drain_q_r[lane] <= acc_q_r[lane];
      end
    end else if (drain_step) begin
      for (int lane = 0; lane < LANES - 1; lane++) begin
        drain_i_r[lane] <= drain_i_r[lane+1];
        drain_q_r[lane] <= drain_q_r[lane+1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // |Rt|^2 pipeline
  // ---------------------------------------------------------------------------
  // Rt = floor(R / 2^16). |Rt| is split at bit 16, and the high-high,
  // high-low and low-low products of I and Q take one cycle each on two
  // multipliers.
  logic signed [     RT_W-1:0] rt_i;
  logic signed [     RT_W-1:0] rt_q;
  logic        [ RT_MAG_W-1:0] abs_i_r;
  logic        [ RT_MAG_W-1:0] abs_q_r;
  logic                        abs_last_r;
  logic signed [LAG_TAG_W-1:0] abs_lag_r;

  always_comb begin
    rt_i = RT_W'(drain_i_r[0] >>> RT_SHIFT);
    rt_q = RT_W'(drain_q_r[0] >>> RT_SHIFT);
  end

  always_ff @(posedge i_clk) begin
    if (drain_new) begin
      abs_i_r <= $unsigned(rt_i[RT_W-1] ? -rt_i : rt_i);
      abs_q_r <= $unsigned(rt_q[RT_W-1] ? -rt_q : rt_q);
      abs_lag_r <= drain_lag_r;
      abs_last_r <= !drain_valid_r[1] && drain_final_r;
    end
  end

  logic        [SQUARE_PARTS-1:0] part_sel_r;
  logic        [SQUARE_PARTS-1:0] prod_part_r;
  logic        [      HALF_W-1:0] factor_a_i;
  logic        [      HALF_W-1:0] factor_b_i;
  logic        [      HALF_W-1:0] factor_a_q;
  logic        [      HALF_W-1:0] factor_b_q;
  logic        [    2*HALF_W-1:0] prod_i_r;
  logic        [    2*HALF_W-1:0] prod_q_r;
  logic        [      MAG2_W-1:0] square_i_r;
  logic        [      MAG2_W-1:0] square_q_r;
  logic        [      MAG2_W-1:0] mag2_r;
  logic                           square_done_r;
  logic                           mag2_valid_r;
  logic                           square_last_r;
  logic                           mag2_last_r;
  logic signed [   LAG_TAG_W-1:0] square_lag_r;
  logic signed [   LAG_TAG_W-1:0] mag2_lag_r;

  always_comb begin
    factor_a_i = HALF_W'(abs_i_r[RT_MAG_W-1:HALF_W]);
    factor_b_i = HALF_W'(abs_i_r[RT_MAG_W-1:HALF_W]);
    factor_a_q = HALF_W'(abs_q_r[RT_MAG_W-1:HALF_W]);
    factor_b_q = HALF_W'(abs_q_r[RT_MAG_W-1:HALF_W]);
    if (part_sel_r[1]) begin
      factor_b_i = abs_i_r[HALF_W-1:0];
      factor_b_q = abs_q_r[HALF_W-1:0];
    end
    if (part_sel_r[2]) begin
      factor_a_i = abs_i_r[HALF_W-1:0];
      factor_b_i = abs_i_r[HALF_W-1:0];
      factor_a_q = abs_q_r[HALF_W-1:0];
      factor_b_q = abs_q_r[HALF_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    prod_i_r <= (2 * HALF_W)'(factor_a_i) * (2 * HALF_W)'(factor_b_i);
    prod_q_r <= (2 * HALF_W)'(factor_a_q) * (2 * HALF_W)'(factor_b_q);
  end

  always_ff @(posedge i_clk) begin
    if (prod_part_r[0]) begin
      square_i_r    <= MAG2_W'(prod_i_r) << (2 * HALF_W);
      square_q_r    <= MAG2_W'(prod_q_r) << (2 * HALF_W);
      square_lag_r  <= abs_lag_r;
      square_last_r <= abs_last_r;
    end else if (prod_part_r[1]) begin
      square_i_r <= square_i_r + (MAG2_W'(prod_i_r) << (HALF_W + 1));
      square_q_r <= square_q_r + (MAG2_W'(prod_q_r) << (HALF_W + 1));
    end else if (prod_part_r[2]) begin
      square_i_r <= square_i_r + MAG2_W'(prod_i_r);
      square_q_r <= square_q_r + MAG2_W'(prod_q_r);
    end
    mag2_r      <= square_i_r + square_q_r;
    mag2_lag_r  <= square_lag_r;
    mag2_last_r <= square_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      part_sel_r    <= '0;
      prod_part_r   <= '0;
      square_done_r <= 1'b0;
      mag2_valid_r  <= 1'b0;
    end else begin
      part_sel_r    <= {part_sel_r[SQUARE_PARTS-2:0], drain_new};
      prod_part_r   <= part_sel_r;
      square_done_r <= prod_part_r[SQUARE_PARTS-1];
      mag2_valid_r  <= square_done_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Peak search
  // ---------------------------------------------------------------------------
  // Lags arrive in increasing order. A new peak takes the previous lag as its
  // left neighbour, and the lag after the peak supplies the right one.
  logic [MAG2_W-1:0] prev_mag2_r;
  logic [MAG2_W-1:0] best_mag2_r;
  logic [MAG2_W-1:0] before_mag2_r;
  logic [MAG2_W-1:0] after_mag2_r;
  logic [ LAG_W-1:0] best_lag_r;
  logic              done_r;
  logic              in_range;
  logic              new_peak;
  logic              right_of_peak;

  always_comb begin
    in_range      = (mag2_lag_r >= 0) && (mag2_lag_r < LAG_TAG_W'(NUM_LAGS));
    new_peak      = mag2_valid_r && in_range && ((mag2_lag_r == 0) || (mag2_r > best_mag2_r));
    right_of_peak = mag2_valid_r && (mag2_lag_r == LAG_TAG_W'(best_lag_r) + LAG_TAG_W'(1));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_mag2_r   <= '0;
      best_mag2_r   <= '0;
      before_mag2_r <= '0;
      after_mag2_r  <= '0;
      best_lag_r    <= '0;
      done_r        <= 1'b0;
    end else if (i_abort) begin
      done_r <= 1'b0;
    end else begin
      done_r <= mag2_valid_r && mag2_last_r;
      if (mag2_valid_r) begin
        prev_mag2_r <= mag2_r;
      end
      if (new_peak) begin
        best_mag2_r   <= mag2_r;
        best_lag_r    <= mag2_lag_r[LAG_W-1:0];
        before_mag2_r <= prev_mag2_r;
      end else if (right_of_peak) begin
        after_mag2_r <= mag2_r;
      end
    end
  end

  assign o_done        = done_r;
  assign o_delay       = best_lag_r;
  assign o_mag2_before = before_mag2_r;
  assign o_mag2_peak   = best_mag2_r;
  assign o_mag2_after  = after_mag2_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);
  a_corr_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_corr_len >= CAP_LEN_W'(NUM_LAGS) && i_corr_len <= CAP_LEN_W'(CAP_MAX));
  a_y_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      reading_r |-> int'(y_index) <= int'(corr_len_r) + Y_EXTRA - 2);
  a_lag_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mag2_valid_r && !mag2_last_r |=> !mag2_valid_r || mag2_lag_r == $past(
      mag2_lag_r
  ) + 1);
`endif

endmodule
