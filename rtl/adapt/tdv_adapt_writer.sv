// =============================================================================
// tdv_adapt_writer.sv : shadow bank writer, one word a cycle
// =============================================================================
module tdv_adapt_writer
  import tdv_pkg::*;
  import tdv_adapt_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_bank,
    input logic i_allow,

    // Word fetch from the two planes and the knot scale
    output pair_idx_t                    o_word_pair,
    output logic                         o_word_hold,
    input  coef_t                        i_word     [NUM_PLANES],
    input  logic      [KNOT_SCALE_W-1:0] i_scale,

    output logic                    o_wr_en,
    output logic                    o_wr_bank,
    output logic [BANK_INDEX_W-1:0] o_wr_index,
    output logic [ COEF_DATA_W-1:0] o_wr_data,

    output logic o_done,
    output logic o_abandoned
);

  localparam logic [BANK_INDEX_W-1:0] LAST_INDEX = BANK_INDEX_W'(BANK_SCALE_IDX);

  typedef logic [BANK_INDEX_W-1:0] word_idx_t;

  // ---------------------------------------------------------------------------
  // Word stream
  // ---------------------------------------------------------------------------
  // The word is selected one cycle ahead of its write, and the write itself is
  // gated by i_allow in its own cycle, so a mode change or a lock stops the
  // stream before the next word reaches the bank. Word 2p is the I plane
  // entry of pair p and word 2p + 1 its Q plane entry. Each plane registers
  // its own entry, and the word register here only notes which one to send.
  logic                         fetching_r;
  word_idx_t                    fetch_idx_r;
  logic                         bank_r;
  logic                         word_valid_r;
  word_idx_t                    word_idx_r;
  logic                         word_scale_r;
  logic                         word_plane_r;
  logic      [KNOT_SCALE_W-1:0] scale_r;
  coef_t                        word;
  logic                         done_r;
  logic                         abandoned_r;
  logic                         stop;

  assign stop = (fetching_r || word_valid_r) && !i_allow;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetching_r   <= 1'b0;
      fetch_idx_r  <= '0;
      bank_r       <= 1'b0;
      word_valid_r <= 1'b0;
      word_idx_r   <= '0;
      word_scale_r <= 1'b0;
      word_plane_r <= 1'b0;
      scale_r      <= '0;
      done_r       <= 1'b0;
      abandoned_r  <= 1'b0;
    end else begin
      done_r      <= 1'b0;
      abandoned_r <= 1'b0;

      if (stop) begin
        fetching_r   <= 1'b0;
        word_valid_r <= 1'b0;
        abandoned_r  <= 1'b1;
      end else begin
        if (i_start && !fetching_r && !word_valid_r) begin
          fetching_r  <= 1'b1;
          fetch_idx_r <= '0;
          bank_r      <= i_bank;
        end else if (fetching_r && fetch_idx_r == LAST_INDEX) begin
          fetching_r <= 1'b0;
        end else if (fetching_r) begin
          fetch_idx_r <= fetch_idx_r + 1'b1;
        end

        word_valid_r <= fetching_r;
        word_idx_r   <= fetch_idx_r;
        word_scale_r <= fetch_idx_r == LAST_INDEX;
        word_plane_r <= fetch_idx_r[0];
        scale_r      <= i_scale;

        done_r       <= word_valid_r && word_idx_r == LAST_INDEX;
      end
    end
  end

  // Plane request and word out
  assign o_word_pair = fetch_idx_r[BANK_INDEX_W-1:1];
  assign o_word_hold = stop;

  assign word = word_plane_r ? i_word[PLANE_Q] : i_word[PLANE_I];

  always_comb begin
    if (word_scale_r) begin
      o_wr_data = COEF_DATA_W'(scale_r);
    end else begin
      o_wr_data = $unsigned(COEF_DATA_W'(word));
    end
  end

  assign o_wr_en     = word_valid_r && i_allow;
  assign o_wr_bank   = bank_r;
  assign o_wr_index  = word_idx_r;
  assign o_done      = done_r;
  assign o_abandoned = abandoned_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !fetching_r && !word_valid_r);
  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |-> o_wr_index <= LAST_INDEX);
  a_bank_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en && $past(
      o_wr_en
  ) |-> $stable(
      o_wr_bank
  ));
  a_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en && $past(
      o_wr_en
  ) |-> o_wr_index == $past(
      o_wr_index
  ) + 1'b1);
  a_end_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_done && o_abandoned));
`endif

endmodule
