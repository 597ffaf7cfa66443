// =============================================================================
// tdv_guard.sv : guard insertion, drain schedule and time base
// =============================================================================
module tdv_guard
  import tdv_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    output logic       [     TIME_W-1:0] o_timestamp,
    input  buf_state_e                   i_buf_state        [NUM_BUFFERS],
    input  sym_desc_t                    i_buf_desc         [NUM_BUFFERS],
    input  logic       [  BUF_IDX_W-1:0] i_drain_ptr,
    input  logic       [  BUF_IDX_W-1:0] i_reduce_ptr,
    output logic                         o_drain_start,
    output logic                         o_drain_done,
    output logic                         o_drain_rd_en,
    output logic       [WORD_ADDR_W-1:0] o_drain_rd_addr,
    input  logic       [     WORD_W-1:0] i_drain_rd_data,
    output logic       [     TIME_W-1:0] o_tr_deadline,
    output logic                         o_tr_deadline_valid,
    output csample_t                     o_sample,
    output logic                         o_valid,
    output logic                         o_marker,
    output logic                         o_evt_underflow,
    output logic                         o_evt_size_change,
    output logic                         o_evt_symbol_out
);

  localparam int SLOT_CYCLES = 8;
  localparam int PHASE_W = $clog2(SLOT_CYCLES);
  localparam int LANE_W = $clog2(SAMPLES_PER_WORD);
  localparam int SPAN_W = SAMPLE_IDX_W + 1;
  localparam int RESERVE_CYCLES_W = RESERVE_W + SPAN_W - 1;
  localparam logic [PHASE_W-1:0] PHASE_DECIDE = '0;
  localparam logic [PHASE_W-1:0] PHASE_LOAD = '1;
  localparam logic [LANE_W-1:0] LANE_LAST = '1;
  localparam logic [TIME_W-1:0] SLOT_TIME = SLOT_CYCLES;
  localparam logic [TIME_W-1:0] SLOT_ROUND = SLOT_TIME - 1'b1;
  localparam logic [TIME_W-1:0] SLOT_MASK = ~SLOT_ROUND;
  localparam logic [BUF_IDX_W-1:0] BUF_COUNT = BUF_IDX_W'(NUM_BUFFERS);
  localparam logic [BUF_IDX_W-1:0] BUF_LAST = BUF_IDX_W'(NUM_BUFFERS - 1);
  localparam logic [BUF_IDX_W-1:0] AHEAD_TWO = BUF_IDX_W'(2);

  // ---------------------------------------------------------------------------
  // Time base and slot phase
  // ---------------------------------------------------------------------------
  logic [ TIME_W-1:0] timestamp_r;
  logic [PHASE_W-1:0] phase;
  logic               slot_cycle;
  logic               load_cycle;
  logic [ TIME_W-1:0] next_slot_time;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timestamp_r <= '0;
    end else if (i_enable) begin
      timestamp_r <= timestamp_r + 1'b1;
    end
  end

  assign phase          = timestamp_r[PHASE_W-1:0];
  assign slot_cycle     = i_enable && (phase == PHASE_DECIDE);
  assign load_cycle     = i_enable && (phase == PHASE_LOAD);
  assign next_slot_time = timestamp_r + SLOT_TIME;
  assign o_timestamp    = timestamp_r;

  // ---------------------------------------------------------------------------
  // Per-buffer schedule terms
  // ---------------------------------------------------------------------------
  // N + G, the reserve product and the start time take one stage each. Size,
  // guard and reserve are written at the first beat and a buffer stays in FILL
  // for at least D_F cycles, so span_r and reserve_cycles_r have settled when
  // fill_done is written, and start_time_r is valid with timing_ok_r.
  logic [      SAMPLE_IDX_W:0] fft_len         [NUM_BUFFERS];
  logic [    SAMPLE_IDX_W-1:0] guard_len       [NUM_BUFFERS];
  logic [          SPAN_W-1:0] span            [NUM_BUFFERS];
  logic [          SPAN_W-1:0] span_r          [NUM_BUFFERS];
  logic [RESERVE_CYCLES_W-1:0] reserve_cycles_r[NUM_BUFFERS];
  logic [          TIME_W-1:0] period          [NUM_BUFFERS];
  logic [          TIME_W-1:0] start_time_r    [NUM_BUFFERS];
  logic [     NUM_BUFFERS-1:0] timing_ok_r;

  for (genvar buf_idx = 0; buf_idx < NUM_BUFFERS; buf_idx++) begin : g_buffer
    logic [RESERVE_CYCLES_W:0] reserve_product;
    logic                      filled;

    assign fft_len[buf_idx] = fft_points(i_buf_desc[buf_idx].size);
    assign guard_len[buf_idx] = guard_points(i_buf_desc[buf_idx].size, i_buf_desc[buf_idx].guard);
    assign span[buf_idx] = fft_len[buf_idx] + SPAN_W'(guard_len[buf_idx]);
    assign period[buf_idx] = TIME_W'(span_r[buf_idx]) << PHASE_W;
    assign reserve_product = (RESERVE_CYCLES_W + 1)'(i_buf_desc[buf_idx].reserve) *
        (RESERVE_CYCLES_W + 1)'(span_r[buf_idx]);
    assign filled = (i_buf_state[buf_idx] != BUF_FREE) && (i_buf_state[buf_idx] != BUF_FILL);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        span_r[buf_idx]           <= '0;
        reserve_cycles_r[buf_idx] <= '0;
        start_time_r[buf_idx]     <= '0;
        timing_ok_r[buf_idx]      <= 1'b0;
      end else begin
        span_r[buf_idx] <= span[buf_idx];
        reserve_cycles_r[buf_idx] <= RESERVE_CYCLES_W'(reserve_product >> 1);
        start_time_r[buf_idx]     <= (i_buf_desc[buf_idx].fill_done +
                                      TIME_W'(reserve_cycles_r[buf_idx]) + SLOT_ROUND) & SLOT_MASK;
        timing_ok_r[buf_idx] <= filled;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer at the drain pointer
  // ---------------------------------------------------------------------------
  buf_state_e drain_state;
  logic [SIZE_CODE_W-1:0] drain_size;
  logic [SAMPLE_IDX_W:0] drain_fft_len;
  logic [SAMPLE_IDX_W-1:0] drain_guard_len;
  logic [TIME_W-1:0] start_slack;
  logic start_due;
  logic fetch_idle;
  logic drain_ready;

  assign drain_state     = i_buf_state[i_drain_ptr];
  assign drain_size      = i_buf_desc[i_drain_ptr].size;
  assign drain_fft_len   = fft_len[i_drain_ptr];
  assign drain_guard_len = guard_len[i_drain_ptr];
  assign start_slack     = next_slot_time - start_time_r[i_drain_ptr];
  assign start_due       = !start_slack[TIME_W-1];
  assign drain_ready     = (drain_state == BUF_WAIT_OUT) && timing_ok_r[i_drain_ptr] && fetch_idle;

  // ---------------------------------------------------------------------------
  // Slot schedule
  // ---------------------------------------------------------------------------
  // These registers describe the slot chosen at the last decision, which is
  // the slot on the output from the next PHASE_DECIDE cycle. A symbol is taken
  // one slot ahead of its first sample to leave time for the first reads.
  logic                    sym_on_r;
  logic                    sym_on_nxt;
  logic                    prefix_r;
  logic                    prefix_nxt;
  logic                    first_r;
  logic                    first_nxt;
  logic                    underflow_r;
  logic                    underflow_nxt;
  logic                    size_change_r;
  logic                    size_change_nxt;
  logic [SAMPLE_IDX_W-1:0] sample_idx_r;
  logic [SAMPLE_IDX_W-1:0] sample_idx_nxt;
  logic [SAMPLE_IDX_W-1:0] last_idx_r;
  logic [SAMPLE_IDX_W-1:0] last_idx_nxt;
  logic [      TIME_W-1:0] end_time_r;
  logic [      TIME_W-1:0] end_time_nxt;
  logic                    seen_r;
  logic                    seen_nxt;
  logic [ SIZE_CODE_W-1:0] last_size_r;
  logic [ SIZE_CODE_W-1:0] last_size_nxt;
  logic                    at_last_idx;
  logic                    sym_end;
  logic                    sym_continue;
  logic                    take;

  assign at_last_idx  = sample_idx_r == last_idx_r;
  assign sym_end      = sym_on_r && !prefix_r && at_last_idx;
  assign sym_continue = sym_on_r && !sym_end;
  assign take         = slot_cycle && !sym_continue && drain_ready && (sym_on_r || start_due);

  always_comb begin
    sym_on_nxt      = sym_on_r;
    prefix_nxt      = prefix_r;
    first_nxt       = first_r;
    underflow_nxt   = underflow_r;
    size_change_nxt = size_change_r;
    sample_idx_nxt  = sample_idx_r;
    last_idx_nxt    = last_idx_r;
    end_time_nxt    = end_time_r;
    seen_nxt        = seen_r;
    last_size_nxt   = last_size_r;

    if (slot_cycle) begin
      first_nxt       = 1'b0;
      underflow_nxt   = 1'b0;
      size_change_nxt = 1'b0;

      if (sym_continue) begin
        if (prefix_r && at_last_idx) begin
          prefix_nxt     = 1'b0;
          sample_idx_nxt = '0;
        end else begin
          sample_idx_nxt = sample_idx_r + 1'b1;
        end
      end else if (take) begin
        sym_on_nxt      = 1'b1;
        prefix_nxt      = 1'b1;
        first_nxt       = 1'b1;
        sample_idx_nxt  = SAMPLE_IDX_W'(drain_fft_len - (SAMPLE_IDX_W + 1)'(drain_guard_len));
        last_idx_nxt    = SAMPLE_IDX_W'(drain_fft_len - 1'b1);
        end_time_nxt    = next_slot_time + period[i_drain_ptr];
        size_change_nxt = seen_r && (drain_size != last_size_r);
        seen_nxt        = 1'b1;
        last_size_nxt   = drain_size;
      end else begin
        sym_on_nxt    = 1'b0;
        underflow_nxt = sym_on_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sym_on_r      <= 1'b0;
      prefix_r      <= 1'b0;
      first_r       <= 1'b0;
      underflow_r   <= 1'b0;
      size_change_r <= 1'b0;
      sample_idx_r  <= '0;
      last_idx_r    <= '0;
      end_time_r    <= '0;
      seen_r        <= 1'b0;
      last_size_r   <= '0;
    end else begin
      sym_on_r      <= sym_on_nxt;
      prefix_r      <= prefix_nxt;
      first_r       <= first_nxt;
      underflow_r   <= underflow_nxt;
      size_change_r <= size_change_nxt;
      sample_idx_r  <= sample_idx_nxt;
      last_idx_r    <= last_idx_nxt;
      end_time_r    <= end_time_nxt;
      seen_r        <= seen_nxt;
      last_size_r   <= last_size_nxt;
    end
  end

  assign o_drain_start = take;

  // ---------------------------------------------------------------------------
  // Word prefetch
  // ---------------------------------------------------------------------------
  logic                  pop;
  logic     [LANE_W-1:0] lane;
  logic                  head_valid;
  csample_t              head_sample;

  assign lane = sample_idx_r[LANE_W-1:0];
  assign pop  = load_cycle && sym_on_r && (lane == LANE_LAST);

  // The first word is read in the cycle after the take and must be queued by
  // the load cycle of the next slot.
  if (STORE_RD_LATENCY > SLOT_CYCLES - 3) begin : g_latency_check
    $error("tdv_guard: the first word of a symbol would miss its first slot");
  end

  tdv_guard_fetch u_fetch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (take),
      .i_fft_len    (drain_fft_len),
      .i_guard_len  (drain_guard_len),
      .o_idle       (fetch_idle),
      .o_drain_done (o_drain_done),
      .o_rd_en      (o_drain_rd_en),
      .o_rd_addr    (o_drain_rd_addr),
      .i_rd_data    (i_drain_rd_data),
      .i_pop        (pop),
      .i_lane       (lane),
      .o_head_valid (head_valid),
      .o_head_sample(head_sample)
  );

  // ---------------------------------------------------------------------------
  // Slot output
  // ---------------------------------------------------------------------------
  csample_t sample_r;
  logic     marker_r;
  logic     underflow_evt_r;
  logic     size_change_evt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r          <= '0;
      marker_r          <= 1'b0;
      underflow_evt_r   <= 1'b0;
      size_change_evt_r <= 1'b0;
    end else if (load_cycle) begin
      sample_r          <= sym_on_r ? head_sample : '0;
      marker_r          <= sym_on_r && first_r;
      underflow_evt_r   <= underflow_r;
      size_change_evt_r <= size_change_r;
    end
  end

  assign o_valid           = slot_cycle;
  assign o_sample          = sample_r;
  assign o_marker          = slot_cycle && marker_r;
  assign o_evt_symbol_out  = slot_cycle && marker_r;
  assign o_evt_size_change = slot_cycle && size_change_evt_r;
  assign o_evt_underflow   = slot_cycle && underflow_evt_r;

  // ---------------------------------------------------------------------------
  // TR deadline
  // ---------------------------------------------------------------------------
  logic       [BUF_IDX_W-1:0] ahead;
  logic       [BUF_IDX_W-1:0] second_ptr;
  buf_state_e                 reduce_state;
  logic       [   TIME_W-1:0] earliest_start;
  logic       [   TIME_W-1:0] overdue_slack;
  logic                       overdue;
  logic       [   TIME_W-1:0] deadline_base;
  logic       [   TIME_W-1:0] first_period;
  logic       [   TIME_W-1:0] second_period;
  logic       [   TIME_W-1:0] deadline_r;
  logic                       deadline_valid_r;
  logic       [BUF_IDX_W-1:0] deadline_ptr_r;
  logic                       deadline_valid_nxt;

  always_comb begin
    if (i_reduce_ptr >= i_drain_ptr) begin
      ahead = i_reduce_ptr - i_drain_ptr;
    end else begin
      ahead = i_reduce_ptr + BUF_COUNT - i_drain_ptr;
    end

    if (i_drain_ptr == BUF_LAST) begin
      second_ptr = '0;
    end else begin
      second_ptr = i_drain_ptr + 1'b1;
    end
  end

  assign reduce_state = i_buf_state[i_reduce_ptr];

  // A ready symbol whose start time has already passed will start in the slot
  // after the next decision, so that slot stands in as its start.
  assign earliest_start = (timestamp_r + SLOT_ROUND + SLOT_TIME) & SLOT_MASK;
  assign overdue_slack = start_time_r[i_drain_ptr] - earliest_start;
  assign overdue = (drain_state == BUF_WAIT_OUT) && overdue_slack[TIME_W-1];
  assign deadline_base = sym_on_r ? end_time_r : (overdue ? earliest_start : start_time_r[i_drain_ptr]);
  assign first_period = ((ahead != '0) && (drain_state == BUF_WAIT_OUT)) ? period[i_drain_ptr] : '0;
  assign second_period = ((ahead == AHEAD_TWO) && (i_buf_state[second_ptr] == BUF_WAIT_OUT)) ?
      period[second_ptr] : '0;
  assign deadline_valid_nxt = ((reduce_state == BUF_WAIT_TR) || (reduce_state == BUF_TR)) &&
      timing_ok_r[i_reduce_ptr] && (sym_on_r || timing_ok_r[i_drain_ptr]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deadline_r       <= '0;
      deadline_valid_r <= 1'b0;
      deadline_ptr_r   <= '0;
    end else begin
      deadline_r       <= deadline_base + first_period + second_period;
      deadline_valid_r <= deadline_valid_nxt;
      deadline_ptr_r   <= i_reduce_ptr;
    end
  end

  assign o_tr_deadline       = deadline_r;
  // Drop valid in the cycle the reduce pointer moves, so the next symbol never
  // sees the deadline of the one before it.
  assign o_tr_deadline_valid = deadline_valid_r && (deadline_ptr_r == i_reduce_ptr);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  int enabled_since_slot_r;
  bit slot_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_since_slot_r <= 0;
      slot_seen_r          <= 1'b0;
    end else if (o_valid) begin
      enabled_since_slot_r <= 0;
      slot_seen_r          <= 1'b1;
    end else if (i_enable) begin
      enabled_since_slot_r <= enabled_since_slot_r + 1;
    end
  end

  a_slot_every_eight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && slot_seen_r |-> enabled_since_slot_r == SLOT_CYCLES - 1);
  a_slot_not_missed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && (enabled_since_slot_r == SLOT_CYCLES - 1) |-> o_valid);
  a_time_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 (o_timestamp == $past(
      o_timestamp
  ) + TIME_W'($past(
      i_enable
  ))));
  a_slot_cadence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid == (i_enable && (o_timestamp[PHASE_W-1:0] == '0)));
  a_marker_on_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_marker |-> o_valid);
  a_symbol_out_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_symbol_out == o_marker);
  a_size_change_marker :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_size_change |-> o_marker);
  a_underflow_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_evt_underflow |-> o_valid && !o_marker && (o_sample == '0));
  a_start_wait_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_start |-> drain_state == BUF_WAIT_OUT);
  a_start_on_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_start |-> slot_cycle);
  a_start_code_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_start |-> code_valid(
      drain_size, i_buf_desc[i_drain_ptr].guard
  ));
  a_read_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_rd_en |-> drain_state == BUF_DRAIN);
  a_done_in_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drain_done |-> drain_state == BUF_DRAIN);
  a_wait_out_timed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drain_state == BUF_WAIT_OUT |-> timing_ok_r[i_drain_ptr]);
  a_chain_on_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      slot_cycle && sym_end |-> end_time_r == next_slot_time);
  a_chain_fetch_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slot_cycle && sym_end |-> fetch_idle);
  a_word_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_cycle && sym_on_r |-> head_valid);
  a_prefix_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_r |-> prefix_r && sym_on_r);

  // The start time taken in the first cycle after FILL uses settled terms
  for (genvar buf_idx = 0; buf_idx < NUM_BUFFERS; buf_idx++) begin : g_schedule_check
    logic [RESERVE_CYCLES_W:0] product_expected;

    assign product_expected = (RESERVE_CYCLES_W + 1)'(i_buf_desc[buf_idx].reserve) *
        (RESERVE_CYCLES_W + 1)'(span[buf_idx]);

    a_reserve_settled :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        g_buffer[buf_idx].filled && !timing_ok_r[buf_idx] |->
        span_r[buf_idx] == span[buf_idx] &&
        reserve_cycles_r[buf_idx] == RESERVE_CYCLES_W'(product_expected >> 1));
  end
`endif

endmodule
