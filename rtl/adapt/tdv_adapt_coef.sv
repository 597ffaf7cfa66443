// =============================================================================
// tdv_adapt_coef.sv : one plane of the working coefficients
// =============================================================================
module tdv_adapt_coef
  import tdv_pkg::*;
  import tdv_adapt_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // This plane of both DPD banks
    input coef_plane_t [DPD_NUM_BANKS-1:0] i_banks,
    input logic                            i_active_bank,
    input logic                            i_live_bank,

    // Copy of the bank in use
    input logic i_load,

    // Pair write
    input logic      i_write_en,
    input pair_idx_t i_write_pair,
    input coef_t     i_write_data,

    // Sparse knots set from one knot
    input logic                  i_extend,
    input logic [KNOT_IDX_W-1:0] i_extend_knot,
    input logic [ NUM_KNOTS-1:0] i_extend_mask,

    // Pair read, data two cycles after the index
    input  pair_idx_t i_read_pair,
    output coef_t     o_read_work,
    output coef_t     o_read_live,

    // Shadow bank writer, data one cycle after the index
    input  pair_idx_t i_word_pair,
    input  logic      i_word_hold,
    output coef_t     o_word,

    output coef_plane_t o_work
);

  // ---------------------------------------------------------------------------
  // Working plane
  // ---------------------------------------------------------------------------
  coef_t                  work_r       [COEF_PAIRS];
  coef_t                  extend_value;
  logic  [COEF_PAIRS-1:0] extend_hit;

  for (genvar p = 0; p < COEF_PAIRS; p++) begin : g_work
    assign o_work[p] = work_r[p];
  end

  // Knot extension
  assign extend_value = work_r[KNOT_PAIR_BASE+int'(i_extend_knot)];

  always_comb begin
    extend_hit = '0;
    for (int k = 0; k < NUM_KNOTS; k++) begin
      extend_hit[KNOT_PAIR_BASE+k] = i_extend && i_extend_mask[k];
    end
  end

  for (genvar p = 0; p < COEF_PAIRS; p++) begin : g_pair
    logic write_hit;

    assign write_hit = i_write_en && i_write_pair == pair_idx_t'(p);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        work_r[p] <= '0;
      end else if (i_load) begin
        work_r[p] <= i_banks[i_active_bank][p];
      end else if (write_hit) begin
        work_r[p] <= i_write_data;
      end else if (extend_hit[p]) begin
        work_r[p] <= extend_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pair read
  // ---------------------------------------------------------------------------
  // Each of the three read multiplexers has its own copy of the index
  // register, so no select bit fans out to all of them. Keep holds the copies
  // apart in synthesis, and the two live copies are counted on the netlist.
  (* keep *)pair_idx_t work_index_r;
  coef_t     live_pick    [DPD_NUM_BANKS];
  coef_t     read_work_r;
  coef_t     read_live_r;

  for (genvar b = 0; b < DPD_NUM_BANKS; b++) begin : g_bank
    (* keep *) pair_idx_t live_index_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        live_index_r <= '0;
      end else begin
        live_index_r <= i_read_pair;
      end
    end

    assign live_pick[b] = i_banks[b][live_index_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_index_r <= '0;
      read_work_r  <= '0;
      read_live_r  <= '0;
    end else begin
      work_index_r <= i_read_pair;
      read_work_r  <= work_r[work_index_r];
      read_live_r  <= live_pick[i_live_bank];
    end
  end

  assign o_read_work = read_work_r;
  assign o_read_live = read_live_r;

  // ---------------------------------------------------------------------------
  // Writer word
  // ---------------------------------------------------------------------------
  // The writer asks for pair 48 when it sends the knot scale, which the
  // control holds. The plane gives zero then, so no index runs off the array.
  coef_t word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= '0;
    end else if (!i_word_hold) begin
      if (i_word_pair < pair_idx_t'(COEF_PAIRS)) begin
        word_r <= work_r[i_word_pair];
      end else begin
        word_r <= '0;
      end
    end
  end

  assign o_word = word_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_load, i_write_en, i_extend}
  ));
  a_write_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_en |-> i_write_pair < pair_idx_t'(COEF_PAIRS));
  a_read_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_pair < pair_idx_t'(COEF_PAIRS));

  for (genvar b = 0; b < DPD_NUM_BANKS; b++) begin : g_index_check
    a_index_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) g_bank[b].live_index_r == work_index_r);
  end
`endif

endmodule
