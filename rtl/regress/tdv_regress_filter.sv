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
  // Unit k forms the columns of slots 2c + k, c = 0 to 7, one after the
  // other, each over the eight taps. Step 8c + t takes tap t of column c in
  // both units.
  localparam int STEPS = COLUMNS * FIR_TAPS;
  localparam int SEQ_W = $clog2(STEPS);
  localparam int TAG_W = 1 + UNKNOWN_IDX_W + COL_W;
  localparam int AGE_W = TAP_IDX_W + 1;
  localparam int HISTORY_WORD_W = UNITS * $bits(clane_t);
  localparam int RAM_W = 96;
  localparam logic [COL_W:0] KNOT_REGION = (COL_W + 1)'(COLUMNS);

  localparam logic [FIR_TAPS-1:0] TAP_ONE = {{(FIR_TAPS - 1) {1'b0}}, 1'b1};

  typedef struct packed {
    logic                     valid;
    logic [UNKNOWN_IDX_W-1:0] unknown;
    logic [COL_W-1:0]         column;
  } tag_t;

  // ---------------------------------------------------------------------------
  // History store
  // ---------------------------------------------------------------------------
  // Word {c, a} holds the lane values of column c, both units side by side,
  // of the sample in slot a of a ring of 16. The knot problem keeps {a_hi,
  // a_lo} in region 8. A sample is written to the slot after the one in use
  // while the previous sample still reads its eight, and the slot moves on at
  // the start of its columns. The eight slots read and the one written never
  // meet, so no read and write of one address reach the macro together.
  logic [         SEG_W-1:0] stage_seg_r;
  logic [         SEG_W-1:0] seg_hist_r  [FIR_TAPS];
  logic [         AGE_W-1:0] slot_r;
  logic [      3*LANE_W-1:0] part_r;
  logic                      wr_en;
  logic [  ENTRY_ADDR_W-1:0] wr_addr;
  logic [HISTORY_WORD_W-1:0] wr_word;
  logic                      rd_en;
  logic [  ENTRY_ADDR_W-1:0] rd_addr;
  logic [         RAM_W-1:0] rd_data;
  logic [         AGE_W-1:0] next_slot;

  assign next_slot = slot_r + AGE_W'(1);

  always_ff @(posedge i_clk) begin
    if (i_a_valid) begin
      stage_seg_r <= i_seg;
    end
    if (i_d_valid) begin
      part_r[LANE_W*{i_d_unknown[0], i_d_quad}+:LANE_W] <= $unsigned(i_d_value);
    end
  end

  // Input-filter derivatives come as the I and Q parts of unknowns 2c and
  // 2c + 1 in turn, so the word is written with the last of the four
  always_comb begin
    wr_en   = 1'b0;
    wr_addr = ENTRY_ADDR_W'({KNOT_REGION, next_slot});
    wr_word = {i_a_hi, i_a_lo};
    if (i_a_valid) begin
      wr_en = 1'b1;
    end else if (i_d_valid && i_d_unknown[0] && i_d_quad) begin
      wr_en   = 1'b1;
      wr_addr = ENTRY_ADDR_W'({1'b0, i_d_unknown[HIN_IDX_W-1:1], next_slot});
      wr_word = {i_d_value, part_r};
    end
  end

  // The store is not cleared at a pass start. Records start at n = HISTORY,
  // so no lag from before the pass ever reaches one.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r <= '0;
    end else if (i_start) begin
      slot_r <= next_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      seg_hist_r[0] <= stage_seg_r;
      for (int t = 1; t < FIR_TAPS; t++) begin
        seg_hist_r[t] <= seg_hist_r[t-1];
      end
    end
  end

  tdv_ram_2p #(
      .DEPTH(ENTRY_DEPTH),
      .WIDTH(RAM_W)
  ) u_history (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rdata  (rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wdata  (RAM_W'(wr_word))
  );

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
  logic [FIR_TAPS-1:0] tap_hot_r;

  // The tap is also kept one-hot, so the tap selects below start at a
  // register and no decode sits ahead of their fanout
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
      tap_hot_r     <= TAP_ONE;
      stage_valid_r <= '0;
    end else begin
      stage_valid_r <= {stage_valid_r[LATENCY-1:1], i_start};
      step_r        <= step_nxt;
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
  // Lag read and tap selects
  // ---------------------------------------------------------------------------
  logic        [TAP_IDX_W-1:0] tap;
  logic        [    COL_W-1:0] column;
  logic        [      COL_W:0] region;
  logic signed [     COEF_W:0] tap_dc       [FIR_TAPS];
  logic signed [     COEF_W:0] tap_cd       [FIR_TAPS];
  logic                        lag_valid_r;
  logic                        lag_first_r;
  logic                        lag_last_r;
  logic        [    COL_W-1:0] lag_column_r;
  logic        [    SEG_W-1:0] lag_seg_r;
  logic signed [   COEF_W-1:0] lag_c_r;
  logic signed [     COEF_W:0] lag_dc_r;
  logic signed [     COEF_W:0] lag_cd_r;

  assign tap    = step_r[TAP_IDX_W-1:0];
  assign column = step_r[SEQ_W-1:TAP_IDX_W];
  assign region = (i_problem == PROB_KNOTS) ? KNOT_REGION : {1'b0, column};

  // Lag t of the sample in slot a is in slot a - t
  assign rd_en   = run_r;
  assign rd_addr = ENTRY_ADDR_W'({region, slot_r - AGE_W'(tap)});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      lag_valid_r <= 1'b0;
    end else begin
      lag_valid_r <= run_r;
    end
  end

  // The tap pairs come from the held bank, so they are formed ahead of the
  // tap select and only the select sits behind the step fanout
  always_comb begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      tap_dc[t] = (COEF_W + 1)'(i_h_out[t].q) - (COEF_W + 1)'(i_h_out[t].i);
      tap_cd[t] = (COEF_W + 1)'(i_h_out[t].i) + (COEF_W + 1)'(i_h_out[t].q);
    end
  end

  logic        [ SEG_W-1:0] lag_seg;
  logic signed [COEF_W-1:0] lag_c;
  logic signed [  COEF_W:0] lag_dc;
  logic signed [  COEF_W:0] lag_cd;

  always_comb begin
    lag_seg = '0;
    lag_c   = '0;
    lag_dc  = '0;
    lag_cd  = '0;
    for (int t = 0; t < FIR_TAPS; t++) begin
      if (tap_hot_r[t]) begin
        lag_seg = lag_seg | seg_hist_r[t];
        lag_c   = lag_c | i_h_out[t].i;
        lag_dc  = lag_dc | tap_dc[t];
        lag_cd  = lag_cd | tap_cd[t];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lag_first_r  <= tap == '0;
    lag_last_r   <= tap == TAP_IDX_W'(FIR_TAPS - 1);
    lag_column_r <= column;
    lag_seg_r    <= lag_seg;
    lag_c_r      <= lag_c;
    lag_dc_r     <= lag_dc;
    lag_cd_r     <= lag_cd;
  end

  // Read stage, while the store's data is registered
  logic                     read_valid_r;
  logic                     read_first_r;
  logic                     read_last_r;
  logic        [ COL_W-1:0] read_column_r;
  logic        [ SEG_W-1:0] read_seg_r;
  logic signed [COEF_W-1:0] read_c_r;
  logic signed [  COEF_W:0] read_dc_r;
  logic signed [  COEF_W:0] read_cd_r;
  clane_t                   read_lane     [UNITS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= lag_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read_first_r  <= lag_first_r;
    read_last_r   <= lag_last_r;
    read_column_r <= lag_column_r;
    read_seg_r    <= lag_seg_r;
    read_c_r      <= lag_c_r;
    read_dc_r     <= lag_dc_r;
    read_cd_r     <= lag_cd_r;
  end

  for (genvar k = 0; k < UNITS; k++) begin : g_lane_word
    assign read_lane[k] = rd_data[$bits(clane_t)*k+:$bits(clane_t)];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic [RAM_W-HISTORY_WORD_W-1:0] unused_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_rd_data = rd_data[RAM_W-1:HISTORY_WORD_W];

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
      op_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    op_first_r <= read_first_r;
    op_last_r  <= read_last_r;
    op_c_r     <= read_c_r;
    op_dc_r    <= read_dc_r;
    op_cd_r    <= read_cd_r;
  end

  for (genvar k = 0; k < UNITS; k++) begin : g_operand
    logic   [HIN_IDX_W-1:0] slot;
    logic   [    SEG_W-1:0] knot;
    clane_t                 x;

    assign slot = HIN_IDX_W'(UNITS * read_column_r) + HIN_IDX_W'(k);
    assign knot = slot_knot[slot];

    // A knot takes a_lo where it is the lower knot of the lagged sample and
    // a_hi where it is the upper one, never both
    always_comb begin
      if (i_problem != PROB_KNOTS) begin
        x = read_lane[k];
      end else if (read_seg_r == knot) begin
        x = read_lane[0];
      end else if (read_seg_r + SEG_W'(1) == knot) begin
        x = read_lane[1];
      end else begin
        x = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      op_x_r[k] <= x;
      op_ab_r[k] <= (LANE_W + 1)'(x.i) + (LANE_W + 1)'(x.q);
      op_tag_r[k].column <= read_column_r;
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
  a_one_hot_tap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_hot_r == TAP_ONE << tap);

  // The four parts of a derivative pair come in consecutive cycles, and its
  // word is written with the last
  a_parts_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      i_d_valid && {i_d_unknown[0], i_d_quad} != 2'd0 |-> $past(
      i_d_valid
  ) && $past(
      {i_d_unknown[0], i_d_quad}
  ) == {i_d_unknown[0], i_d_quad} - 2'd1);

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) !(i_a_valid && i_d_valid));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_start |-> !run_r);

  a_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_done |-> $past(
      o_wr_valid[UNITS-1], 2
  ));
`endif

endmodule
