// =============================================================================
// tdv_regress_filter.sv : knot and input-filter columns of one sample
// =============================================================================
module tdv_regress_filter
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
#(
    localparam int UNITS   = COLUMN_UNITS,
    localparam int COLUMNS = UNIT_COLUMNS,
    localparam int COL_W   = $clog2(COLUMNS),
    localparam int LATENCY = FILTER_LATENCY
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_abort,
    input  problem_e                        i_problem,
    input  ccoef_t      [     FIR_TAPS-1:0] i_h_out,
    input  logic        [    NUM_KNOTS-1:0] i_trained,
    input  logic        [      SHIFT_W-1:0] i_knot_shift[NUM_KNOTS],
    input  logic        [UNKNOWN_IDX_W-1:0] i_knot_rank [NUM_KNOTS],
    input  logic        [      SHIFT_W-1:0] i_lane_shift,
    input  logic                            i_a_valid,
    input  logic        [        SEG_W-1:0] i_seg,
    input  clane_t                          i_a_lo,
    input  clane_t                          i_a_hi,
    input  logic                            i_d_valid,
    input  logic        [    HIN_IDX_W-1:0] i_d_unknown,
    input  logic                            i_d_quad,
    input  logic signed [       LANE_W-1:0] i_d_value,
    input  logic                            i_start,
    output logic                            o_busy,
    output logic        [        UNITS-1:0] o_wr_valid,
    output logic        [        COL_W-1:0] o_wr_column [    UNITS],
    output rec_slot_t                       o_wr_data   [    UNITS],
    output logic                            o_done
);

  // ---------------------------------------------------------------------------
  // Widths and steps
  // ---------------------------------------------------------------------------
  // Unit k forms the columns of slots 8k to 8k + 7, one after the other, each
  // over the eight taps. Step 8c + t takes tap t of column c in every unit.
  localparam int STEPS = COLUMNS * FIR_TAPS;
  localparam int SEQ_W = $clog2(STEPS);
  localparam int TAG_W = 1 + UNKNOWN_IDX_W + COL_W;

  localparam logic [STEPS-1:0] STEP_ONE = {{(STEPS - 1) {1'b0}}, 1'b1};
  localparam logic [FIR_TAPS-1:0] TAP_ONE = {{(FIR_TAPS - 1) {1'b0}}, 1'b1};

  typedef struct packed {
    logic                     valid;
    logic [UNKNOWN_IDX_W-1:0] unknown;
    logic [COL_W-1:0]         column;
  } tag_t;

  // ---------------------------------------------------------------------------
  // Staging and history
  // ---------------------------------------------------------------------------
  // A sample's lane values are staged while the previous sample still reads
  // the history, and enter it together at the start of their own columns.
  // The history is packed, so synthesis keeps it in flip-flops and does not
  // infer a 5,376-bit memory from the lag reads.
  clane_t [HIN_UNKNOWNS-1:0]                   stage_r;
  logic   [       SEG_W-1:0]                   stage_seg_r;
  clane_t [    FIR_TAPS-1:0][HIN_UNKNOWNS-1:0] hist_r;
  logic   [       SEG_W-1:0]                   seg_hist_r  [FIR_TAPS];

  always_ff @(posedge i_clk) begin
    if (i_a_valid) begin
      stage_r[0]  <= i_a_lo;
      stage_r[1]  <= i_a_hi;
      stage_seg_r <= i_seg;
    end
    if (i_d_valid) begin
      if (i_d_quad) begin
        stage_r[i_d_unknown].q <= i_d_value;
      end else begin
        stage_r[i_d_unknown].i <= i_d_value;
      end
    end
  end

  // The history is not cleared at a pass start. Records start at n = HISTORY,
  // so no lag from before the pass ever reaches one.
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      seg_hist_r[0] <= stage_seg_r;
      hist_r[0]     <= stage_r;
      for (int t = 1; t < FIR_TAPS; t++) begin
        seg_hist_r[t] <= seg_hist_r[t-1];
        hist_r[t]     <= hist_r[t-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slot knots and primary slots
  // ---------------------------------------------------------------------------
  // Slot 2t names knot s(n - t) and slot 2t + 1 knot s(n - t) + 1. A slot is
  // primary where no lower slot names its knot.
  logic [       SEG_W-1:0] slot_knot [HIN_UNKNOWNS];
  logic [HIN_UNKNOWNS-1:0] primary;
  logic [HIN_UNKNOWNS-1:0] primary_r;

  always_comb begin
    for (int i = 0; i < HIN_UNKNOWNS; i++) begin
      slot_knot[i] = seg_hist_r[i/2] + SEG_W'(i[0]);
    end
    for (int i = 0; i < HIN_UNKNOWNS; i++) begin
      primary[i] = 1'b1;
      for (int l = 0; l < i; l++) begin
        if (slot_knot[l] == slot_knot[i]) begin
          primary[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    primary_r <= primary;
  end

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  logic                run_r;
  logic [   SEQ_W-1:0] step_r;
  logic [   LATENCY:1] stage_valid_r;
  logic [   SEQ_W-1:0] step_nxt;
  logic [   STEPS-1:0] step_hot_r;
  logic [FIR_TAPS-1:0] tap_hot_r;

  // The step is also kept one-hot, so the lag selects below start at a
  // register and no decode sits ahead of their wide fanout
  always_comb begin
    step_nxt = step_r;
    if (i_start) begin
      step_nxt = '0;
    end else if (run_r) begin
      step_nxt = step_r + SEQ_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      run_r         <= 1'b0;
      step_r        <= '0;
      step_hot_r    <= STEP_ONE;
      tap_hot_r     <= TAP_ONE;
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LATENCY-1:1], i_start};
      step_r        <= step_nxt;
      step_hot_r    <= STEP_ONE << step_nxt;
      tap_hot_r     <= TAP_ONE << step_nxt[TAP_IDX_W-1:0];
      if (i_start) begin
        run_r <= 1'b1;
      end else if (run_r && step_r == SEQ_W'(STEPS - 1)) begin
        run_r <= 1'b0;
      end
    end
  end

  assign o_busy = run_r || (|stage_valid_r);
  assign o_done = stage_valid_r[LATENCY];

  // ---------------------------------------------------------------------------
  // Lag select, shared by the units
  // ---------------------------------------------------------------------------
  logic        [TAP_IDX_W-1:0] tap;
  logic        [    COL_W-1:0] column;
  logic                        lag_valid_r;
  logic                        lag_first_r;
  logic                        lag_last_r;
  logic        [    COL_W-1:0] lag_column_r;
  logic        [    SEG_W-1:0] lag_seg_r;
  clane_t                      lag_lo_r;
  clane_t                      lag_hi_r;
  clane_t                      lag_pick_r   [   UNITS];
  logic signed [     COEF_W:0] tap_dc       [FIR_TAPS];
  logic signed [     COEF_W:0] tap_cd       [FIR_TAPS];
  logic signed [   COEF_W-1:0] lag_c_r;
  logic signed [     COEF_W:0] lag_dc_r;
  logic signed [     COEF_W:0] lag_cd_r;

  assign tap    = step_r[TAP_IDX_W-1:0];
  assign column = step_r[SEQ_W-1:TAP_IDX_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      lag_valid_r <= 1'b0;
    end else begin
      lag_valid_r <= run_r;
    end
  end

  // The tap pairs come from the held bank, so they are formed ahead of the
  // tap select and only the select sits behind the wide step fanout
  always_comb begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      tap_dc[t] = (COEF_W + 1)'(i_h_out[t].q) - (COEF_W + 1)'(i_h_out[t].i);
      tap_cd[t] = (COEF_W + 1)'(i_h_out[t].i) + (COEF_W + 1)'(i_h_out[t].q);
    end
  end

  // One-hot selects
  logic        [ SEG_W-1:0] lag_seg;
  clane_t                   lag_lo;
  clane_t                   lag_hi;
  clane_t                   lag_pick[UNITS];
  logic signed [COEF_W-1:0] lag_c;
  logic signed [  COEF_W:0] lag_dc;
  logic signed [  COEF_W:0] lag_cd;

  always_comb begin
    lag_seg = '0;
    lag_lo  = '0;
    lag_hi  = '0;
    lag_c   = '0;
    lag_dc  = '0;
    lag_cd  = '0;
    for (int t = 0; t < FIR_TAPS; t++) begin
      if (tap_hot_r[t]) begin
        lag_seg = lag_seg | seg_hist_r[t];
        lag_lo  = lag_lo | hist_r[t][0];
        lag_hi  = lag_hi | hist_r[t][1];
        lag_c   = lag_c | i_h_out[t].i;
        lag_dc  = lag_dc | tap_dc[t];
        lag_cd  = lag_cd | tap_cd[t];
      end
    end
    for (int k = 0; k < UNITS; k++) begin
      lag_pick[k] = '0;
      for (int s = 0; s < STEPS; s++) begin
        if (step_hot_r[s]) begin
          lag_pick[k] = lag_pick[k] | hist_r[s%FIR_TAPS][COLUMNS*k+s/FIR_TAPS];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lag_first_r  <= tap == '0;
    lag_last_r   <= tap == TAP_IDX_W'(FIR_TAPS - 1);
    lag_column_r <= column;
    lag_seg_r    <= lag_seg;
    lag_lo_r     <= lag_lo;
    lag_hi_r     <= lag_hi;
    lag_pick_r   <= lag_pick;
    lag_c_r      <= lag_c;
    lag_dc_r     <= lag_dc;
    lag_cd_r     <= lag_cd;
  end

  // ---------------------------------------------------------------------------
  // Unit operands
  // ---------------------------------------------------------------------------
  logic                      op_valid_r;
  logic                      op_first_r;
  logic                      op_last_r;
  logic signed [ COEF_W-1:0] op_c_r;
  logic signed [   COEF_W:0] op_dc_r;
  logic signed [   COEF_W:0] op_cd_r;
  clane_t                    op_x_r     [UNITS];
  logic signed [   LANE_W:0] op_ab_r    [UNITS];
  logic        [SHIFT_W-1:0] op_shift_r [UNITS];
  tag_t                      op_tag_r   [UNITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      op_valid_r <= 1'b0;
    end else begin
      op_valid_r <= lag_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    op_first_r <= lag_first_r;
    op_last_r  <= lag_last_r;
    op_c_r     <= lag_c_r;
    op_dc_r    <= lag_dc_r;
    op_cd_r    <= lag_cd_r;
  end

  for (genvar k = 0; k < UNITS; k++) begin : g_operand
    logic   [HIN_IDX_W-1:0] slot;
    logic   [    SEG_W-1:0] knot;
    clane_t                 x;

    assign slot = HIN_IDX_W'(COLUMNS * k) + HIN_IDX_W'(lag_column_r);
    assign knot = slot_knot[slot];

    // A knot takes a_lo where it is the lower knot of the lagged sample and
    // a_hi where it is the upper one, never both
    always_comb begin
      if (i_problem != PROB_KNOTS) begin
        x = lag_pick_r[k];
      end else if (lag_seg_r == knot) begin
        x = lag_lo_r;
      end else if (lag_seg_r + SEG_W'(1) == knot) begin
        x = lag_hi_r;
      end else begin
        x = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      op_x_r[k] <= x;
      op_ab_r[k] <= (LANE_W + 1)'(x.i) + (LANE_W + 1)'(x.q);
      op_tag_r[k].column <= lag_column_r;
      if (i_problem == PROB_KNOTS) begin
        op_shift_r[k]       <= i_knot_shift[knot];
        op_tag_r[k].valid   <= primary_r[slot] && i_trained[knot];
        op_tag_r[k].unknown <= i_knot_rank[knot];
      end else begin
        op_shift_r[k]       <= i_lane_shift;
        op_tag_r[k].valid   <= 1'b1;
        op_tag_r[k].unknown <= UNKNOWN_IDX_W'(slot);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Column units
  // ---------------------------------------------------------------------------
  for (genvar k = 0; k < UNITS; k++) begin : g_unit
    logic                            column_valid;
    logic signed [        RAW_W-1:0] column_i;
    logic signed [        RAW_W-1:0] column_q;
    logic        [SHIFT_W+TAG_W-1:0] column_tag;
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [COEF_W+LANE_W+1:0] unused_k2;
    logic signed [COEF_W+LANE_W+1:0] unused_k3;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                            unit_valid;
    cmant_t                          unit_mant;
    tag_t                            unit_tag;

    tdv_regress_tap #(
        .A_W  (LANE_W),
        .SUM_W(RAW_W),
        .TAG_W(SHIFT_W + TAG_W)
    ) u_tap (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_abort(i_abort),
        .i_valid(op_valid_r),
        .i_first(op_first_r),
        .i_last (op_last_r),
        .i_a    (op_x_r[k].i),
        .i_b    (op_x_r[k].q),
        .i_ab   (op_ab_r[k]),
        .i_c    (op_c_r),
        .i_dc   (op_dc_r),
        .i_cd   (op_cd_r),
        .i_tag  ({op_shift_r[k], op_tag_r[k]}),
        .o_k2   (unused_k2),
        .o_k3   (unused_k3),
        .o_valid(column_valid),
        .o_sum_i(column_i),
        .o_sum_q(column_q),
        .o_tag  (column_tag)
    );

    tdv_regress_round #(
        .TAG_W(TAG_W)
    ) u_round (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_abort  (i_abort),
        .i_valid  (column_valid),
        .i_value_i(column_i),
        .i_value_q(column_q),
        .i_shift  (column_tag[TAG_W+:SHIFT_W]),
        .i_tag    (column_tag[TAG_W-1:0]),
        .o_valid  (unit_valid),
        .o_mant   (unit_mant),
        .o_tag    (unit_tag)
    );

    assign o_wr_valid[k]        = unit_valid;
    assign o_wr_column[k]       = unit_tag.column;
    assign o_wr_data[k].valid   = unit_tag.valid;
    assign o_wr_data[k].unknown = unit_tag.unknown;
    assign o_wr_data[k].mant    = unit_mant;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_hot_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_hot_r == STEP_ONE << step_r && tap_hot_r == TAP_ONE << tap);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_start |-> !run_r);

  a_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_done |-> $past(
      o_wr_valid[UNITS-1], 2
  ));
`endif

endmodule
