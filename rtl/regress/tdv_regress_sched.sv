// =============================================================================
// tdv_regress_sched.sv : entries and operands of each replay pass
// =============================================================================
module tdv_regress_sched
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_init,
    input  logic                         i_fill,
    input  logic     [    ACC_IDX_W-1:0] i_slot,
    input  logic                         i_advance,
    input  problem_e                     i_problem,
    input  logic     [UNKNOWN_CNT_W-1:0] i_size,
    input  logic     [        SEG_W-1:0] i_knot_of     [MAX_UNKNOWNS],
    input  logic     [      SHIFT_W-1:0] i_knot_shift  [   NUM_KNOTS],
    input  logic     [      SHIFT_W-1:0] i_tap_shift,
    input  logic     [      SHIFT_W-1:0] i_lane_shift,
    input  logic     [      SHIFT_W-1:0] i_target_shift,
    output slot_t    [      NUM_ACC-1:0] o_slots,
    output logic     [    TAP_IDX_W-1:0] o_lane_tap    [           2],
    output logic                         o_finished
);

  localparam int PEND_W = 3;
  localparam logic [PEND_W-1:0] PEND_DONE = PEND_W'(PAIR_ENTRIES);
  localparam logic [TAP_IDX_W-1:0] TAP_LAST = TAP_IDX_W'(FIR_TAPS - 1);

  // ---------------------------------------------------------------------------
  // Iterators
  // ---------------------------------------------------------------------------
  // Knot and output-filter problems walk the upper triangle row by row, with
  // the cross entry closing each row. The input-filter problem takes one pair
  // of taps per pass, so its four lanes hold every column the pass needs.
  logic  [UNKNOWN_CNT_W-1:0] row_r;
  logic  [UNKNOWN_CNT_W-1:0] col_r;
  logic  [    TAP_IDX_W-1:0] pair_a_r;
  logic  [    TAP_IDX_W-1:0] pair_b_r;
  logic  [       PEND_W-1:0] pend_r   [FIR_TAPS];
  slot_t [      NUM_ACC-1:0] slots_r;

  typedef struct packed {
    logic                     valid;
    logic                     rhs;
    logic [UNKNOWN_IDX_W-1:0] row;
    logic [UNKNOWN_IDX_W-1:0] col;
  } entry_t;

  entry_t                 entry;
  logic                   take_a;
  logic                   take_b;
  logic   [TAP_IDX_W-1:0] pend_pair;
  logic   [   PEND_W-1:0] pend_step;

  // Entry e of tap pair p: (2p, 2p), (2p, 2p + 1), (2p + 1, 2p + 1), then the
  // cross entries of 2p and 2p + 1
  function automatic entry_t pending_entry(input logic [TAP_IDX_W-1:0] pair,
                                           input logic [PEND_W-1:0] step);
    entry_t result;
    result.valid = 1'b1;
    result.rhs   = step >= PEND_W'(3);
    result.row   = {1'b0, pair, (step == PEND_W'(2)) || (step == PEND_W'(4))};
    result.col   = {1'b0, pair, (step == PEND_W'(1)) || (step == PEND_W'(2))};
    if (result.rhs) begin
      result.col = '0;
    end
    return result;
  endfunction

  assign take_a    = pend_r[pair_a_r] != PEND_DONE;
  assign take_b    = !take_a && pend_r[pair_b_r] != PEND_DONE;
  assign pend_pair = take_a ? pair_a_r : pair_b_r;
  assign pend_step = pend_r[pend_pair];

  always_comb begin
    entry = '0;
    if (i_problem == PROB_HIN) begin
      if (!i_slot[ACC_IDX_W-1]) begin
        entry.valid = 1'b1;
        entry.row   = {1'b0, pair_a_r, i_slot[1]};
        entry.col   = {1'b0, pair_b_r, i_slot[0]};
      end else if (take_a || take_b) begin
        entry = pending_entry(pend_pair, pend_step);
      end
    end else if (row_r < i_size) begin
      entry.valid = 1'b1;
      entry.rhs   = col_r == i_size;
      entry.row   = UNKNOWN_IDX_W'(row_r);
      entry.col   = (col_r == i_size) ? '0 : UNKNOWN_IDX_W'(col_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      row_r    <= '0;
      col_r    <= '0;
      pair_a_r <= '0;
      pair_b_r <= TAP_IDX_W'(1);
      for (int p = 0; p < FIR_TAPS; p++) begin
        pend_r[p] <= '0;
      end
    end else begin
      if (i_fill && i_problem != PROB_HIN && row_r < i_size) begin
        if (col_r == i_size) begin
          row_r <= row_r + UNKNOWN_CNT_W'(1);
          col_r <= row_r + UNKNOWN_CNT_W'(1);
        end else begin
          col_r <= col_r + UNKNOWN_CNT_W'(1);
        end
      end
      if (i_fill && i_problem == PROB_HIN && i_slot[ACC_IDX_W-1] && (take_a || take_b)) begin
        pend_r[pend_pair] <= pend_step + PEND_W'(1);
      end
      if (i_advance && i_problem == PROB_HIN) begin
        if (pair_b_r == TAP_LAST) begin
          pair_a_r <= pair_a_r + TAP_IDX_W'(1);
          pair_b_r <= pair_a_r + TAP_IDX_W'(2);
        end else begin
          pair_b_r <= pair_b_r + TAP_IDX_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operands of the filled slot
  // ---------------------------------------------------------------------------
  function automatic operand_t column_operand(
      input problem_e problem, input logic [UNKNOWN_IDX_W-1:0] column,
      input logic [TAP_IDX_W-1:0] pair_a, input logic [SEG_W-1:0] knot,
      input logic [SHIFT_W-1:0] knot_shift, input logic [SHIFT_W-1:0] tap_shift,
      input logic [SHIFT_W-1:0] lane_shift);
    operand_t result;
    case (problem)
      PROB_KNOTS: begin
        result.source = SRC_KNOT;
        result.index  = knot;
        result.shift  = knot_shift;
      end
      PROB_HOUT: begin
        result.source = SRC_TAP;
        result.index  = column;
        result.shift  = tap_shift;
      end
      default: begin
        result.source = SRC_LANE;
        result.index  = SEG_W'({column[TAP_IDX_W:1] != pair_a, column[0]});
        result.shift  = lane_shift;
      end
    endcase
    return result;
  endfunction

  logic [SEG_W-1:0] row_knot;
  logic [SEG_W-1:0] col_knot;

  assign row_knot = i_knot_of[entry.row];
  assign col_knot = i_knot_of[entry.col];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      slots_r <= '0;
    end else if (i_fill) begin
      slots_r[i_slot].valid <= entry.valid;
      slots_r[i_slot].rhs <= entry.rhs;
      slots_r[i_slot].row <= entry.row;
      slots_r[i_slot].col <= entry.col;
      slots_r[i_slot].left <= column_operand(
          i_problem,
          entry.row,
          pair_a_r,
          row_knot,
          i_knot_shift[row_knot],
          i_tap_shift,
          i_lane_shift
      );
      if (entry.rhs) begin
        slots_r[i_slot].right <= '{source: SRC_TARGET, index: '0, shift: i_target_shift};
      end else begin
        slots_r[i_slot].right <= column_operand(
            i_problem,
            entry.col,
            pair_a_r,
            col_knot,
            i_knot_shift[col_knot],
            i_tap_shift,
            i_lane_shift
        );
      end
    end
  end

  assign o_slots = slots_r;
  assign o_lane_tap[0] = pair_a_r;
  assign o_lane_tap[1] = pair_b_r;

  // Read while the last slot of a pass is filled, so the entry going into that
  // slot counts as placed
  assign o_finished = (i_problem == PROB_HIN) ? (pair_a_r == TAP_LAST - TAP_IDX_W'(1))
      : (row_r >= i_size) || (row_r + UNKNOWN_CNT_W'(1) == i_size && col_r == i_size);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_a_r < pair_b_r || pair_a_r == TAP_LAST);

  a_upper_triangle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill && entry.valid && !entry.rhs |-> entry.row <= entry.col);

  // Every diagonal and cross entry of the input-filter problem has been placed
  // by the time its last pass is filled
  for (genvar p = 0; p < FIR_TAPS; p++) begin : g_pending
    a_pending_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_advance && i_problem == PROB_HIN && pair_a_r == TAP_LAST - TAP_IDX_W'(1)
        |-> pend_r[p] == PEND_DONE);
  end
`endif

endmodule
