// =============================================================================
// tdv_regress.sv : regression accumulator for the adaptation problems
// =============================================================================
module tdv_regress
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic                            i_abort,
    input  problem_e                        i_problem,
    input  dpd_bank_t                       i_work,
    input  logic        [    CAP_LEN_W-1:0] i_cap_len,
    input  logic        [ KNOT_COUNT_W-1:0] i_knot_min_count,
    input  logic        [UNKNOWN_CNT_W-1:0] i_knot_min_occupied,
    output logic                            o_busy,
    output logic                            o_done,
    output logic                            o_knot_reject,
    output logic        [UNKNOWN_CNT_W-1:0] o_size,
    output logic        [    NUM_KNOTS-1:0] o_trained,
    output logic signed [    BFP_EXP_W-1:0] o_col_exp          [MAX_UNKNOWNS],
    output logic signed [    BFP_EXP_W-1:0] o_rhs_exp,
    output logic                            o_replay_start,
    input  logic                            i_replay_valid,
    output logic                            o_replay_ready,
    // x is not used by the regression, and first only by assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input  replay_t                         i_replay,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            o_load_en,
    output logic                            o_load_rhs,
    output logic        [UNKNOWN_IDX_W-1:0] o_load_row,
    output logic        [UNKNOWN_IDX_W-1:0] o_load_col,
    output cgram_t                          o_load_data
);

  // ---------------------------------------------------------------------------
  // Latencies and states
  // ---------------------------------------------------------------------------
  localparam int INVERSE_LAT = 49;
  localparam int COLUMNS_LAT = 14;
  localparam int ACCUM_LAT = 3;
  localparam int DRAIN_CYCLES = 1 + INVERSE_LAT + COLUMNS_LAT + ACCUM_LAT + 1;
  localparam int DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int STATE_W = 3;
  localparam int CAP_MIN = 64;

  typedef enum logic [STATE_W-1:0] {
    ST_IDLE     = 3'd0,
    ST_REQUEST  = 3'd1,
    ST_RUN      = 3'd2,
    ST_DRAIN    = 3'd3,
    ST_CLASSIFY = 3'd4,
    ST_SETUP    = 3'd5,
    ST_UNLOAD   = 3'd6,
    ST_FINISH   = 3'd7
  } state_e;

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------
  state_e                       state_r;
  state_e                       state_nxt;
  problem_e                     problem_r;
  logic     [    CAP_LEN_W-1:0] cap_len_r;
  logic     [    CAP_LEN_W-1:0] index_r;
  logic     [      DRAIN_W-1:0] drain_r;
  logic                         scan_r;
  logic                         last_pass_r;
  logic     [    ACC_IDX_W-1:0] slot_r;
  logic     [UNKNOWN_CNT_W-1:0] size_r;
  logic                         reject_r;
  logic                         accept;
  logic                         scan_done;
  logic                         sched_finished;
  logic     [UNKNOWN_CNT_W-1:0] trained_count;
  logic     [UNKNOWN_CNT_W-1:0] size_nxt;
  logic                         start_ok;
  logic                         abort_now;
  logic                         stream_r;
  logic     [      DRAIN_W-1:0] flush_r;
  logic                         request_ok;

  assign accept    = i_replay_valid && o_replay_ready;
  assign start_ok  = i_start && !i_abort;
  assign abort_now = i_abort && state_r != ST_IDLE;

  // A new pass is requested only once the stream of an aborted pass has
  // drained and its samples have left the pipeline.
  assign request_ok = !stream_r && flush_r == '0;

  always_comb begin
    case (problem_r)
      PROB_KNOTS: size_nxt = trained_count;
      PROB_HOUT:  size_nxt = UNKNOWN_CNT_W'(FIR_TAPS);
      default:    size_nxt = UNKNOWN_CNT_W'(HIN_UNKNOWNS);
    endcase
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (start_ok) begin
          state_nxt = ST_REQUEST;
        end
      end
      ST_REQUEST: begin
        if (request_ok) begin
          state_nxt = ST_RUN;
        end
      end
      ST_RUN: begin
        if (accept && index_r == cap_len_r - CAP_LEN_W'(1)) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drain_r == '0) begin
          state_nxt = scan_r ? ST_CLASSIFY : ST_UNLOAD;
        end
      end
      ST_CLASSIFY: begin
        if (scan_done) begin
          state_nxt = (trained_count < i_knot_min_occupied) ? ST_FINISH : ST_SETUP;
        end
      end
      ST_SETUP: begin
        if (slot_r == ACC_IDX_W'(NUM_ACC - 1)) begin
          state_nxt = ST_REQUEST;
        end
      end
      ST_UNLOAD: begin
        if (slot_r == ACC_IDX_W'(NUM_ACC - 1)) begin
          state_nxt = last_pass_r ? ST_FINISH : ST_SETUP;
        end
      end
      ST_FINISH: state_nxt = ST_IDLE;
      default:   state_nxt = ST_IDLE;
    endcase
    if (abort_now) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      problem_r   <= PROB_KNOTS;
      cap_len_r   <= '0;
      index_r     <= '0;
      drain_r     <= '0;
      scan_r      <= 1'b0;
      last_pass_r <= 1'b0;
      slot_r      <= '0;
      size_r      <= '0;
      reject_r    <= 1'b0;
    end else begin
      state_r <= state_nxt;
      case (state_r)
        ST_IDLE: begin
          if (start_ok) begin
            problem_r <= i_problem;
            cap_len_r <= i_cap_len;
            scan_r    <= 1'b1;
            reject_r  <= 1'b0;
            size_r    <= '0;
          end
        end
        ST_REQUEST: index_r <= '0;
        ST_RUN: begin
          if (accept) begin
            index_r <= index_r + CAP_LEN_W'(1);
          end
          drain_r <= DRAIN_W'(DRAIN_CYCLES);
        end
        ST_DRAIN: drain_r <= drain_r - DRAIN_W'(1);
        ST_CLASSIFY: begin
          slot_r <= '0;
          if (scan_done) begin
            scan_r   <= 1'b0;
            size_r   <= size_nxt;
            reject_r <= trained_count < i_knot_min_occupied;
          end
        end
        ST_SETUP: begin
          slot_r <= slot_r + ACC_IDX_W'(1);
          if (slot_r == ACC_IDX_W'(NUM_ACC - 1)) begin
            last_pass_r <= sched_finished;
          end
        end
        ST_UNLOAD: slot_r <= slot_r + ACC_IDX_W'(1);
        default: ;
      endcase
      if (abort_now) begin
        scan_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stream in flight and flush after an abort
  // ---------------------------------------------------------------------------
  // The replay source takes the same abort pulse and sends nothing more, so
  // an abort also ends the stream. The samples already taken are kept out of
  // the scan and the accumulators until they have left the pipeline.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_r <= 1'b0;
      flush_r  <= '0;
    end else begin
      if (abort_now) begin
        stream_r <= 1'b0;
      end else if (o_replay_start) begin
        stream_r <= 1'b1;
      end else if (accept && i_replay.last) begin
        stream_r <= 1'b0;
      end
      if (abort_now) begin
        flush_r <= DRAIN_W'(DRAIN_CYCLES);
      end else if (flush_r != '0) begin
        flush_r <= flush_r - DRAIN_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replay intake
  // ---------------------------------------------------------------------------
  logic     in_valid_r;
  logic     in_sum_r;
  zsample_t in_z_r;
  csample_t in_u_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_sum_r   <= 1'b0;
    end else begin
      in_valid_r <= accept && state_r == ST_RUN && !abort_now;
      in_sum_r   <= index_r >= CAP_LEN_W'(HISTORY);
    end
  end

  always_ff @(posedge i_clk) begin
    in_z_r <= i_replay.z;
    in_u_r <= i_replay.u;
  end

  // ---------------------------------------------------------------------------
  // Working bank
  // ---------------------------------------------------------------------------
  // The bank is held stable while busy. A registered copy keeps the port
  // delay off the filter taps and the knot fetch.
  dpd_bank_t work_r;

  always_ff @(posedge i_clk) begin
    work_r <= i_work;
  end

  // ---------------------------------------------------------------------------
  // Post-inverse, columns, scan and accumulators
  // ---------------------------------------------------------------------------
  logic     inv_valid;
  inverse_t inv_sample;

  tdv_regress_inverse u_inverse (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (in_valid_r),
      .i_sum   (in_sum_r),
      .i_z     (in_z_r),
      .i_u     (in_u_r),
      .i_h_in  (work_r.h_in),
      .i_knots (work_r.knot),
      .i_scale (work_r.knot_scale),
      .o_valid (inv_valid),
      .o_sample(inv_sample)
  );

  slot_t    [  NUM_ACC-1:0] slots;
  operand_t                 carry;
  logic     [HIN_IDX_W-1:0] lane_unknown [NUM_LANES];
  logic                     col_valid;
  logic                     col_sum;
  cmant_t                   left         [  NUM_ACC];
  cmant_t                   right        [  NUM_ACC];
  logic                     weight_valid;
  logic     [    SEG_W-1:0] weight_seg;
  clane_t                   weight_lo;
  clane_t                   weight_hi;
  logic                     e_valid;
  logic                     e_sum;
  craw_t                    e_value;

  tdv_regress_columns u_columns (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (inv_valid),
      .i_sample      (inv_sample),
      .i_h_out       (work_r.h_out),
      .i_problem     (problem_r),
      .i_lane_unknown(lane_unknown),
      .i_slots       (slots),
      .i_carry       (carry),
      .o_valid       (col_valid),
      .o_sum         (col_sum),
      .o_left        (left),
      .o_right       (right),
      .o_weight_valid(weight_valid),
      .o_weight_seg  (weight_seg),
      .o_weight_lo   (weight_lo),
      .o_weight_hi   (weight_hi),
      .o_e_valid     (e_valid),
      .o_e_sum       (e_sum),
      .o_e           (e_value)
  );

  logic [  SEG_W-1:0] knot_of      [MAX_UNKNOWNS];
  logic [SHIFT_W-1:0] knot_shift   [   NUM_KNOTS];
  logic [SHIFT_W-1:0] tap_shift;
  logic [SHIFT_W-1:0] lane_shift;
  logic [SHIFT_W-1:0] target_shift;
  logic               scan_clear;

  assign scan_clear = (state_r == ST_IDLE) && start_ok;

  tdv_regress_scan u_scan (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (scan_clear),
      .i_abort         (abort_now),
      .i_enable        (scan_r && flush_r == '0),
      .i_seg_valid     (inv_valid),
      .i_seg_sum       (inv_sample.sum),
      .i_seg           (inv_sample.seg),
      .i_w             (inv_sample.w),
      .i_z             (inv_sample.z),
      .i_gain          (inv_sample.gain),
      .i_slope         (inv_sample.slope),
      .i_weight_valid  (weight_valid),
      .i_weight_seg    (weight_seg),
      .i_weight_lo     (weight_lo),
      .i_weight_hi     (weight_hi),
      .i_e_valid       (e_valid),
      .i_e_sum         (e_sum),
      .i_e             (e_value),
      .i_h_out         (work_r.h_out),
      .i_knot_min_count(i_knot_min_count),
      .i_start         (state_r == ST_DRAIN && scan_r && drain_r == '0),
      .o_done          (scan_done),
      .o_trained       (o_trained),
      .o_trained_count (trained_count),
      .o_knot_of       (knot_of),
      .o_knot_shift    (knot_shift),
      .o_tap_shift     (tap_shift),
      .o_lane_shift    (lane_shift),
      .o_target_shift  (target_shift)
  );

  tdv_regress_sched u_sched (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_init        (scan_clear),
      .i_fill        (state_r == ST_SETUP),
      .i_slot        (slot_r),
      .i_advance     (state_r == ST_UNLOAD && slot_r == ACC_IDX_W'(NUM_ACC - 1) && !last_pass_r),
      .i_problem     (problem_r),
      .i_size        (size_r),
      .i_knot_of     (knot_of),
      .i_knot_shift  (knot_shift),
      .i_tap_shift   (tap_shift),
      .i_lane_shift  (lane_shift),
      .i_target_shift(target_shift),
      .o_slots       (slots),
      .o_carry       (carry),
      .o_lane_unknown(lane_unknown),
      .o_finished    (sched_finished)
  );

  logic                     accum_busy;
  logic signed [GRAM_W-1:0] entry_i    [NUM_ACC];
  logic signed [GRAM_W-1:0] entry_q    [NUM_ACC];

  tdv_regress_accum u_accum (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(state_r == ST_REQUEST && request_ok),
      .i_valid(col_valid && flush_r == '0),
      .i_sum(col_sum && !scan_r),
      .i_left(left),
      .i_right(right),
      .o_busy(accum_busy),
      .o_entry_i(entry_i),
      .o_entry_q(entry_q)
  );

  // ---------------------------------------------------------------------------
  // Solver load port
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_load_en <= 1'b0;
    end else begin
      o_load_en <= state_r == ST_UNLOAD && slots[slot_r].valid && !i_abort;
    end
  end

  logic signed [GRAM_W-1:0] load_i_r;
  logic signed [GRAM_W-1:0] load_q_r;

  always_ff @(posedge i_clk) begin
    o_load_rhs <= slots[slot_r].rhs;
    o_load_row <= slots[slot_r].row;
    o_load_col <= slots[slot_r].col;
    load_i_r   <= entry_i[slot_r];
    load_q_r   <= (problem_r == PROB_HIN) ? GRAM_W'(0) : entry_q[slot_r];
  end

  assign o_load_data = {load_q_r, load_i_r};

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= state_r == ST_FINISH && !i_abort;
    end
  end

  for (genvar j = 0; j < MAX_UNKNOWNS; j++) begin : g_exp
    logic [SHIFT_W-1:0] shift;

    always_comb begin
      case (problem_r)
        PROB_KNOTS: shift = knot_shift[knot_of[j]];
        PROB_HOUT:  shift = tap_shift;
        default:    shift = lane_shift;
      endcase
    end

    assign o_col_exp[j] = $signed(BFP_EXP_W'(shift)) - BFP_EXP_W'(RAW_FRAC);
  end

  assign o_rhs_exp      = $signed(BFP_EXP_W'(target_shift)) - BFP_EXP_W'(RAW_FRAC);
  assign o_done         = done_r;
  assign o_knot_reject  = reject_r;
  assign o_size         = size_r;
  assign o_busy         = state_r != ST_IDLE || done_r;
  assign o_replay_start = state_r == ST_REQUEST && request_ok && !i_abort;
  // Ready is gated by reset, so no triple is taken while the state is unknown
  assign o_replay_ready = i_rst_n && (state_r == ST_RUN || stream_r);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && !i_abort |-> state_r == ST_IDLE);

  a_first_marks_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && state_r == ST_RUN |-> i_replay.first == (index_r == '0));

  a_last_marks_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && state_r == ST_RUN |-> i_replay.last == (index_r == cap_len_r - CAP_LEN_W'(1)));

  // Within one cycle of an abort the unit is idle and issues nothing
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_abort |=> state_r == ST_IDLE && !o_busy && !o_done && !o_load_en);

  a_request_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_start |-> !stream_r && flush_r == '0);

  a_flush_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_r != '0 |-> state_r == ST_IDLE || state_r == ST_REQUEST);

  a_cap_len_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> i_cap_len >= CAP_LEN_W'(CAP_MIN)
      && i_cap_len <= CAP_LEN_W'(CAP_MAX));

  a_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_UNLOAD |-> !accum_busy && !col_valid && !inv_valid);

  a_reject_loads_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_en |-> !reject_r);

  a_load_upper :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_load_en && !o_load_rhs |-> o_load_row <= o_load_col
      && UNKNOWN_CNT_W'(o_load_col) < size_r);

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

  a_start_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_replay_start |=> !o_replay_start);

  a_work_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != ST_IDLE && $past(
      state_r != ST_IDLE
  ) |-> $stable(
      i_work
  ));
`endif

endmodule
