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
    output operand_t                     o_carry,
    output logic     [    HIN_IDX_W-1:0] o_lane_unknown[   NUM_LANES],
    output logic                         o_finished
);

  localparam logic [HIN_IDX_W-1:0] HIN_LAST = HIN_IDX_W'(HIN_UNKNOWNS - 1);

  // Input-filter slots
  localparam logic [ACC_IDX_W-1:0] SLOT_PAIR = 0;
  localparam logic [ACC_IDX_W-1:0] SLOT_DIAG_B = 1;
  localparam logic [ACC_IDX_W-1:0] SLOT_CROSS_B = 2;
  localparam logic [ACC_IDX_W-1:0] SLOT_DIAG_0 = 3;
  localparam logic [ACC_IDX_W-1:0] SLOT_CROSS_0 = 4;

  // ---------------------------------------------------------------------------
  // Iterators
  // ---------------------------------------------------------------------------
  // Knot and output-filter problems walk the upper triangle row by row, with
  // the cross entry closing each row. The input-filter problem takes one pair
  // of unknowns a < b per pass, one on each lane. Every pass gives (a, b), the
  // passes with a = 0 add the diagonal and cross entries of b, and the first
  // pass adds those of unknown 0 as well.
  logic  [UNKNOWN_CNT_W-1:0] row_r;
  logic  [UNKNOWN_CNT_W-1:0] col_r;
  logic  [    HIN_IDX_W-1:0] pair_a_r;
  logic  [    HIN_IDX_W-1:0] pair_b_r;
  slot_t [      NUM_ACC-1:0] slots_r;

  typedef struct packed {
    logic                     valid;
    logic                     rhs;
    logic [UNKNOWN_IDX_W-1:0] row;
    logic [UNKNOWN_IDX_W-1:0] col;
  } entry_t;

  entry_t entry;
  logic   first_row;
  logic   first_pair;

  assign first_row  = pair_a_r == '0;
  assign first_pair = first_row && pair_b_r == HIN_IDX_W'(1);

  always_comb begin
    entry = '0;
    if (i_problem == PROB_HIN) begin
      case (i_slot)
        SLOT_PAIR: begin
          entry.valid = 1'b1;
          entry.row   = UNKNOWN_IDX_W'(pair_a_r);
          entry.col   = UNKNOWN_IDX_W'(pair_b_r);
        end
        SLOT_DIAG_B: begin
          entry.valid = first_row;
          entry.row   = UNKNOWN_IDX_W'(pair_b_r);
          entry.col   = UNKNOWN_IDX_W'(pair_b_r);
        end
        SLOT_CROSS_B: begin
          entry.valid = first_row;
          entry.rhs   = 1'b1;
          entry.row   = UNKNOWN_IDX_W'(pair_b_r);
        end
        SLOT_DIAG_0: begin
          entry.valid = first_pair;
        end
        SLOT_CROSS_0: begin
          entry.valid = first_pair;
          entry.rhs   = 1'b1;
        end
        default: ;
      endcase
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
      pair_b_r <= HIN_IDX_W'(1);
    end else begin
      if (i_fill && i_problem != PROB_HIN && row_r < i_size) begin
        if (col_r == i_size) begin
          row_r <= row_r + UNKNOWN_CNT_W'(1);
          col_r <= row_r + UNKNOWN_CNT_W'(1);
        end else begin
          col_r <= col_r + UNKNOWN_CNT_W'(1);
        end
      end
      if (i_advance && i_problem == PROB_HIN) begin
        if (pair_b_r == HIN_LAST) begin
          pair_a_r <= pair_a_r + HIN_IDX_W'(1);
          pair_b_r <= pair_a_r + HIN_IDX_W'(2);
        end else begin
          pair_b_r <= pair_b_r + HIN_IDX_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operands of the filled slot
  // ---------------------------------------------------------------------------
  function automatic operand_t column_operand(
      input problem_e problem, input logic [UNKNOWN_IDX_W-1:0] column,
      input logic [HIN_IDX_W-1:0] pair_a, input logic [SEG_W-1:0] knot,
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
        result.index  = SEG_W'(HIN_IDX_W'(column) != pair_a);
        result.shift  = lane_shift;
      end
    endcase
    return result;
  endfunction

  logic     [SEG_W-1:0] row_knot;
  logic     [SEG_W-1:0] col_knot;
  operand_t             row_operand;
  operand_t             col_operand;

  assign row_knot = i_knot_of[entry.row];
  assign col_knot = i_knot_of[entry.col];

  assign row_operand = column_operand(
      i_problem, entry.row, pair_a_r, row_knot, i_knot_shift[row_knot], i_tap_shift, i_lane_shift
  );
  assign col_operand = column_operand(
      i_problem, entry.col, pair_a_r, col_knot, i_knot_shift[col_knot], i_tap_shift, i_lane_shift
  );

  // ---------------------------------------------------------------------------
  // Left operand units
  // ---------------------------------------------------------------------------
  // A row that starts in a pass starts with its diagonal entry, whose right
  // unit already forms the row's column, so later entries of the row take
  // their left operand from that unit. Only a row carried over from the
  // previous pass needs the carry unit, and a pass holds at most one.
  logic                         diag;
  logic                         diag_known;
  logic                         carry_needed;
  logic                         diag_valid_r;
  logic     [UNKNOWN_IDX_W-1:0] diag_row_r;
  logic     [   UNIT_IDX_W-1:0] diag_unit_r;
  logic                         carry_set_r;
  logic     [UNKNOWN_IDX_W-1:0] carry_row_r;
  operand_t                     carry_r;
  logic     [   UNIT_IDX_W-1:0] left_unit;

  assign diag = entry.valid && !entry.rhs && entry.row == entry.col;
  assign diag_known = i_slot != '0 && diag_valid_r && diag_row_r == entry.row;
  assign carry_needed = entry.valid && !diag && !diag_known;

  always_comb begin
    if (diag) begin
      left_unit = UNIT_IDX_W'(i_slot);
    end else if (diag_known) begin
      left_unit = diag_unit_r;
    end else begin
      left_unit = UNIT_IDX_W'(UNIT_CARRY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      diag_valid_r <= 1'b0;
      diag_row_r   <= '0;
      diag_unit_r  <= '0;
      carry_set_r  <= 1'b0;
      carry_row_r  <= '0;
      carry_r      <= '0;
    end else if (i_fill) begin
      if (diag) begin
        diag_valid_r <= 1'b1;
        diag_row_r   <= entry.row;
        diag_unit_r  <= UNIT_IDX_W'(i_slot);
      end else if (i_slot == '0) begin
        diag_valid_r <= 1'b0;
      end
      if (i_slot == '0) begin
        carry_set_r <= carry_needed;
      end else if (carry_needed) begin
        carry_set_r <= 1'b1;
      end
      if (carry_needed && (i_slot == '0 || !carry_set_r)) begin
        carry_row_r <= entry.row;
        carry_r     <= row_operand;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_init) begin
      slots_r <= '0;
    end else if (i_fill) begin
      slots_r[i_slot].valid     <= entry.valid;
      slots_r[i_slot].rhs       <= entry.rhs;
      slots_r[i_slot].row       <= entry.row;
      slots_r[i_slot].col       <= entry.col;
      slots_r[i_slot].left_unit <= left_unit;
      if (entry.rhs) begin
        slots_r[i_slot].right <= '{source: SRC_TARGET, index: '0, shift: i_target_shift};
      end else begin
        slots_r[i_slot].right <= col_operand;
      end
    end
  end

  assign o_slots = slots_r;
  assign o_carry = carry_r;
  assign o_lane_unknown[0] = pair_a_r;
  assign o_lane_unknown[1] = pair_b_r;

  // Read while the last slot of a pass is filled, so the entry going into that
  // slot counts as placed
  assign o_finished = (i_problem == PROB_HIN) ? (pair_a_r == HIN_LAST - HIN_IDX_W'(1))
      : (row_r >= i_size) || (row_r + UNKNOWN_CNT_W'(1) == i_size && col_r == i_size);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_a_r < pair_b_r);

  a_upper_triangle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill && entry.valid && !entry.rhs |-> entry.row <= entry.col);

  // One carried row per pass, so the carry unit serves every slot that needs it
  a_one_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fill && i_slot != '0 && carry_needed && carry_set_r |-> entry.row == carry_row_r);

  // The input-filter passes stop at the last pair
  a_last_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_advance && i_problem == PROB_HIN |-> pair_a_r < HIN_LAST - HIN_IDX_W'(1));
`endif

endmodule
