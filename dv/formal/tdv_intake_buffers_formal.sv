// =============================================================================
// tdv_intake_buffers_formal.sv : buffer rotation proof harness
// =============================================================================
module tdv_intake_buffers_formal
  import tdv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Front end
    input logic                         i_start,
    input sym_desc_t                    i_start_desc,
    input logic                         i_close,
    input logic                         i_close_early,
    input logic                         i_close_late,
    input logic                         i_zero_fill,
    input logic                         i_zero_end,
    input logic                         i_leave,
    input logic      [            31:0] i_peak_power,
    input logic      [SAMPLE_IDX_W-1:0] i_peak_index,
    input logic      [      TIME_W-1:0] i_timestamp,

    // Reduce and drain sides
    input logic i_tr_present,
    input logic i_tr_take,
    input logic i_tr_done,
    input logic i_drain_start,
    input logic i_drain_done
);

  localparam int SEQ_W = 3;
  localparam int COUNT_W = BUF_IDX_W + 1;

  localparam logic [BUF_IDX_W-1:0] LAST_BUF = BUF_IDX_W'(NUM_BUFFERS - 1);

  function automatic logic [BUF_IDX_W-1:0] next_buf(input logic [BUF_IDX_W-1:0] ptr);
    return (ptr == LAST_BUF) ? '0 : ptr + 1'b1;
  endfunction

  // Rank of the buffer a count of older buffers leads to
  function automatic logic [BUF_IDX_W-1:0] wrap(input logic [COUNT_W-1:0] count);
    return (count >= COUNT_W'(NUM_BUFFERS)) ? '0 : BUF_IDX_W'(count);
  endfunction

  function automatic logic at_most_one(input logic [NUM_BUFFERS-1:0] flags);
    return (flags & (flags - 1'b1)) == '0;
  endfunction

  typedef enum logic [1:0] {
    FRONT_IDLE = 2'd0,
    FRONT_DATA = 2'd1,
    FRONT_ZERO = 2'd2
  } front_state_e;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic       [  BUF_IDX_W-1:0] in_ptr_r;
  logic       [NUM_BUFFERS-1:0] free_nxt;
  buf_state_e                   buf_state          [NUM_BUFFERS];
  sym_desc_t                    buf_desc           [NUM_BUFFERS];
  logic       [  BUF_IDX_W-1:0] fill_ptr;
  logic       [  BUF_IDX_W-1:0] reduce_ptr;
  logic       [  BUF_IDX_W-1:0] drain_ptr;
  logic       [  NUM_SLOTS-1:0] slot_busy;
  logic                         evt_early_last;
  logic                         evt_late_last;
  logic                         evt_symbol_in;
  logic                         evt_kernel_invalid;
  logic       [NUM_BUFFERS-1:0] fill_role_nxt;
  logic       [NUM_BUFFERS-1:0] tr_role_nxt;
  logic       [NUM_BUFFERS-1:0] drain_role_nxt;

  tdv_intake_buffers u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (i_start),
      .i_start_buf         (in_ptr_r),
      .i_start_desc        (i_start_desc),
      .i_close             (i_close),
      .i_close_buf         (in_ptr_r),
      .i_close_early       (i_close_early),
      .i_close_late        (i_close_late),
      .i_leave             (i_leave),
      .i_peak_power        (i_peak_power),
      .i_peak_index        (i_peak_index),
      .i_timestamp         (i_timestamp),
      .o_free_nxt          (free_nxt),
      .i_tr_present        (i_tr_present),
      .i_tr_take           (i_tr_take),
      .i_tr_done           (i_tr_done),
      .i_drain_start       (i_drain_start),
      .i_drain_done        (i_drain_done),
      .o_buf_state         (buf_state),
      .o_buf_desc          (buf_desc),
      .o_fill_ptr          (fill_ptr),
      .o_reduce_ptr        (reduce_ptr),
      .o_drain_ptr         (drain_ptr),
      .o_slot_busy         (slot_busy),
      .o_fill_role_nxt     (fill_role_nxt),
      .o_tr_role_nxt       (tr_role_nxt),
      .o_drain_role_nxt    (drain_role_nxt),
      .o_evt_early_last    (evt_early_last),
      .o_evt_late_last     (evt_late_last),
      .o_evt_symbol_in     (evt_symbol_in),
      .o_evt_kernel_invalid(evt_kernel_invalid)
  );

  // The buffer manager takes the reset through a register of its own, and the
  // models and monitors below follow that register.
  logic dut_rst_n;

  assign dut_rst_n = u_dut.rst_n_r;

  // ---------------------------------------------------------------------------
  // Front end model
  // ---------------------------------------------------------------------------
  // The front end keeps its own buffer pointer, one symbol ahead of the fill
  // pointer at most, and a closed symbol waits for its first peak before it
  // may leave FILL.
  front_state_e                   front_r;
  front_state_e                   front_nxt;
  logic         [  BUF_IDX_W-1:0] in_ptr_nxt;
  logic         [NUM_BUFFERS-1:0] peak_wait_r;
  logic         [NUM_BUFFERS-1:0] peak_wait_nxt;
  logic                           tr_wanted;

  assign tr_wanted = buf_desc[reduce_ptr].tr_en && buf_desc[reduce_ptr].kernel_valid
      && i_tr_present;

  always_comb begin
    front_nxt     = front_r;
    in_ptr_nxt    = in_ptr_r;
    peak_wait_nxt = peak_wait_r;

    if (i_start) begin
      front_nxt = FRONT_DATA;
    end

    if (i_close && i_zero_fill) begin
      front_nxt = FRONT_ZERO;
    end else if ((i_close && !i_zero_fill) || i_zero_end) begin
      front_nxt               = FRONT_IDLE;
      in_ptr_nxt              = next_buf(in_ptr_r);
      peak_wait_nxt[in_ptr_r] = 1'b1;
    end

    if (i_leave) begin
      peak_wait_nxt[fill_ptr] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dut_rst_n) begin
      front_r     <= FRONT_IDLE;
      in_ptr_r    <= '0;
      peak_wait_r <= '0;
    end else begin
      front_r     <= front_nxt;
      in_ptr_r    <= in_ptr_nxt;
      peak_wait_r <= peak_wait_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  buf_state_e                   prev_state_r       [NUM_BUFFERS];
  logic                         prev_valid_r;
  logic                         prev_drain_start_r;
  logic       [  BUF_IDX_W-1:0] prev_drain_ptr_r;
  logic       [      SEQ_W-1:0] seq_in_r;
  logic       [      SEQ_W-1:0] buf_seq_r          [NUM_BUFFERS];
  logic       [      SEQ_W-1:0] expect_wait_tr_r;
  logic       [      SEQ_W-1:0] expect_wait_out_r;
  logic       [      SEQ_W-1:0] expect_drain_r;
  logic       [      SEQ_W-1:0] expect_free_r;
  logic       [            2:0] passed_r           [NUM_BUFFERS];
  logic       [NUM_BUFFERS-1:0] closed_r;
  logic       [    COUNT_W-1:0] closed_count_r;
  logic       [    COUNT_W-1:0] freed_count_r;

  // Transitions seen between the last cycle and this one
  logic       [NUM_BUFFERS-1:0] to_wait_tr;
  logic       [NUM_BUFFERS-1:0] to_wait_out;
  logic       [NUM_BUFFERS-1:0] to_drain;
  logic       [NUM_BUFFERS-1:0] to_free;
  logic       [NUM_BUFFERS-1:0] edge_legal;
  logic       [NUM_BUFFERS-1:0] in_tr;
  logic       [NUM_BUFFERS-1:0] in_drain;
  logic       [    COUNT_W-1:0] held_count;
  logic                         order_ok;
  logic                         path_ok;
  logic                         drain_by_start;
  logic                         states_legal;

  always_comb begin
    held_count     = '0;
    order_ok       = 1'b1;
    path_ok        = 1'b1;
    drain_by_start = 1'b1;
    states_legal   = 1'b1;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      to_wait_tr[b]  = prev_valid_r && (prev_state_r[b] == BUF_FILL)
          && (buf_state[b] == BUF_WAIT_TR);
      to_wait_out[b] = prev_valid_r && (prev_state_r[b] inside {BUF_WAIT_TR, BUF_TR})
          && (buf_state[b] == BUF_WAIT_OUT);
      to_drain[b] = prev_valid_r && (prev_state_r[b] != BUF_DRAIN) && (buf_state[b] == BUF_DRAIN);
      to_free[b] = prev_valid_r && (prev_state_r[b] == BUF_DRAIN) && (buf_state[b] == BUF_FREE);
      in_tr[b] = buf_state[b] == BUF_TR;
      in_drain[b] = buf_state[b] == BUF_DRAIN;
      held_count += COUNT_W'(closed_r[b]);

      case (prev_state_r[b])
        BUF_FREE:     edge_legal[b] = buf_state[b] inside {BUF_FREE, BUF_FILL};
        BUF_FILL:     edge_legal[b] = buf_state[b] inside {BUF_FILL, BUF_WAIT_TR};
        BUF_WAIT_TR:  edge_legal[b] = buf_state[b] inside {BUF_WAIT_TR, BUF_TR, BUF_WAIT_OUT};
        BUF_TR:       edge_legal[b] = buf_state[b] inside {BUF_TR, BUF_WAIT_OUT};
        BUF_WAIT_OUT: edge_legal[b] = buf_state[b] inside {BUF_WAIT_OUT, BUF_DRAIN};
        BUF_DRAIN:    edge_legal[b] = buf_state[b] inside {BUF_DRAIN, BUF_FREE};
        default:      edge_legal[b] = 1'b0;
      endcase
      edge_legal[b] = edge_legal[b] || !prev_valid_r;

      states_legal  = states_legal && (buf_state[b] <= BUF_DRAIN);
      if (to_wait_tr[b] && (buf_seq_r[b] != expect_wait_tr_r)) order_ok = 1'b0;
      if (to_wait_out[b] && (buf_seq_r[b] != expect_wait_out_r)) order_ok = 1'b0;
      if (to_drain[b] && (buf_seq_r[b] != expect_drain_r)) order_ok = 1'b0;
      if (to_free[b] && (buf_seq_r[b] != expect_free_r)) order_ok = 1'b0;
      if (in_drain[b] && (passed_r[b] != 3'b111)) path_ok = 1'b0;
      if (to_drain[b] && !(prev_drain_start_r && (prev_drain_ptr_r == BUF_IDX_W'(b)))) begin
        drain_by_start = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!dut_rst_n) begin
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        prev_state_r[b] <= BUF_FREE;
        buf_seq_r[b]    <= '0;
        passed_r[b]     <= '0;
      end
      prev_valid_r       <= 1'b0;
      prev_drain_start_r <= 1'b0;
      prev_drain_ptr_r   <= '0;
      seq_in_r           <= '0;
      expect_wait_tr_r   <= '0;
      expect_wait_out_r  <= '0;
      expect_drain_r     <= '0;
      expect_free_r      <= '0;
      closed_r           <= '0;
      closed_count_r     <= '0;
      freed_count_r      <= '0;
    end else begin
      prev_state_r       <= buf_state;
      prev_valid_r       <= 1'b1;
      prev_drain_start_r <= i_drain_start;
      prev_drain_ptr_r   <= drain_ptr;

      // Sequence numbers
      if (i_start) begin
        buf_seq_r[in_ptr_r] <= seq_in_r;
        seq_in_r            <= seq_in_r + 1'b1;
      end
      if (|to_wait_tr) expect_wait_tr_r <= expect_wait_tr_r + 1'b1;
      if (|to_wait_out) expect_wait_out_r <= expect_wait_out_r + 1'b1;
      if (|to_drain) expect_drain_r <= expect_drain_r + 1'b1;
      if (|to_free) expect_free_r <= expect_free_r + 1'b1;

      // States passed since FREE
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        if (buf_state[b] == BUF_FREE) begin
          passed_r[b] <= '0;
        end else begin
          passed_r[b] <= passed_r[b] | {buf_state[b] == BUF_WAIT_OUT, buf_state[b] == BUF_WAIT_TR,
              buf_state[b] == BUF_FILL};
        end
      end

      // Symbol conservation
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        if (buf_state[b] == BUF_FREE) begin
          closed_r[b] <= 1'b0;
        end
      end
      if (i_close) begin
        closed_r[in_ptr_r] <= 1'b1;
      end
      closed_count_r <= closed_count_r + COUNT_W'(i_close);
      freed_count_r  <= freed_count_r + COUNT_W'(|to_free);
    end
  end

  // Slot users, from the states and descriptors alone
  logic [COUNT_W-1:0] slot_users[NUM_SLOTS];
  logic               busy_ok;

  always_comb begin
    busy_ok = 1'b1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_users[s] = '0;
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        slot_users[s] += COUNT_W'((buf_state[b] inside {BUF_FILL, BUF_WAIT_TR, BUF_TR})
            && (buf_desc[b].slot == SLOT_IDX_W'(s)));
      end
      if (COUNT_W'(u_dut.busy_cnt_r[s]) != slot_users[s]) busy_ok = 1'b0;
      if (slot_busy[s] != (slot_users[s] != '0)) busy_ok = 1'b0;
    end
  end

  // Rotation invariants that close the induction
  logic [BUF_IDX_W-1:0] rank_buf     [NUM_BUFFERS];
  logic [  COUNT_W-1:0] busy_count;
  logic [  COUNT_W-1:0] out_count;
  logic [  COUNT_W-1:0] reduce_count;
  logic [  COUNT_W-1:0] drain_count;
  logic [  COUNT_W-1:0] wait_count;
  logic [    SEQ_W-1:0] free_seq;
  logic [    SEQ_W-1:0] drain_seq;
  logic [    SEQ_W-1:0] wait_out_seq;
  logic [    SEQ_W-1:0] wait_tr_seq;
  logic                 rank_ok;
  logic                 support_ok;

  // Expected numbers once this cycle's moves are counted
  assign free_seq     = expect_free_r + SEQ_W'(|to_free);
  assign drain_seq    = expect_drain_r + SEQ_W'(|to_drain);
  assign wait_out_seq = expect_wait_out_r + SEQ_W'(|to_wait_out);
  assign wait_tr_seq  = expect_wait_tr_r + SEQ_W'(|to_wait_tr);

  always_comb begin
    busy_count   = '0;
    out_count    = '0;
    reduce_count = '0;
    drain_count  = '0;
    wait_count   = '0;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      busy_count += COUNT_W'(buf_state[b] != BUF_FREE);
      out_count += COUNT_W'(buf_state[b] inside {BUF_WAIT_OUT, BUF_DRAIN});
      reduce_count += COUNT_W'(buf_state[b] inside {BUF_WAIT_TR, BUF_TR});
      drain_count += COUNT_W'(buf_state[b] == BUF_DRAIN);
      wait_count += COUNT_W'(peak_wait_r[b]);
    end

    // Age order from the drain pointer, oldest first
    rank_buf[0] = drain_ptr;
    for (int k = 1; k < NUM_BUFFERS; k++) begin
      rank_buf[k] = next_buf(rank_buf[k-1]);
    end
    rank_ok = 1'b1;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      if ((k > 0) && (buf_state[rank_buf[k]] > buf_state[rank_buf[k-1]])) rank_ok = 1'b0;
      if ((k > 0) && (buf_state[rank_buf[k]] == BUF_DRAIN)) rank_ok = 1'b0;
      if ((k > 0) && (buf_state[rank_buf[k]] == BUF_TR)
          && (buf_state[rank_buf[k-1]] == BUF_TR)) begin
        rank_ok = 1'b0;
      end
      if ((buf_state[rank_buf[k]] != BUF_FREE)
          && (buf_seq_r[rank_buf[k]] != free_seq + SEQ_W'(k))) begin
        rank_ok = 1'b0;
      end
    end
    if (reduce_ptr != rank_buf[wrap(out_count)]) rank_ok = 1'b0;
    if (fill_ptr != rank_buf[wrap(out_count+reduce_count)]) rank_ok = 1'b0;
    if (seq_in_r != free_seq + SEQ_W'(busy_count)) rank_ok = 1'b0;
    if (drain_seq != free_seq + SEQ_W'(drain_count)) rank_ok = 1'b0;
    if (wait_out_seq != free_seq + SEQ_W'(out_count)) rank_ok = 1'b0;
    if (wait_tr_seq != wait_out_seq + SEQ_W'(reduce_count)) rank_ok = 1'b0;

    // Front end and monitor flags against the buffer states
    support_ok = (front_r inside {FRONT_IDLE, FRONT_DATA, FRONT_ZERO}) && (in_ptr_r <= LAST_BUF)
        && (fill_ptr <= LAST_BUF) && (reduce_ptr <= LAST_BUF) && (drain_ptr <= LAST_BUF);
    if ((front_r != FRONT_IDLE)
        && ((buf_state[in_ptr_r] != BUF_FILL) || peak_wait_r[in_ptr_r])) begin
      support_ok = 1'b0;
    end
    if (in_ptr_r != rank_buf[wrap(out_count+reduce_count+wait_count)]) support_ok = 1'b0;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      if (peak_wait_r[b] && (buf_state[b] != BUF_FILL)) support_ok = 1'b0;
      if (closed_r[b] != ((buf_state[b] inside {BUF_WAIT_TR, BUF_TR, BUF_WAIT_OUT, BUF_DRAIN})
          || peak_wait_r[b] || ((front_r == FRONT_ZERO) && (in_ptr_r == BUF_IDX_W'(b)))
          || to_free[b])) begin
        support_ok = 1'b0;
      end
      if ((buf_state[b] inside {BUF_WAIT_TR, BUF_TR, BUF_WAIT_OUT, BUF_DRAIN})
          && !passed_r[b][0]) begin
        support_ok = 1'b0;
      end
      if ((buf_state[b] inside {BUF_TR, BUF_WAIT_OUT, BUF_DRAIN}) && !passed_r[b][1])
        support_ok = 1'b0;
      if ((buf_state[b] == BUF_TR) && !(buf_desc[b].tr_en && buf_desc[b].kernel_valid)) begin
        support_ok = 1'b0;
      end
    end
  end

  // Store roles as the store registers them, against the present states
  logic [NUM_BUFFERS-1:0] fill_role_r;
  logic [NUM_BUFFERS-1:0] tr_role_r;
  logic [NUM_BUFFERS-1:0] drain_role_r;
  logic                   roles_ok;

  always_ff @(posedge i_clk) begin
    if (!dut_rst_n) begin
      fill_role_r  <= '0;
      tr_role_r    <= '0;
      drain_role_r <= '0;
    end else begin
      fill_role_r  <= fill_role_nxt;
      tr_role_r    <= tr_role_nxt;
      drain_role_r <= drain_role_nxt;
    end
  end

  always_comb begin
    roles_ok = 1'b1;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      if (fill_role_r[b] != (buf_state[b] == BUF_FILL)) roles_ok = 1'b0;
      if (tr_role_r[b] != ((buf_state[b] == BUF_TR) && (reduce_ptr == BUF_IDX_W'(b)))) begin
        roles_ok = 1'b0;
      end
      if (drain_role_r[b] != ((buf_state[b] inside {BUF_WAIT_OUT, BUF_DRAIN})
          && (drain_ptr == BUF_IDX_W'(b)))) begin
        roles_ok = 1'b0;
      end
    end
  end

  // The first beat of a symbol passes the input register of intake, so a
  // start comes two cycles after reset ends at the earliest.
  logic run_r;

  always_ff @(posedge i_clk) begin
    run_r <= dut_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Properties for the proof
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Environment
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    assume (!i_start || ((front_r == FRONT_IDLE) && (buf_state[in_ptr_r] == BUF_FREE)
        && ((in_ptr_r == fill_ptr) || (in_ptr_r == next_buf(
        fill_ptr
    )))));
    assume (!i_start || (i_start_desc.slot < SLOT_IDX_W'(NUM_SLOTS)));
    assume (!i_start || run_r);
    assume (!i_close || (front_r == FRONT_DATA) || i_start);
    assume (!i_zero_end || (front_r == FRONT_ZERO));
    assume (!i_leave || peak_wait_r[fill_ptr]);
    assume (!i_tr_take || ((buf_state[reduce_ptr] == BUF_WAIT_TR) && tr_wanted));
    assume (!i_tr_done || (buf_state[reduce_ptr] == BUF_TR));
    assume (!i_drain_start || (buf_state[drain_ptr] == BUF_WAIT_OUT));
    assume (!i_drain_done || (buf_state[drain_ptr] == BUF_DRAIN));
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (i_rst_n && dut_rst_n) begin
      p_one_state : assert (states_legal);
      p_one_tr : assert (at_most_one(in_tr));
      p_one_drain : assert (at_most_one(in_drain));
      p_edges : assert (&edge_legal);
      p_single_moves :
      assert (at_most_one(
          to_wait_tr
      ) && at_most_one(
          to_wait_out
      ) && at_most_one(
          to_drain
      ) && at_most_one(
          to_free
      ));
      p_order : assert (order_ok);
      p_path : assert (path_ok);
      p_drain_by_start : assert (drain_by_start);
      p_conserve : assert (COUNT_W'(closed_count_r - freed_count_r) == held_count);
      p_slot_busy : assert (busy_ok);
      p_rank : assert (rank_ok);
      p_support : assert (support_ok);
      p_store_roles : assert (roles_ok);
    end
  end

  // Reachability
  always_ff @(posedge i_clk) begin
    if (i_rst_n && dut_rst_n) begin
      c_all_busy : cover (busy_count == COUNT_W'(NUM_BUFFERS));
      c_two_filling : cover ((wait_count != '0) && (front_r == FRONT_DATA));
      c_reduced_out : cover (to_free[0] && passed_r[0][1] && (buf_seq_r[0] != '0));
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Concurrent assertions for simulation
  // ---------------------------------------------------------------------------
`ifdef VERILATOR
  // Environment, checked as assertions on the driver
  m_start :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
      i_start |-> (front_r == FRONT_IDLE) && (buf_state[in_ptr_r] == BUF_FREE)
      && ((in_ptr_r == fill_ptr) || (in_ptr_r == next_buf(
      fill_ptr
  ))));
  m_start_after_reset :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) i_start |-> run_r);
  m_close :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
      i_close |-> (front_r == FRONT_DATA) || i_start);
  m_zero_end :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) i_zero_end |-> front_r == FRONT_ZERO);
  m_leave :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) i_leave |-> peak_wait_r[fill_ptr]);
  m_tr_take :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
      i_tr_take |-> (buf_state[reduce_ptr] == BUF_WAIT_TR) && tr_wanted);
  m_tr_done :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
      i_tr_done |-> buf_state[reduce_ptr] == BUF_TR);
  m_drain_start :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
      i_drain_start |-> buf_state[drain_ptr] == BUF_WAIT_OUT);
  m_drain_done :
  assume property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
      i_drain_done |-> buf_state[drain_ptr] == BUF_DRAIN);

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buffer
    localparam logic [BUF_IDX_W-1:0] BUF_ID = BUF_IDX_W'(b);

    s_one_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] inside {BUF_FREE, BUF_FILL, BUF_WAIT_TR, BUF_TR, BUF_WAIT_OUT, BUF_DRAIN});

    // Rotation edges
    s_from_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_FREE |=> buf_state[b] inside {BUF_FREE, BUF_FILL});
    s_from_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_FILL |=> buf_state[b] inside {BUF_FILL, BUF_WAIT_TR});
    s_from_wait_tr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_WAIT_TR |=> buf_state[b] inside {BUF_WAIT_TR, BUF_TR, BUF_WAIT_OUT});
    s_from_tr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_TR |=> buf_state[b] inside {BUF_TR, BUF_WAIT_OUT});
    s_from_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_DRAIN |=> buf_state[b] inside {BUF_DRAIN, BUF_FREE});

    // Path to DRAIN
    s_path :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] != BUF_DRAIN ##1 buf_state[b] == BUF_DRAIN |-> passed_r[b] == 3'b111);
    s_drain_by_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        (buf_state[b] == BUF_WAIT_OUT) && !(i_drain_start && (drain_ptr == BUF_ID))
        |=> buf_state[b] == BUF_WAIT_OUT);

    // Order of entry at each stage exit
    s_order_wait_tr :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_FILL ##1 buf_state[b] == BUF_WAIT_TR
        |-> buf_seq_r[b] == expect_wait_tr_r);
    s_order_wait_out :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] inside {BUF_WAIT_TR, BUF_TR} ##1 buf_state[b] == BUF_WAIT_OUT
        |-> buf_seq_r[b] == expect_wait_out_r);
    s_order_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_WAIT_OUT ##1 buf_state[b] == BUF_DRAIN
        |-> buf_seq_r[b] == expect_drain_r);
    s_order_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
        buf_state[b] == BUF_DRAIN ##1 buf_state[b] == BUF_FREE |-> buf_seq_r[b] == expect_free_r);
  end

  s_one_tr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) $onehot0(in_tr));
  s_one_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) $onehot0(in_drain));
  s_single_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) $onehot0(
      to_wait_tr
  ) && $onehot0(
      to_wait_out
  ) && $onehot0(
      to_drain
  ) && $onehot0(
      to_free
  ));
  s_conserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n)
      COUNT_W'(closed_count_r - freed_count_r) == held_count);
  s_slot_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) busy_ok);
  s_store_roles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) roles_ok);
  s_rank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) rank_ok);
  s_support :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !dut_rst_n) support_ok);
`endif

endmodule
