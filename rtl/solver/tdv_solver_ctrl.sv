// =============================================================================
// tdv_solver_ctrl.sv : factor and substitution sequencing, operand gather
// =============================================================================
module tdv_solver_ctrl
  import tdv_adapt_pkg::*;
  import tdv_solver_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic                            i_abort,
    input  logic        [UNKNOWN_CNT_W-1:0] i_size,
    input  logic        [      PIVOT_W-1:0] i_pivot_min,
    output logic                            o_busy,
    output logic                            o_done,
    output logic                            o_reject,
    // Tikhonov preparation
    output logic                            o_prep_start,
    input  logic                            i_prep_wr_valid,
    input  logic        [UNKNOWN_IDX_W-1:0] i_prep_wr_index,
    input  acc_t                            i_prep_wr_diag,
    input  logic signed [      SCALE_W-1:0] i_prep_wr_scale,
    input  logic                            i_prep_done,
    input  logic                            i_prep_bad,
    // Matrix store, read only while busy
    output logic                            o_m_rd_en,
    output logic        [   RAM_ADDR_W-1:0] o_m_rd_addr,
    input  cgram_t                          i_m_rd_data,
    // Factor store
    output logic                            o_l_en,
    output logic                            o_l_wr,
    output logic        [   RAM_ADDR_W-1:0] o_l_addr,
    output cmant_t                          o_l_wdata,
    input  cmant_t                          i_l_rdata,
    // Multiply-accumulate pipeline
    output logic                            o_mac_valid,
    output cmant_t                          o_mac_a,
    output cmant_t                          o_mac_b,
    output cacc_t                           o_mac_init,
    output term_tag_t                       o_mac_tag,
    // Pivots
    input  logic                            i_pivot_valid,
    input  logic                            i_pivot_bad,
    input  rfloat_t                         i_pivot_recip,
    input  logic        [       NORM_W-1:0] i_pivot_norm,
    input  exp_t                            i_pivot_norm_exp,
    // Scaled results
    input  logic                            i_scale_valid,
    input  solver_op_e                      i_scale_op,
    input  logic        [UNKNOWN_IDX_W-1:0] i_scale_row,
    input  cmant_t                          i_scale_fixed,
    input  cfloat_t                         i_scale_float,
    // Solution commit
    output logic                            o_sol_wr,
    output logic        [UNKNOWN_IDX_W-1:0] o_sol_wr_index,
    output csolution_t                      o_sol_wr_data
);

  localparam int OUTSTANDING_W = 7;
  localparam int CHECK_WAIT = PIVOT_W + 1;
  localparam int CHECK_W = 6;
  localparam int GATHER_DELAY = 3;
  localparam int STORE_LATENCY = 2;
  localparam int SAT_SHIFT = 127;

  typedef logic [UNKNOWN_IDX_W-1:0] index_t;
  typedef logic signed [SCALE_W-1:0] scale_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  solver_state_e                     state_r;
  index_t                            last_index_r;
  index_t                            col_r;
  index_t                            row_r;
  index_t                            term_r;
  logic                              reject_r;
  logic                              done_r;
  logic        [OUTSTANDING_W-1:0]   outstanding_r;
  logic        [      CHECK_W-1:0]   check_count_r;
  exp_t                              row_exp_r;
  exp_t                              run_max_r;

  // ---------------------------------------------------------------------------
  // Working arrays
  // ---------------------------------------------------------------------------
  // The regularized diagonal and the pivot reciprocals are kept in the factor
  // store past the strict lower triangle, and only the vector stays in flops.
  scale_t                            scale_r    [MAX_UNKNOWNS];
  cfloat_t                           vec_r      [MAX_UNKNOWNS];
  acc_t                              col_diag_r;
  scale_t                            col_scale_r;
  rfloat_t                           col_recip_r;
  rfloat_t                           row_recip_r;
  cmant_t                            row_mant_r;
  exp_t                              row_vec_exp_r;

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------
  logic   stall;
  logic   issuing;
  logic   fire;
  issue_t issue_r[GATHER_DELAY];
  logic   gap;
  issue_t issue;
  index_t term_first;
  index_t term_final;
  logic   single_zero;

  // A factor write is registered and then waits while the store is read, for
  // at most two cycles, so it never holds back an issue. The last flag of the
  // read stage is used at the gather stage only.
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t                  read;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    main_read;
  logic                    row_read;
  logic                    prep_write;
  logic                    recip_write;
  logic                    diag_read;
  logic                    recip_read;
  logic                    write_req;
  logic                    pend_r;
  logic [RAM_ADDR_W-1:0]   pend_addr_r;
  cmant_t                  pend_data_r;

  assign read      = issue_r[0];
  assign main_read = read.valid && !read.zero;
  assign row_read  = fire && (issue.op == OP_COLUMN) && !single_zero;
  assign write_req = i_scale_valid && (i_scale_op == OP_COLUMN);
  assign stall     = pend_r && !main_read && !row_read;

  // Diagonal and reciprocal accesses fall where no factor entry is in flight:
  // preparation, the pivot wait, the first diagonal term and a row start.
  assign prep_write  = (state_r == ST_PREP) && i_prep_wr_valid;
  assign recip_write = (state_r == ST_PIVOT) && i_pivot_valid;
  assign diag_read   = fire && (issue.op == OP_DIAG) && issue.first;
  assign recip_read  = (state_r == ST_FWD_START) || (state_r == ST_BACK_START);

  // Diagonal and reciprocal words fill the low half of a factor entry.
  function automatic cmant_t store_word(input logic [RAM_W-1:0] value);
    return cmant_t'({(2 * MANT_W - RAM_W)'(0), value});
  endfunction

  // The upper half of a factor entry is padding in these words.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*MANT_W-1:0] l_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign l_word = i_l_rdata;

  always_comb begin
    issuing     = 1'b0;
    term_first  = '0;
    term_final  = '0;
    single_zero = 1'b0;
    issue       = '0;
    case (state_r)
      ST_RHS: begin
        issuing     = 1'b1;
        single_zero = 1'b1;
        issue.op    = OP_RHS;
      end
      ST_DIAG: begin
        issuing     = 1'b1;
        single_zero = (col_r == '0);
        term_final  = col_r - 1'b1;
        issue.op    = OP_DIAG;
      end
      ST_COLUMN: begin
        issuing     = 1'b1;
        single_zero = (col_r == '0);
        term_final  = col_r - 1'b1;
        issue.op    = OP_COLUMN;
      end
      ST_FWD: begin
        issuing     = 1'b1;
        single_zero = (row_r == '0);
        term_final  = row_r - 1'b1;
        issue.op    = OP_FWD;
      end
      ST_BACK: begin
        issuing     = 1'b1;
        single_zero = (row_r == last_index_r);
        term_first  = row_r + 1'b1;
        term_final  = last_index_r;
        issue.op    = OP_BACK;
      end
      default: ;
    endcase
    if (single_zero) begin
      term_first = term_r;
      term_final = term_r;
    end
    fire        = issuing && !gap;
    issue.valid = fire;
    issue.row   = row_r;
    issue.term  = term_r;
    issue.first = (term_r == term_first);
    issue.last  = (term_r == term_final);
    issue.zero  = single_zero;
  end

  // Store reads one cycle after issue. A column term also reads row j of L
  // in its issue cycle, which the gap after every issue leaves free.
  always_comb begin
    o_m_rd_en   = 1'b0;
    o_m_rd_addr = '0;
    o_l_en      = 1'b0;
    o_l_wr      = 1'b0;
    o_l_addr    = '0;
    o_l_wdata   = pend_data_r;
    if (read.valid && read.op == OP_RHS) begin
      o_m_rd_en   = 1'b1;
      o_m_rd_addr = RAM_ADDR_W'(RHS_BASE) + RAM_ADDR_W'(read.row);
    end else if (read.valid && read.op == OP_COLUMN) begin
      o_m_rd_en   = read.first;
      o_m_rd_addr = upper_base(read.row) + RAM_ADDR_W'(col_r);
    end
    if (stall) begin
      o_l_en   = 1'b1;
      o_l_wr   = 1'b1;
      o_l_addr = pend_addr_r;
    end else if (main_read) begin
      o_l_en = 1'b1;
      case (read.op)
        OP_DIAG: o_l_addr = lower_base(col_r) + RAM_ADDR_W'(read.term);
        OP_BACK: o_l_addr = lower_base(read.term) + RAM_ADDR_W'(read.row);
        default: o_l_addr = lower_base(read.row) + RAM_ADDR_W'(read.term);
      endcase
    end else if (row_read) begin
      o_l_en   = 1'b1;
      o_l_addr = lower_base(col_r) + RAM_ADDR_W'(term_r);
    end else if (prep_write) begin
      o_l_en    = 1'b1;
      o_l_wr    = 1'b1;
      o_l_addr  = RAM_ADDR_W'(DIAG_BASE) + RAM_ADDR_W'(i_prep_wr_index);
      o_l_wdata = store_word(unsigned'(i_prep_wr_diag));
    end else if (recip_write) begin
      o_l_en    = 1'b1;
      o_l_wr    = 1'b1;
      o_l_addr  = RAM_ADDR_W'(RECIP_BASE) + RAM_ADDR_W'(col_r);
      o_l_wdata = store_word(RAM_W'(i_pivot_recip));
    end else if (diag_read) begin
      o_l_en   = 1'b1;
      o_l_addr = RAM_ADDR_W'(DIAG_BASE) + RAM_ADDR_W'(col_r);
    end else if (recip_read) begin
      o_l_en   = 1'b1;
      o_l_addr = RAM_ADDR_W'(RECIP_BASE) + RAM_ADDR_W'(row_r);
    end
  end

  // Diagonal and reciprocal read data, taken as it leaves the store
  logic [STORE_LATENCY-1:0] diag_wait_r;
  logic [STORE_LATENCY-1:0] recip_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      diag_wait_r  <= '0;
      recip_wait_r <= '0;
    end else begin
      diag_wait_r  <= {diag_wait_r[STORE_LATENCY-2:0], diag_read};
      recip_wait_r <= {recip_wait_r[STORE_LATENCY-2:0], recip_read};
    end
  end

  always_ff @(posedge i_clk) begin
    if (diag_wait_r[STORE_LATENCY-1]) col_diag_r <= acc_t'(l_word[ACC_W-1:0]);
    if (recip_wait_r[STORE_LATENCY-1]) row_recip_r <= rfloat_t'(l_word[$bits(rfloat_t)-1:0]);
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  logic   check_reject;
  logic   commit_busy;
  logic   pipe_empty;
  logic   size_ok;

  assign pipe_empty = (outstanding_r == '0);
  assign size_ok    = (i_size != '0) && (i_size <= UNKNOWN_CNT_W'(MAX_UNKNOWNS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      last_index_r <= '0;
      col_r        <= '0;
      row_r        <= '0;
      term_r       <= '0;
      reject_r     <= 1'b0;
      done_r       <= 1'b0;
      check_count_r <= '0;
    end else if (i_abort) begin
      state_r <= ST_IDLE;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            reject_r     <= !size_ok;
            state_r      <= size_ok ? ST_PREP : ST_DONE;
            last_index_r <= index_t'(i_size - 1'b1);
          end
        end
        ST_PREP: begin
          if (i_prep_done) begin
            reject_r <= i_prep_bad;
            state_r  <= i_prep_bad ? ST_DONE : ST_RHS;
            row_r    <= '0;
            term_r   <= '0;
          end
        end
        ST_RHS: begin
          if (fire) begin
            row_r <= row_r + 1'b1;
            if (row_r == last_index_r) begin
              state_r <= ST_DIAG;
              col_r   <= '0;
              term_r  <= '0;
            end
          end
        end
        ST_DIAG: begin
          if (fire) begin
            term_r <= term_r + 1'b1;
            if (issue.last) state_r <= ST_PIVOT;
          end
        end
        ST_PIVOT: begin
          if (i_pivot_valid) begin
            if (i_pivot_bad) begin
              reject_r <= 1'b1;
              state_r  <= ST_DONE;
            end else if (col_r == last_index_r) begin
              state_r <= ST_DRAIN;
            end else begin
              state_r <= ST_COLUMN;
              row_r   <= col_r + 1'b1;
              term_r  <= '0;
            end
          end
        end
        ST_COLUMN: begin
          if (fire) begin
            if (issue.last) begin
              term_r <= '0;
              row_r  <= row_r + 1'b1;
              if (row_r == last_index_r) state_r <= ST_DRAIN;
            end else begin
              term_r <= term_r + 1'b1;
            end
          end
        end
        ST_DRAIN: begin
          if (pipe_empty) begin
            term_r <= '0;
            if (col_r == last_index_r) begin
              state_r <= ST_FWD_START;
              row_r   <= '0;
            end else begin
              state_r <= ST_DIAG;
              col_r   <= col_r + 1'b1;
            end
          end
        end
        ST_FWD_START: begin
          state_r <= ST_FWD;
          term_r  <= '0;
        end
        ST_FWD: begin
          if (fire) begin
            term_r <= term_r + 1'b1;
            if (issue.last) state_r <= ST_FWD_WAIT;
          end
        end
        ST_FWD_WAIT: begin
          if (pipe_empty) begin
            if (row_r == last_index_r) begin
              state_r <= ST_BACK_START;
            end else begin
              state_r <= ST_FWD_START;
              row_r   <= row_r + 1'b1;
            end
          end
        end
        ST_BACK_START: begin
          state_r <= ST_BACK;
          term_r  <= (row_r == last_index_r) ? row_r : row_r + 1'b1;
        end
        ST_BACK: begin
          if (fire) begin
            term_r <= term_r + 1'b1;
            if (issue.last) state_r <= ST_BACK_WAIT;
          end
        end
        ST_BACK_WAIT: begin
          if (pipe_empty) begin
            if (row_r == '0) begin
              state_r       <= ST_CHECK;
              check_count_r <= '0;
            end else begin
              state_r <= ST_BACK_START;
              row_r   <= row_r - 1'b1;
            end
          end
        end
        ST_CHECK: begin
          check_count_r <= check_count_r + 1'b1;
          if (check_count_r == CHECK_W'(CHECK_WAIT)) begin
            reject_r <= check_reject;
            state_r  <= check_reject ? ST_DONE : ST_COMMIT;
            row_r    <= '0;
          end
        end
        ST_COMMIT: begin
          row_r <= row_r + 1'b1;
          if (row_r == index_t'(MAX_UNKNOWNS - 1)) state_r <= ST_DONE;
        end
        ST_DONE: begin
          if (pipe_empty && !commit_busy) begin
            state_r <= ST_IDLE;
            done_r  <= 1'b1;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // The multiply-accumulate pipeline takes one term every fourth cycle, so
  // every issue is followed by three cycles without one.
  logic [TERM_GAP_W-1:0] gap_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      gap_count_r <= '0;
    end else if (fire) begin
      gap_count_r <= TERM_GAP_W'(TERM_CYCLES - 1);
    end else if (gap) begin
      gap_count_r <= gap_count_r - 1'b1;
    end
  end

  assign gap = (gap_count_r != '0);

  // Factor write held while the store is read, dropped by an abort
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pend_r <= 1'b0;
    end else begin
      pend_r <= write_req || (pend_r && !stall);
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_req) begin
      pend_addr_r <= lower_base(i_scale_row) + RAM_ADDR_W'(col_r);
      pend_data_r <= i_scale_fixed;
    end
  end

  // Dot products in flight, from their last term to their result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + OUTSTANDING_W'(fire && issue.last)
                       - OUTSTANDING_W'(i_scale_valid) - OUTSTANDING_W'(i_pivot_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Operand fetch, two cycles after issue
  // ---------------------------------------------------------------------------
  // The flop arrays are read through registered one-hot selects and their
  // data registered, so no index register drives the wide read muxes. A read
  // here sees every array write that a drain wait has ordered before it.
  select_t fetch_row_sel_r;
  select_t fetch_term_sel_r;
  logic    row_fetch;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int stage = 0; stage < GATHER_DELAY; stage++) issue_r[stage] <= '0;
    end else begin
      issue_r[0] <= issue;
      for (int stage = 1; stage < GATHER_DELAY; stage++) issue_r[stage] <= issue_r[stage-1];
    end
  end

  // A row start and the commit read element i through the term select, while
  // no term is in flight, so the vector has one wide read port.
  assign row_fetch = recip_read || (state_r == ST_COMMIT);

  always_ff @(posedge i_clk) begin
    fetch_row_sel_r  <= one_hot((state_r == ST_COMMIT) ? row_r : read.row);
    fetch_term_sel_r <= one_hot(row_fetch ? row_r : read.term);
  end

  // The exponent of a zero element is EXP_MIN, so the difference is taken
  // wider than the exponents.
  function automatic logic [SHIFT_W-1:0] saturate_shift(input exp_t high, input exp_t low);
    logic signed [EXP_W:0] amount;
    amount = (EXP_W + 1)'(high) - (EXP_W + 1)'(low);
    if (amount < 0) return '0;
    if (amount > (EXP_W + 1)'(SAT_SHIFT)) return SHIFT_W'(SAT_SHIFT);
    return SHIFT_W'(unsigned'(amount));
  endfunction

  cfloat_t fetch_term_vec;
  scale_t  fetch_scale;

  always_comb begin
    fetch_term_vec = '0;
    fetch_scale    = '0;
    for (int index = 0; index < MAX_UNKNOWNS; index++) begin
      fetch_term_vec |= vec_r[index] & {$bits(cfloat_t){fetch_term_sel_r[index]}};
      fetch_scale    |= scale_r[index] & $signed({SCALE_W{fetch_row_sel_r[index]}});
    end
  end

  // ---------------------------------------------------------------------------
  // Row values for the substitutions
  // ---------------------------------------------------------------------------
  // Element i and the reciprocal of L_ii are taken once per row, in the
  // cycle after the row start. The row exponent is one above the largest
  // exponent in the row, so the sum of up to 32 products and the initial
  // value stays inside the accumulator.
  logic row_load;

  assign row_load = recip_wait_r[0];

  always_ff @(posedge i_clk) begin
    exp_t largest;
    largest = (fetch_term_vec.exp > run_max_r) ? fetch_term_vec.exp : run_max_r;
    if (row_load) begin
      row_exp_r     <= largest + exp_t'(1);
      row_vec_exp_r <= fetch_term_vec.exp;
      row_mant_r    <= fetch_term_vec.mant;
    end
    if (state_r == ST_DRAIN || (state_r == ST_FWD_WAIT && pipe_empty && row_r == last_index_r)) begin
      run_max_r <= EXP_MIN;
    end else if (i_scale_valid && (i_scale_op == OP_FWD || i_scale_op == OP_BACK)) begin
      if (i_scale_float.exp > run_max_r) run_max_r <= i_scale_float.exp;
    end
  end

  cmant_t             fetch_term_mant_r;
  scale_t             fetch_scale_r;
  logic [SHIFT_W-1:0] fetch_row_shift_r;
  logic [SHIFT_W-1:0] fetch_term_shift_r;
  exp_t               fetch_entry_left_r;

  always_ff @(posedge i_clk) begin
    fetch_term_mant_r  <= fetch_term_vec.mant;
    fetch_scale_r      <= fetch_scale;
    fetch_row_shift_r  <= saturate_shift(row_exp_r, row_vec_exp_r);
    fetch_term_shift_r <= saturate_shift(row_exp_r, fetch_term_vec.exp);
    fetch_entry_left_r <= exp_t'(ACC_FRAC) - exp_t'(fetch_scale) - exp_t'(col_scale_r);
  end

  // Column values, steady from the column's first issue
  select_t col_sel;
  scale_t  col_scale;

  assign col_sel = one_hot(col_r);

  always_comb begin
    col_scale = '0;
    for (int index = 0; index < MAX_UNKNOWNS; index++) begin
      col_scale |= scale_r[index] & $signed({SCALE_W{col_sel[index]}});
    end
  end

  always_ff @(posedge i_clk) begin
    col_scale_r <= col_scale;
    if (state_r == ST_PIVOT && i_pivot_valid) col_recip_r <= i_pivot_recip;
  end

  // ---------------------------------------------------------------------------
  // Operand gather, three cycles after issue with the store data
  // ---------------------------------------------------------------------------
  logic row_term_read;

  assign row_term_read = issue_r[GATHER_DELAY-2].valid && issue_r[GATHER_DELAY-2].op == OP_COLUMN;

  tdv_solver_gather u_gather (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (i_abort),
      .i_gather    (issue_r[GATHER_DELAY-1]),
      .i_row_load  (row_term_read),
      .i_m_rd_data (i_m_rd_data),
      .i_l_rdata   (i_l_rdata),
      .i_rhs_scale (fetch_scale_r),
      .i_col_diag  (col_diag_r),
      .i_entry_left(fetch_entry_left_r),
      .i_col_recip (col_recip_r),
      .i_term_mant (fetch_term_mant_r),
      .i_term_shift(fetch_term_shift_r),
      .i_row_mant  (row_mant_r),
      .i_row_shift (fetch_row_shift_r),
      .i_row_exp   (row_exp_r),
      .i_row_recip (row_recip_r),
      .o_mac_valid (o_mac_valid),
      .o_mac_a     (o_mac_a),
      .o_mac_b     (o_mac_b),
      .o_mac_init  (o_mac_init),
      .o_mac_tag   (o_mac_tag)
  );

  // ---------------------------------------------------------------------------
  // Array writes
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (i_prep_wr_valid) begin
      scale_r[i_prep_wr_index] <= i_prep_wr_scale;
    end
    if (i_scale_valid && i_scale_op != OP_COLUMN) begin
      vec_r[i_scale_row] <= i_scale_float;
    end
  end

  // ---------------------------------------------------------------------------
  // Pivot ratio and solution commit
  // ---------------------------------------------------------------------------
  logic pivot_take;
  logic first_column;
  logic check_start;
  logic commit_read;
  logic commit_live;

  assign pivot_take   = (state_r == ST_PIVOT) && i_pivot_valid && !i_pivot_bad;
  assign first_column = (col_r == '0);
  assign check_start  = (state_r == ST_CHECK) && (check_count_r == '0);
  assign commit_read  = (state_r == ST_COMMIT);
  assign commit_live  = (row_r <= last_index_r);

  tdv_solver_pivot u_pivot (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (pivot_take),
      .i_first    (first_column),
      .i_norm     (i_pivot_norm),
      .i_norm_exp (i_pivot_norm_exp),
      .i_scale    (col_scale_r),
      .i_check    (check_start),
      .i_pivot_min(i_pivot_min),
      .o_reject   (check_reject)
  );

  tdv_solver_commit u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (i_abort),
      .i_read        (commit_read),
      .i_index       (row_r),
      .i_live        (commit_live),
      .i_value       (fetch_term_vec),
      .i_scale       (fetch_scale),
      .o_busy        (commit_busy),
      .o_sol_wr      (o_sol_wr),
      .o_sol_wr_index(o_sol_wr_index),
      .o_sol_wr_data (o_sol_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign o_busy       = (state_r != ST_IDLE);
  assign o_done       = done_r;
  assign o_reject     = reject_r;
  assign o_prep_start = (state_r == ST_IDLE) && i_start && !i_abort && size_ok;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A factor write and a read never meet on the one-port store.
  a_write_within_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pend_r && $past(pend_r) && $past(pend_r, 2)) |-> stall);
  a_no_issue_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) main_read |-> !fire);
  a_one_pending_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_req |-> !pend_r || stall);
  a_write_in_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall |-> (state_r == ST_COLUMN || state_r == ST_DRAIN));
  a_outstanding_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding_r <= OUTSTANDING_W'(MAX_UNKNOWNS));
  a_outstanding_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (outstanding_r == '0) |-> !(i_scale_valid || i_pivot_valid));
  a_pivot_in_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pivot_valid |-> (state_r == ST_PIVOT));
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_busy && !o_done);
  a_substitution_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue_r[1].valid && (issue_r[1].op == OP_FWD || issue_r[1].op == OP_BACK)) |-> (row_exp_r > run_max_r));
  a_side_access_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (prep_write || recip_write || diag_read || recip_read) |-> !(stall || main_read || row_read));
  a_prep_write_in_prep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_prep_wr_valid |-> (state_r == ST_PREP));
  a_side_access_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({prep_write, recip_write, diag_read, recip_read}));
  a_row_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (recip_read || row_load) |-> !issue_r[0].valid && !issue_r[1].valid && !issue_r[2].valid);
`endif

endmodule
