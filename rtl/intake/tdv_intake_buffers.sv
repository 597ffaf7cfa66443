// =============================================================================
// tdv_intake_buffers.sv : buffer states, rotation pointers and descriptors
// =============================================================================
module tdv_intake_buffers
  import tdv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Front end
    input  logic                         i_start,
    input  logic      [   BUF_IDX_W-1:0] i_start_buf,
    input  sym_desc_t                    i_start_desc,
    input  logic                         i_close,
    input  logic      [   BUF_IDX_W-1:0] i_close_buf,
    input  logic                         i_close_early,
    input  logic                         i_close_late,
    input  logic                         i_leave,
    input  logic      [PEAK_POWER_W-1:0] i_peak_power,
    input  logic      [SAMPLE_IDX_W-1:0] i_peak_index,
    input  logic      [      TIME_W-1:0] i_timestamp,
    output logic      [ NUM_BUFFERS-1:0] o_free_nxt,

    // Reduce and drain sides
    input logic i_tr_present,
    input logic i_tr_take,
    input logic i_tr_done,
    input logic i_drain_start,
    input logic i_drain_done,

    // State
    output buf_state_e                 o_buf_state [NUM_BUFFERS],
    output sym_desc_t                  o_buf_desc  [NUM_BUFFERS],
    output logic       [BUF_IDX_W-1:0] o_fill_ptr,
    output logic       [BUF_IDX_W-1:0] o_reduce_ptr,
    output logic       [BUF_IDX_W-1:0] o_drain_ptr,
    output logic       [NUM_SLOTS-1:0] o_slot_busy,

    // Store roles of the next cycle
    output logic [NUM_BUFFERS-1:0] o_fill_role_nxt,
    output logic [NUM_BUFFERS-1:0] o_tr_role_nxt,
    output logic [NUM_BUFFERS-1:0] o_drain_role_nxt,

    // Events
    output logic o_evt_early_last,
    output logic o_evt_late_last,
    output logic o_evt_symbol_in,
    output logic o_evt_kernel_invalid
);

  localparam int BUSY_CNT_W = $clog2(NUM_BUFFERS + 1);

  localparam logic [BUF_IDX_W-1:0] LAST_BUF = BUF_IDX_W'(NUM_BUFFERS - 1);

  function automatic logic [BUF_IDX_W-1:0] next_buf(input logic [BUF_IDX_W-1:0] ptr);
    return (ptr == LAST_BUF) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset register
  // ---------------------------------------------------------------------------
  // Every part of the intake takes the port reset through one register of its
  // own, so the buffer states and the role copies in the store slices enter
  // and leave reset on the same edges.
  (* keep *) logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // State registers
  // ---------------------------------------------------------------------------
  buf_state_e                  state_r        [NUM_BUFFERS];
  buf_state_e                  state_nxt      [NUM_BUFFERS];
  sym_desc_t                   desc_r         [NUM_BUFFERS];
  sym_desc_t                   desc_nxt       [NUM_BUFFERS];
  logic       [ BUF_IDX_W-1:0] fill_ptr_r;
  logic       [ BUF_IDX_W-1:0] fill_ptr_nxt;
  logic       [ BUF_IDX_W-1:0] reduce_ptr_r;
  logic       [ BUF_IDX_W-1:0] reduce_ptr_nxt;
  logic       [ BUF_IDX_W-1:0] drain_ptr_r;
  logic       [ BUF_IDX_W-1:0] drain_ptr_nxt;
  logic       [BUSY_CNT_W-1:0] busy_cnt_r     [  NUM_SLOTS];
  logic       [BUSY_CNT_W-1:0] busy_cnt_nxt   [  NUM_SLOTS];

  // ---------------------------------------------------------------------------
  // Transitions
  // ---------------------------------------------------------------------------
  logic                        tr_wanted;
  logic                        reduce_release;

  assign tr_wanted = desc_r[reduce_ptr_r].tr_en && desc_r[reduce_ptr_r].kernel_valid && i_tr_present;

  always_comb begin
    state_nxt      = state_r;
    desc_nxt       = desc_r;
    fill_ptr_nxt   = fill_ptr_r;
    reduce_ptr_nxt = reduce_ptr_r;
    drain_ptr_nxt  = drain_ptr_r;
    reduce_release = 1'b0;

    // Fill side
    if (i_start) begin
      state_nxt[i_start_buf] = BUF_FILL;
      desc_nxt[i_start_buf]  = i_start_desc;
    end

    if (i_close) begin
      desc_nxt[i_close_buf].early_last = i_close_early;
      desc_nxt[i_close_buf].late_last  = i_close_late;
    end

    if (i_leave) begin
      state_nxt[fill_ptr_r]           = BUF_WAIT_TR;
      desc_nxt[fill_ptr_r].peak_power = i_peak_power;
      desc_nxt[fill_ptr_r].peak_index = i_peak_index;
      desc_nxt[fill_ptr_r].fill_done  = i_timestamp;
      fill_ptr_nxt                    = next_buf(fill_ptr_r);
    end

    // Reduce side
    case (state_r[reduce_ptr_r])
      BUF_WAIT_TR: begin
        if (!tr_wanted) begin
          state_nxt[reduce_ptr_r] = BUF_WAIT_OUT;
          reduce_release          = 1'b1;
        end else if (i_tr_take) begin
          state_nxt[reduce_ptr_r] = BUF_TR;
        end
      end
      BUF_TR: begin
        if (i_tr_done) begin
          state_nxt[reduce_ptr_r] = BUF_WAIT_OUT;
          reduce_release          = 1'b1;
        end
      end
      BUF_FREE, BUF_FILL, BUF_WAIT_OUT, BUF_DRAIN: ;
      default: ;
    endcase

    if (reduce_release) begin
      reduce_ptr_nxt = next_buf(reduce_ptr_r);
    end

    // Drain side
    case (state_r[drain_ptr_r])
      BUF_WAIT_OUT: begin
        if (i_drain_start) begin
          state_nxt[drain_ptr_r] = BUF_DRAIN;
        end
      end
      BUF_DRAIN: begin
        if (i_drain_done) begin
          state_nxt[drain_ptr_r] = BUF_FREE;
          drain_ptr_nxt          = next_buf(drain_ptr_r);
        end
      end
      BUF_FREE, BUF_FILL, BUF_WAIT_TR, BUF_TR: ;
      default: ;
    endcase
  end

  always_comb begin
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      o_free_nxt[b] = state_nxt[b] == BUF_FREE;
    end
  end

  // Store roles
  // The store registers these per bank, so its role copies equal the decode
  // of state_r in every cycle without the decode on its request paths.
  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_role_nxt
    localparam logic [BUF_IDX_W-1:0] BUF_ID = BUF_IDX_W'(b);

    assign o_fill_role_nxt[b] = state_nxt[b] == BUF_FILL;
    assign o_tr_role_nxt[b] = (state_nxt[b] == BUF_TR) && (reduce_ptr_nxt == BUF_ID);
    assign o_drain_role_nxt[b] = (drain_ptr_nxt == BUF_ID) &&
        ((state_nxt[b] == BUF_WAIT_OUT) || (state_nxt[b] == BUF_DRAIN));
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        state_r[b] <= BUF_FREE;
      end
      fill_ptr_r   <= '0;
      reduce_ptr_r <= '0;
      drain_ptr_r  <= '0;
    end else begin
      state_r      <= state_nxt;
      fill_ptr_r   <= fill_ptr_nxt;
      reduce_ptr_r <= reduce_ptr_nxt;
      drain_ptr_r  <= drain_ptr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        desc_r[b] <= '0;
      end
    end else begin
      desc_r <= desc_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot busy counts
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    localparam logic [SLOT_IDX_W-1:0] SLOT_ID = SLOT_IDX_W'(s);
    logic add;
    logic sub;

    assign add = i_start && (i_start_desc.slot == SLOT_ID);
    assign sub = reduce_release && (desc_r[reduce_ptr_r].slot == SLOT_ID);
    assign busy_cnt_nxt[s] = busy_cnt_r[s] + BUSY_CNT_W'(add) - BUSY_CNT_W'(sub);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        busy_cnt_r[s] <= '0;
      end
    end else begin
      busy_cnt_r <= busy_cnt_nxt;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      o_slot_busy[s] = busy_cnt_r[s] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  logic evt_early_last_r;
  logic evt_late_last_r;
  logic evt_symbol_in_r;
  logic evt_kernel_invalid_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      evt_early_last_r     <= 1'b0;
      evt_late_last_r      <= 1'b0;
      evt_symbol_in_r      <= 1'b0;
      evt_kernel_invalid_r <= 1'b0;
    end else begin
      evt_early_last_r <= i_leave && desc_r[fill_ptr_r].early_last;
      evt_late_last_r <= i_leave && desc_r[fill_ptr_r].late_last;
      evt_symbol_in_r <= i_leave;
      evt_kernel_invalid_r <= i_leave && desc_r[fill_ptr_r].tr_en &&
          !desc_r[fill_ptr_r].kernel_valid;
    end
  end

  assign o_evt_early_last     = evt_early_last_r;
  assign o_evt_late_last      = evt_late_last_r;
  assign o_evt_symbol_in      = evt_symbol_in_r;
  assign o_evt_kernel_invalid = evt_kernel_invalid_r;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_buf_state          = state_r;
  assign o_buf_desc           = desc_r;
  assign o_fill_ptr           = fill_ptr_r;
  assign o_reduce_ptr         = reduce_ptr_r;
  assign o_drain_ptr          = drain_ptr_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Occupancy by stage, and the age rank of each state (oldest highest)
  logic [  BUF_IDX_W:0] out_count;
  logic [  BUF_IDX_W:0] tr_count;
  logic [  BUF_IDX_W:0] fill_count;
  logic [  BUF_IDX_W:0] busy_count;
  logic [  BUF_IDX_W:0] reduce_count;
  logic [  BUF_IDX_W:0] drain_count;
  logic                 rank_ordered;
  logic [BUF_IDX_W-1:0] reduce_expect;
  logic [BUF_IDX_W-1:0] fill_expect;

  always_comb begin
    out_count    = '0;
    tr_count     = '0;
    fill_count   = '0;
    reduce_count = '0;
    drain_count  = '0;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      out_count += (BUF_IDX_W + 1)'((state_r[b] == BUF_WAIT_OUT) || (state_r[b] == BUF_DRAIN));
      tr_count += (BUF_IDX_W + 1)'((state_r[b] == BUF_WAIT_TR) || (state_r[b] == BUF_TR));
      fill_count += (BUF_IDX_W + 1)'(state_r[b] == BUF_FILL);
      reduce_count += (BUF_IDX_W + 1)'(state_r[b] == BUF_TR);
      drain_count += (BUF_IDX_W + 1)'(state_r[b] == BUF_DRAIN);
    end
    busy_count = out_count + tr_count + fill_count;

    reduce_expect = drain_ptr_r;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      if (k < int'(out_count)) begin
        reduce_expect = next_buf(reduce_expect);
      end
    end
    fill_expect = reduce_expect;
    for (int k = 0; k < NUM_BUFFERS; k++) begin
      if (k < int'(tr_count)) begin
        fill_expect = next_buf(fill_expect);
      end
    end

    rank_ordered = 1'b1;
    for (int k = 1; k < NUM_BUFFERS; k++) begin
      logic [BUF_IDX_W-1:0] older;
      logic [BUF_IDX_W-1:0] newer;
      older = drain_ptr_r;
      for (int j = 0; j < k - 1; j++) begin
        older = next_buf(older);
      end
      newer = next_buf(older);
      if (state_r[newer] > state_r[older]) begin
        rank_ordered = 1'b0;
      end
    end
  end

  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      (int'(fill_ptr_r) < NUM_BUFFERS) && (int'(reduce_ptr_r) < NUM_BUFFERS)
      && (int'(drain_ptr_r) < NUM_BUFFERS));
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      (state_r[0] <= BUF_DRAIN) && (state_r[1] <= BUF_DRAIN) && (state_r[2] <= BUF_DRAIN));
  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      rank_ordered && (reduce_ptr_r == reduce_expect) && (fill_ptr_r == fill_expect));
  a_one_reducer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) reduce_count <= 1);
  a_one_drainer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) drain_count <= 1);
  a_fill_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) fill_count <= 2);
  a_busy_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) int'(busy_count) <= NUM_BUFFERS);
  a_reset_free :
  assert property (@(posedge i_clk)
      !rst_n_r |=> (state_r[0] == BUF_FREE) && (state_r[1] == BUF_FREE)
      && (state_r[2] == BUF_FREE));

  a_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      i_start |-> state_r[i_start_buf] == BUF_FREE);
  a_close_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      i_close |-> (state_r[i_close_buf] == BUF_FILL) || (i_start && (i_start_buf == i_close_buf)));
  a_leave_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      i_leave |-> state_r[fill_ptr_r] == BUF_FILL);
  a_start_not_leaving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      (i_start && i_leave) |-> (i_start_buf != fill_ptr_r));
  a_tr_take_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      i_tr_take |-> (state_r[reduce_ptr_r] == BUF_WAIT_TR) && tr_wanted);
  a_tr_done_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      i_tr_done |-> state_r[reduce_ptr_r] == BUF_TR);
  a_drain_start_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      i_drain_start |-> state_r[drain_ptr_r] == BUF_WAIT_OUT);
  a_drain_done_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      i_drain_done |-> state_r[drain_ptr_r] == BUF_DRAIN);

  // Registered store roles against the decode of the present state
  logic [NUM_BUFFERS-1:0] fill_role_r;
  logic [NUM_BUFFERS-1:0] tr_role_r;
  logic [NUM_BUFFERS-1:0] drain_role_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      fill_role_r  <= '0;
      tr_role_r    <= '0;
      drain_role_r <= '0;
    end else begin
      fill_role_r  <= o_fill_role_nxt;
      tr_role_r    <= o_tr_role_nxt;
      drain_role_r <= o_drain_role_nxt;
    end
  end

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_role_check
    localparam logic [BUF_IDX_W-1:0] BUF_ID = BUF_IDX_W'(b);

    a_fill_role_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
        fill_role_r[b] == (state_r[b] == BUF_FILL));
    a_tr_role_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
        tr_role_r[b] == ((state_r[b] == BUF_TR) && (reduce_ptr_r == BUF_ID)));
    a_drain_role_present :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
        drain_role_r[b] == ((drain_ptr_r == BUF_ID)
        && ((state_r[b] == BUF_WAIT_OUT) || (state_r[b] == BUF_DRAIN))));
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_check
    localparam logic [SLOT_IDX_W-1:0] SLOT_ID = SLOT_IDX_W'(s);
    logic [BUF_IDX_W:0] users;
    always_comb begin
      users = '0;
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        users += (BUF_IDX_W + 1)'(((state_r[b] == BUF_FILL) || (state_r[b] == BUF_WAIT_TR)
            || (state_r[b] == BUF_TR)) && (desc_r[b].slot == SLOT_ID));
      end
    end
    a_busy_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) int'(busy_cnt_r[s]) <= NUM_BUFFERS);
    a_busy_exact :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
        (BUF_IDX_W + 1)'(busy_cnt_r[s]) == users);
  end
`endif

endmodule
