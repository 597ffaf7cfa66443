// =============================================================================
// tdv_align_stream.sv : Farrow resampler, gain, error and replay passes
// =============================================================================
module tdv_align_stream
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_abort,
    input  logic                              i_start,
    input  stream_mode_e                      i_mode,
    input  logic         [     CAP_LEN_W-1:0] i_cap_len,
    input  logic signed  [SHIFT_OFFSET_W-1:0] i_offset,
    input  farrow_coef_t                      i_coef,
    input  logic signed  [         INV_W-1:0] i_inv_i,
    input  logic signed  [         INV_W-1:0] i_inv_q,
    input  logic         [      ZSHIFT_W-1:0] i_z_shift,
    output logic                              o_xu_rd,
    output logic         [     XU_ADDR_W-1:0] o_xu_addr,
    input  logic         [         MEM_W-1:0] i_xu_rdata,
    output logic                              o_y_rd,
    output logic         [      Y_ADDR_W-1:0] o_y_addr,
    input  logic         [         MEM_W-1:0] i_y_rdata,
    output logic                              o_done,
    output logic signed  [     NUM_ACC_W-1:0] o_num_i,
    output logic signed  [     NUM_ACC_W-1:0] o_num_q,
    output logic         [          EP_W-1:0] o_den,
    output logic         [          EP_W-1:0] o_err,
    output logic                              o_replay_valid,
    input  logic                              i_replay_ready,
    output replay_t                           o_replay
);

  localparam int READ_W = CAP_LEN_W + 1;
  localparam int LEAD_READS = FARROW_TAPS - 1;
  localparam int COUNT_W = $clog2(REPLAY_DEPTH) + 1;
  localparam int MUL_W = YR_W + INV_W;  // shared 18 x 18 products
  localparam int MUL_SUM_W = MUL_W + 1;
  localparam int POWER_W = 2 * SAMPLE_W;
  localparam logic signed [YR_W-1:0] YR_MAX = {1'b0, {(YR_W - 1) {1'b1}}};
  localparam logic signed [YR_W-1:0] YR_MIN = $signed({1'b1, {(YR_W - 1) {1'b0}}});
  localparam logic signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_MIN = $signed({1'b1, {(Z_W - 1) {1'b0}}});
  localparam logic signed [DIFF_W-1:0] DIFF_MAX = {1'b0, {(DIFF_W - 1) {1'b1}}};
  localparam logic signed [DIFF_W-1:0] DIFF_MIN = $signed({1'b1, {(DIFF_W - 1) {1'b0}}});

  // ---------------------------------------------------------------------------
  // Pass settings
  // ---------------------------------------------------------------------------
  stream_mode_e                      mode_r;
  logic         [        READ_W-1:0] read_end_r;
  logic         [     CAP_LEN_W-1:0] last_index_r;
  logic signed  [SHIFT_OFFSET_W-1:0] offset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r       <= MODE_GAIN;
      read_end_r   <= '0;
      last_index_r <= '0;
      offset_r     <= '0;
    end else if (i_start) begin
      mode_r       <= i_mode;
      read_end_r   <= READ_W'(i_cap_len) + READ_W'(LEAD_READS - 1);
      last_index_r <= i_cap_len - CAP_LEN_W'(1);
      offset_r     <= i_offset;
    end
  end

  // ---------------------------------------------------------------------------
  // Read issue
  // ---------------------------------------------------------------------------
  // Reads run ahead of the FIFO by credit, so ready low never stalls a
  // memory pipeline. Each of the first three reads only fills the window.
  logic                 issuing_r;
  logic [   READ_W-1:0] read_r;
  logic [  COUNT_W-1:0] outstanding_r;
  logic                 produce;
  logic                 credit;
  logic                 issue;
  logic                 issue_last;
  logic [  Y_IDX_W-1:0] y_index;
  logic [CAP_LEN_W-1:0] x_index;
  logic                 pop;

  always_comb begin
    produce    = read_r >= READ_W'(LEAD_READS);
    credit     = (mode_r != MODE_REPLAY) || (outstanding_r < COUNT_W'(REPLAY_DEPTH));
    issue      = issuing_r && (!produce || credit);
    issue_last = issue && (read_r == read_end_r);
    y_index    = Y_IDX_W'(read_r) + $unsigned(Y_IDX_W'(offset_r)) + Y_IDX_W'(LEAD_READS);
    x_index    = CAP_LEN_W'(read_r - READ_W'(LEAD_READS));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issuing_r     <= 1'b0;
      read_r        <= '0;
      outstanding_r <= '0;
    end else if (i_abort) begin
      issuing_r     <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (i_start) begin
        issuing_r <= 1'b1;
        read_r    <= '0;
      end else if (issue) begin
        read_r <= read_r + READ_W'(1);
        if (issue_last) begin
          issuing_r <= 1'b0;
        end
      end
      if (i_start) begin
        outstanding_r <= '0;
      end else begin
        outstanding_r <= outstanding_r + COUNT_W'(issue && produce && mode_r == MODE_REPLAY)
                         - COUNT_W'(pop);
      end
    end
  end

  assign o_y_rd    = issue;
  assign o_y_addr  = y_index[Y_IDX_W-1:1];
  assign o_xu_rd   = issue && produce;
  assign o_xu_addr = x_index[XU_ADDR_W-1:0];

  // ---------------------------------------------------------------------------
  // Read tags
  // ---------------------------------------------------------------------------
  logic [MEM_LATENCY-1:0] tag_valid_r;
  logic [MEM_LATENCY-1:0] tag_produce_r;
  logic [MEM_LATENCY-1:0] tag_half_r;
  logic [MEM_LATENCY-1:0] tag_first_r;
  logic [MEM_LATENCY-1:0] tag_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tag_valid_r   <= '0;
      tag_produce_r <= '0;
      tag_half_r    <= '0;
      tag_first_r   <= '0;
      tag_last_r    <= '0;
    end else begin
      tag_valid_r   <= {tag_valid_r[MEM_LATENCY-2:0], issue};
      tag_produce_r <= {tag_produce_r[MEM_LATENCY-2:0], issue && produce};
      tag_half_r    <= {tag_half_r[MEM_LATENCY-2:0], y_index[0]};
      tag_first_r   <= {tag_first_r[MEM_LATENCY-2:0], x_index == '0};
      tag_last_r    <= {tag_last_r[MEM_LATENCY-2:0], x_index == last_index_r};
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  // Stage k holds the sample k + 1 registers after the memory data: window,
  // Farrow products, pair sums, total, yr, products, sums, z shift, z,
  // difference, squares and error term.
  localparam int ST_YR = 4;
  localparam int ST_SUMS = 6;
  localparam int ST_Z = 8;
  localparam int ST_TERM = 11;
  localparam int STAGES = ST_TERM + 1;

  logic [STAGES-1:0] valid_r;
  logic [STAGES-1:0] first_r;
  logic [STAGES-1:0] last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      valid_r <= '0;
      first_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], tag_produce_r[MEM_LATENCY-1]};
      first_r <= {first_r[STAGES-2:0], tag_first_r[MEM_LATENCY-1]};
      last_r  <= {last_r[STAGES-2:0], tag_last_r[MEM_LATENCY-1]};
    end
  end

  // ---------------------------------------------------------------------------
  // Window and sample line
  // ---------------------------------------------------------------------------
  csample_t y_new;
  csample_t window_r[FARROW_TAPS];
  xu_word_t xu_r    [     ST_Z+1];

  assign y_new = tag_half_r[MEM_LATENCY-1] ? i_y_rdata[MEM_W-1:CSAMPLE_W]
                                           : i_y_rdata[CSAMPLE_W-1:0];

  always_ff @(posedge i_clk) begin
    if (tag_valid_r[MEM_LATENCY-1]) begin
      for (int tap = 0; tap < FARROW_TAPS - 1; tap++) begin
        window_r[tap] <= window_r[tap+1];
      end
      window_r[FARROW_TAPS-1] <= y_new;
    end
    xu_r[0] <= i_xu_rdata;
    for (int stage = 1; stage < ST_Z + 1; stage++) begin
      xu_r[stage] <= xu_r[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Farrow filter
  // ---------------------------------------------------------------------------
  logic signed [FARROW_PROD_W-1:0] farrow_i_r[FARROW_TAPS];
  logic signed [FARROW_PROD_W-1:0] farrow_q_r[FARROW_TAPS];
  logic signed [ FARROW_SUM_W-1:0] pair_i_r  [          2];
  logic signed [ FARROW_SUM_W-1:0] pair_q_r  [          2];
  logic signed [ FARROW_SUM_W-1:0] total_i_r;
  logic signed [ FARROW_SUM_W-1:0] total_q_r;
  logic signed [         YR_W-1:0] yr_i_r;
  logic signed [         YR_W-1:0] yr_q_r;

  function automatic logic signed [YR_W-1:0] round_yr(input logic signed [FARROW_SUM_W-1:0] total);
    logic signed [FARROW_SUM_W-1:0] rounded;
    rounded = (total + (FARROW_SUM_W'(1) <<< (H_FRAC - 1))) >>> H_FRAC;
    if (rounded > FARROW_SUM_W'(YR_MAX)) return YR_MAX;
    if (rounded < FARROW_SUM_W'(YR_MIN)) return YR_MIN;
    return YR_W'(rounded);
  endfunction

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < FARROW_TAPS; tap++) begin
      farrow_i_r[tap] <= FARROW_PROD_W'(i_coef[tap]) * FARROW_PROD_W'(window_r[tap].i);
      farrow_q_r[tap] <= FARROW_PROD_W'(i_coef[tap]) * FARROW_PROD_W'(window_r[tap].q);
    end
    for (int pair = 0; pair < 2; pair++) begin
      pair_i_r[pair] <= FARROW_SUM_W'(farrow_i_r[2*pair]) + FARROW_SUM_W'(farrow_i_r[2*pair+1]);
      pair_q_r[pair] <= FARROW_SUM_W'(farrow_q_r[2*pair]) + FARROW_SUM_W'(farrow_q_r[2*pair+1]);
    end
    total_i_r <= pair_i_r[0] + pair_i_r[1];
    total_q_r <= pair_q_r[0] + pair_q_r[1];
    yr_i_r    <= round_yr(total_i_r);
    yr_q_r    <= round_yr(total_q_r);
  end

  // ---------------------------------------------------------------------------
  // Shared products, yr conj(x) for the gain pass, yr / G otherwise
  // ---------------------------------------------------------------------------
  csample_t                    x_yr;
  logic signed [    INV_W-1:0] factor_i;
  logic signed [    INV_W-1:0] factor_q;
  logic signed [    MUL_W-1:0] mul_ii_r;
  logic signed [    MUL_W-1:0] mul_qq_r;
  logic signed [    MUL_W-1:0] mul_iq_r;
  logic signed [    MUL_W-1:0] mul_qi_r;
  logic        [  POWER_W-1:0] power_i_r;
  logic        [  POWER_W-1:0] power_q_r;
  logic signed [MUL_SUM_W-1:0] sum_i_r;
  logic signed [MUL_SUM_W-1:0] sum_q_r;
  logic        [    POWER_W:0] power_r;

  assign x_yr = xu_r[ST_YR].x;

  always_comb begin
    if (mode_r == MODE_GAIN) begin
      factor_i = INV_W'(x_yr.i);
      factor_q = INV_W'(x_yr.q);
    end else begin
      factor_i = i_inv_i;
      factor_q = i_inv_q;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_ii_r  <= MUL_W'(yr_i_r) * MUL_W'(factor_i);
    mul_qq_r  <= MUL_W'(yr_q_r) * MUL_W'(factor_q);
    mul_iq_r  <= MUL_W'(yr_i_r) * MUL_W'(factor_q);
    mul_qi_r  <= MUL_W'(yr_q_r) * MUL_W'(factor_i);
    power_i_r <= $unsigned(POWER_W'(x_yr.i) * POWER_W'(x_yr.i));
    power_q_r <= $unsigned(POWER_W'(x_yr.q) * POWER_W'(x_yr.q));
    if (mode_r == MODE_GAIN) begin
      sum_i_r <= MUL_SUM_W'(mul_ii_r) + MUL_SUM_W'(mul_qq_r);
      sum_q_r <= MUL_SUM_W'(mul_qi_r) - MUL_SUM_W'(mul_iq_r);
    end else begin
      sum_i_r <= MUL_SUM_W'(mul_ii_r) - MUL_SUM_W'(mul_qq_r);
      sum_q_r <= MUL_SUM_W'(mul_iq_r) + MUL_SUM_W'(mul_qi_r);
    end
    power_r <= (POWER_W + 1)'(power_i_r) + (POWER_W + 1)'(power_q_r);
  end

  // ---------------------------------------------------------------------------
  // Gain and power sums
  // ---------------------------------------------------------------------------
  logic signed [NUM_ACC_W-1:0] num_i_r;
  logic signed [NUM_ACC_W-1:0] num_q_r;
  logic        [     EP_W-1:0] den_r;
  logic                        sums_valid;

  assign sums_valid = valid_r[ST_SUMS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      num_i_r <= '0;
      num_q_r <= '0;
      den_r   <= '0;
    end else if (i_start) begin
      num_i_r <= '0;
      num_q_r <= '0;
      den_r   <= '0;
    end else if (sums_valid) begin
      if (mode_r == MODE_GAIN) begin
        num_i_r <= num_i_r + NUM_ACC_W'(sum_i_r);
        num_q_r <= num_q_r + NUM_ACC_W'(sum_q_r);
      end
      den_r <= den_r + EP_W'(power_r);
    end
  end

  // ---------------------------------------------------------------------------
  // z = yr / G
  // ---------------------------------------------------------------------------
  logic signed [MUL_SUM_W-1:0] shifted_i_r;
  logic signed [MUL_SUM_W-1:0] shifted_q_r;
  zsample_t                    z_r;
  logic        [ ZSHIFT_W-1:0] pre_shift;

  function automatic logic signed [Z_W-1:0] round_z(input logic signed [MUL_SUM_W-1:0] shifted);
    logic signed [MUL_SUM_W-1:0] rounded;
    rounded = (shifted + MUL_SUM_W'(1)) >>> 1;
    if (rounded > MUL_SUM_W'(Z_MAX)) return Z_MAX;
    if (rounded < MUL_SUM_W'(Z_MIN)) return Z_MIN;
    return Z_W'(rounded);
  endfunction

  assign pre_shift = i_z_shift - ZSHIFT_W'(1);

  always_ff @(posedge i_clk) begin
    shifted_i_r <= sum_i_r >>> pre_shift;
    shifted_q_r <= sum_q_r >>> pre_shift;
    z_r.i       <= round_z(shifted_i_r);
    z_r.q       <= round_z(shifted_q_r);
  end

  // ---------------------------------------------------------------------------
  // Error sum
  // ---------------------------------------------------------------------------
  xu_word_t                   xu_z;
  logic signed [  DIFF_W-1:0] diff_i_r;
  logic signed [  DIFF_W-1:0] diff_q_r;
  logic        [SQUARE_W-1:0] square_i_r;
  logic        [SQUARE_W-1:0] square_q_r;
  logic        [  SQUARE_W:0] term_r;
  logic        [    EP_W-1:0] err_r;

  function automatic logic signed [DIFF_W-1:0] difference(input logic signed [Z_W-1:0] z,
                                                          input logic signed [SAMPLE_W-1:0] x);
    logic signed [Z_W:0] full;
    full = (Z_W + 1)'(z) - (Z_W + 1)'(x);
    if (full > (Z_W + 1)'(DIFF_MAX)) return DIFF_MAX;
    if (full < (Z_W + 1)'(DIFF_MIN)) return DIFF_MIN;
    return DIFF_W'(full);
  endfunction

  assign xu_z = xu_r[ST_Z];

  always_ff @(posedge i_clk) begin
    diff_i_r   <= difference(z_r.i, xu_z.x.i);
    diff_q_r   <= difference(z_r.q, xu_z.x.q);
    square_i_r <= $unsigned(SQUARE_W'(diff_i_r) * SQUARE_W'(diff_i_r));
    square_q_r <= $unsigned(SQUARE_W'(diff_q_r) * SQUARE_W'(diff_q_r));
    term_r     <= (SQUARE_W + 1)'(square_i_r) + (SQUARE_W + 1)'(square_q_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_r <= '0;
    end else if (i_start) begin
      err_r <= '0;
    end else if (valid_r[ST_TERM] && mode_r != MODE_GAIN) begin
      err_r <= err_r + EP_W'(term_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Replay FIFO
  // ---------------------------------------------------------------------------
  replay_t push_data;
  logic    push;
  logic [COUNT_W-1:0] fifo_count;

  assign push      = valid_r[ST_Z] && mode_r == MODE_REPLAY;
  assign push_data = '{z: z_r, x: xu_z.x, u: xu_z.u, first: first_r[ST_Z], last: last_r[ST_Z]};
  assign pop       = o_replay_valid && i_replay_ready;

  tdv_align_fifo #(
      .WIDTH($bits(replay_t)),
      .DEPTH(REPLAY_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_start || i_abort),
      .i_push (push),
      .i_data (push_data),
      .o_valid(o_replay_valid),
      .i_ready(i_replay_ready),
      .o_data (o_replay),
      .o_count(fifo_count)
  );

  // ---------------------------------------------------------------------------
  // Pass end
  // ---------------------------------------------------------------------------
  logic sums_end;
  logic error_end;
  logic running_r;
  logic error_done_r;
  logic popped_r;
  logic done_r;

  assign sums_end  = valid_r[ST_SUMS] && last_r[ST_SUMS];
  assign error_end = valid_r[ST_TERM] && last_r[ST_TERM];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      running_r    <= 1'b0;
      error_done_r <= 1'b0;
      popped_r     <= 1'b0;
      done_r       <= 1'b0;
    end else if (i_start) begin
      running_r    <= 1'b1;
      error_done_r <= 1'b0;
      popped_r     <= 1'b0;
      done_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (error_end) begin
        error_done_r <= 1'b1;
      end
      if (pop && o_replay.last) begin
        popped_r <= 1'b1;
      end
      if (running_r) begin
        case (mode_r)
          MODE_GAIN: begin
            if (sums_end) begin
              running_r <= 1'b0;
              done_r    <= 1'b1;
            end
          end
          MODE_ALIGN: begin
            if (error_end) begin
              running_r <= 1'b0;
              done_r    <= 1'b1;
            end
          end
          default: begin
            if (error_done_r && popped_r) begin
              running_r <= 1'b0;
              done_r    <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign o_done  = done_r;
  assign o_num_i = num_i_r;
  assign o_num_q = num_q_r;
  assign o_den   = den_r;
  assign o_err   = err_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r && !issuing_r);
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mode_r == MODE_REPLAY |-> fifo_count <= outstanding_r);
  a_y_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> int'(y_index) < int'(last_index_r) + Y_EXTRA);
  a_replay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid && !i_replay_ready && !i_abort |=> o_replay_valid && $stable(
      o_replay
  ));
  a_z_shift_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_mode != MODE_GAIN |-> i_z_shift != '0);
`endif

endmodule
