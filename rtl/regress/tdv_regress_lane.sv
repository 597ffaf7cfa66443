// =============================================================================
// tdv_regress_lane.sv : accumulation lane with its own entry store
// =============================================================================
module tdv_regress_lane
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_abort,
    input  problem_e                     i_problem,
    input  logic                         i_clear,
    output logic                         o_clear_done,
    input  logic                         i_rec_valid,
    input  rec_slot_t                    i_rec_slot  [REC_SLOTS],
    input  cmant_t                       i_rec_target,
    output logic                         o_idle,
    input  logic                         i_load_rd,
    input  logic      [ENTRY_ADDR_W-1:0] i_load_addr,
    output centry_t                      o_load_data
);

  localparam int MULTS = 4;
  localparam int FORWARDS = RMW_DEPTH - 1;

  // ---------------------------------------------------------------------------
  // Step sequence
  // ---------------------------------------------------------------------------
  // The problem is held from start to done, and a walk starts long after the
  // start, so the lane keeps its own registered copy of the decode. It drives
  // every operand and sum select of the lane.
  logic                    real_pairs;
  logic [SLOT_COUNT_W-1:0] slots;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      real_pairs <= 1'b0;
      slots      <= SLOT_COUNT_W'(unsigned'(REC_SLOTS));
    end else begin
      real_pairs <= i_problem == PROB_HIN;
      slots      <= (i_problem == PROB_HOUT) ? SLOT_COUNT_W'(unsigned'(HOUT_SLOTS))
          : SLOT_COUNT_W'(unsigned'(REC_SLOTS));
    end
  end

  // ---------------------------------------------------------------------------
  // Record and walk
  // ---------------------------------------------------------------------------
  rec_slot_t                    rec_slot_r   [REC_SLOTS];
  cmant_t                       rec_target_r;
  logic                         walk_r;
  step_t                        step_r;
  logic      [ENTRY_ADDR_W-1:0] pair_r;
  step_t                        step_b;
  logic                         walk_last;

  assign step_b = next_step(step_r, slots);
  assign walk_last = real_pairs ? last_step(
      step_b.row, step_b.rhs, slots
  ) : last_step(
      step_r.row, step_r.rhs, slots
  );

  always_ff @(posedge i_clk) begin
    if (i_rec_valid) begin
      rec_slot_r   <= i_rec_slot;
      rec_target_r <= i_rec_target;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r <= 1'b0;
      step_r <= '0;
      pair_r <= '0;
    end else if (i_abort) begin
      walk_r <= 1'b0;
    end else if (i_rec_valid) begin
      walk_r <= 1'b1;
      step_r <= '0;
      pair_r <= '0;
    end else if (walk_r) begin
      walk_r <= !walk_last;
      step_r <= real_pairs ? next_step(step_b, slots) : step_b;
      pair_r <= pair_r + ENTRY_ADDR_W'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Operands and address
  // ---------------------------------------------------------------------------
  rec_slot_t                       row_a;
  rec_slot_t                       col_a;
  logic                            row_b_valid;
  logic                            col_b_valid;
  cmant_t                          row_b_mant;
  cmant_t                          col_b_mant;
  cmant_t                          right_a;
  cmant_t                          right_b;
  logic                            valid_a;
  logic                            valid_b;
  logic                            swap;
  cmant_t                          left;
  cmant_t                          right;
  logic        [UNKNOWN_IDX_W-1:0] entry_row;
  logic        [UNKNOWN_IDX_W-1:0] entry_col;
  logic        [ ENTRY_ADDR_W-1:0] issue_addr;
  logic signed [       MANT_W-1:0] issue_x     [MULTS];
  logic signed [       MANT_W-1:0] issue_y     [MULTS];

  assign row_a       = rec_slot_r[step_r.row];
  assign col_a       = rec_slot_r[step_r.col];
  assign row_b_valid = rec_slot_r[step_b.row].valid;
  assign col_b_valid = rec_slot_r[step_b.col].valid;
  assign row_b_mant  = rec_slot_r[step_b.row].mant;
  assign col_b_mant  = rec_slot_r[step_b.col].mant;
  assign right_a     = step_r.rhs ? rec_target_r : col_a.mant;
  assign right_b     = step_b.rhs ? rec_target_r : col_b_mant;
  assign valid_a     = row_a.valid && (step_r.rhs || col_a.valid);
  assign valid_b     = row_b_valid && (step_b.rhs || col_b_valid);

  // Hermitian swap, so that every Gram step lands on row at most column
  assign swap        = !step_r.rhs && row_a.unknown > col_a.unknown;
  assign left        = swap ? col_a.mant : row_a.mant;
  assign right       = swap ? row_a.mant : right_a;
  assign entry_row   = swap ? col_a.unknown : row_a.unknown;
  assign entry_col   = swap ? row_a.unknown : col_a.unknown;

  always_comb begin
    if (real_pairs) begin
      issue_addr = pair_r;
    end else if (step_r.rhs) begin
      issue_addr = ENTRY_ADDR_W'(RHS_BASE) + ENTRY_ADDR_W'(row_a.unknown);
    end else begin
      issue_addr = TRIANGLE[entry_col] + ENTRY_ADDR_W'(entry_row);
    end
  end

  // A complex step takes all four products. An input-filter word takes the
  // real part of two steps, two products each.
  assign issue_x[0] = left.i;
  assign issue_y[0] = right.i;
  assign issue_x[1] = left.q;
  assign issue_y[1] = right.q;
  assign issue_x[2] = real_pairs ? row_b_mant.i : left.i;
  assign issue_y[2] = real_pairs ? right_b.i : right.q;
  assign issue_x[3] = real_pairs ? row_b_mant.q : left.q;
  assign issue_y[3] = real_pairs ? right_b.q : right.i;

  // ---------------------------------------------------------------------------
  // Read stage
  // ---------------------------------------------------------------------------
  logic                           rd_valid_r;
  logic        [ENTRY_ADDR_W-1:0] rd_addr_r;
  logic signed [      MANT_W-1:0] mul_x_r     [MULTS];
  logic signed [      MANT_W-1:0] mul_y_r     [MULTS];
  logic        [    FORWARDS-1:0] rd_match;
  logic                           ram_rd_en;
  logic        [ENTRY_ADDR_W-1:0] ram_rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= walk_r && valid_a && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_addr_r <= issue_addr;
    mul_x_r   <= issue_x;
    mul_y_r   <= issue_y;
  end

  // ---------------------------------------------------------------------------
  // Multiply stage
  // ---------------------------------------------------------------------------
  logic                           mul_valid_r;
  logic        [ENTRY_ADDR_W-1:0] mul_addr_r;
  logic        [    FORWARDS-1:0] mul_match_r;
  logic signed [   PRODUCT_W-1:0] product_r   [MULTS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_valid_r <= 1'b0;
    end else begin
      mul_valid_r <= rd_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    mul_addr_r  <= rd_addr_r;
    mul_match_r <= rd_match;
    for (int k = 0; k < MULTS; k++) begin
      product_r[k] <= mul_x_r[k] * mul_y_r[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Pair sum stage
  // ---------------------------------------------------------------------------
  logic                           add_valid_r;
  logic        [ENTRY_ADDR_W-1:0] add_addr_r;
  logic        [    FORWARDS-1:0] add_match_r;
  logic signed [  PAIR_SUM_W-1:0] pair_i_r;
  logic signed [  PAIR_SUM_W-1:0] pair_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      add_valid_r <= 1'b0;
    end else begin
      add_valid_r <= mul_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    add_addr_r  <= mul_addr_r;
    add_match_r <= mul_match_r;
    pair_i_r    <= PAIR_SUM_W'(product_r[0]) + PAIR_SUM_W'(product_r[1]);
    if (real_pairs) begin
      pair_q_r <= PAIR_SUM_W'(product_r[2]) + PAIR_SUM_W'(product_r[3]);
    end else begin
      pair_q_r <= PAIR_SUM_W'(product_r[2]) - PAIR_SUM_W'(product_r[3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulate stage
  // ---------------------------------------------------------------------------
  // The entry comes from the newest step still between its read and its
  // write, and from the macro only when there is none.
  centry_t                    ram_rdata;
  centry_t                    entry_old;
  logic                       wr_valid_r;
  logic    [ENTRY_ADDR_W-1:0] wr_addr_r;
  centry_t                    wr_data_r;
  centry_t                    retired_r  [FORWARDS-1];

  always_comb begin
    if (add_match_r[0]) begin
      entry_old = wr_data_r;
    end else if (add_match_r[1]) begin
      entry_old = retired_r[0];
    end else if (add_match_r[2]) begin
      entry_old = retired_r[1];
    end else begin
      entry_old = ram_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= add_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_addr_r    <= add_addr_r;
    wr_data_r.i  <= entry_old.i + GRAM_W'(pair_i_r);
    wr_data_r.q  <= entry_old.q + GRAM_W'(pair_q_r);
    retired_r[0] <= wr_data_r;
    retired_r[1] <= retired_r[0];
  end

  // Steps one, two and three cycles ahead of the read are at the multiply,
  // pair sum and write stages
  assign rd_match[0] = rd_valid_r && mul_valid_r && mul_addr_r == rd_addr_r;
  assign rd_match[1] = rd_valid_r && add_valid_r && add_addr_r == rd_addr_r;
  assign rd_match[2] = rd_valid_r && wr_valid_r && wr_addr_r == rd_addr_r;

  // ---------------------------------------------------------------------------
  // Clear
  // ---------------------------------------------------------------------------
  logic                    clear_r;
  logic                    clear_done_r;
  logic [ENTRY_ADDR_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r      <= 1'b0;
      clear_done_r <= 1'b0;
      clear_addr_r <= '0;
    end else if (i_abort) begin
      clear_r      <= 1'b0;
      clear_done_r <= 1'b0;
    end else if (i_clear) begin
      clear_r      <= 1'b1;
      clear_done_r <= 1'b0;
      clear_addr_r <= '0;
    end else if (clear_r) begin
      clear_addr_r <= clear_addr_r + ENTRY_ADDR_W'(1);
      if (clear_addr_r == ENTRY_ADDR_W'(ENTRY_WORDS - 1)) begin
        clear_r      <= 1'b0;
        clear_done_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry store
  // ---------------------------------------------------------------------------
  // The read port is the lane's own while it walks and the load's after the
  // pass. A step with a newer copy in flight does not read.
  logic                       ram_wr_en;
  logic    [ENTRY_ADDR_W-1:0] ram_wr_addr;
  centry_t                    ram_wdata;

  assign ram_rd_en   = (rd_valid_r && rd_match == '0) || i_load_rd;
  assign ram_rd_addr = i_load_rd ? i_load_addr : rd_addr_r;
  assign ram_wr_en   = wr_valid_r || clear_r;
  assign ram_wr_addr = clear_r ? clear_addr_r : wr_addr_r;
  assign ram_wdata   = clear_r ? '0 : wr_data_r;

  tdv_ram_2p #(
      .DEPTH(ENTRY_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_store (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rdata  (ram_rdata),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wdata  (ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // Idle
  // ---------------------------------------------------------------------------
  // The lane counts busy until every cycle of the walk has passed the write
  // stage, valid step or not, so the drain time does not depend on the data.
  logic [RMW_DEPTH-1:0] flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_r <= '0;
    end else if (i_abort) begin
      flight_r <= '0;
    end else begin
      flight_r <= {flight_r[RMW_DEPTH-2:0], walk_r};
    end
  end

  assign o_load_data  = ram_rdata;
  assign o_clear_done = clear_done_r;
  assign o_idle       = !i_rec_valid && !walk_r && flight_r == '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A record comes only once the walk of the one before is in its last cycle
  a_record_after_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_valid |-> !walk_r || walk_last);

  a_hin_every_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_r && real_pairs |-> valid_a && valid_b);

  a_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_valid_r |-> int'(rd_addr_r) < ENTRY_WORDS);

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_r |-> !walk_r && !wr_valid_r && !i_rec_valid);

  a_idle_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_idle |-> !rd_valid_r && !mul_valid_r && !add_valid_r && !wr_valid_r);

  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_rd |-> !rd_valid_r && !walk_r);

  a_gram_upper :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walk_r && valid_a && !real_pairs && !step_r.rhs |-> entry_row <= entry_col);
`endif

endmodule
