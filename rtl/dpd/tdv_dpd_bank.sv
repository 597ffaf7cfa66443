// =============================================================================
// tdv_dpd_bank.sv : two DPD coefficient banks and register port
// =============================================================================
module tdv_dpd_bank
  import tdv_pkg::*;
#(
    parameter int NUM_BANKS = DPD_NUM_BANKS
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_wr_en,
    input  logic      [$clog2(NUM_BANKS)-1:0] i_wr_bank,
    input  logic      [     BANK_INDEX_W-1:0] i_wr_index,
    // Bits above the scale word are ignored on write
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [      COEF_DATA_W-1:0] i_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              i_rd_en,
    input  logic      [$clog2(NUM_BANKS)-1:0] i_rd_bank,
    input  logic      [     BANK_INDEX_W-1:0] i_rd_index,
    output logic      [      COEF_DATA_W-1:0] o_rd_data,
    output dpd_bank_t [        NUM_BANKS-1:0] o_banks
);

  // ---------------------------------------------------------------------------
  // Word layout
  // ---------------------------------------------------------------------------
  localparam int COEF_WORDS = BANK_SCALE_IDX;
  localparam logic [BANK_INDEX_W-1:0] SCALE_INDEX = BANK_INDEX_W'(BANK_SCALE_IDX);
  localparam logic [BANK_INDEX_W-1:0] COEF_INDEX_END = BANK_INDEX_W'(COEF_WORDS);

  function automatic logic [COEF_W-1:0] reset_word(input int index);
    if (index == BANK_HIN_BASE || index == BANK_HOUT_BASE) begin
      return COEF_W'(COEF_ONE);
    end
    if (index >= BANK_KNOT_BASE && index < BANK_HOUT_BASE && index % 2 == 0) begin
      return COEF_W'(COEF_ONE);
    end
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Coefficient flops
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0][  COEF_WORDS-1:0][COEF_W-1:0] word_r;
  logic [NUM_BANKS-1:0][KNOT_SCALE_W-1:0]             scale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int w = 0; w < COEF_WORDS; w++) begin
          word_r[b][w] <= reset_word(w);
        end
        scale_r[b] <= KNOT_SCALE_W'(KNOT_SCALE_RESET);
      end
    end else if (i_wr_en) begin
      if (i_wr_index == SCALE_INDEX) begin
        scale_r[i_wr_bank] <= i_wr_data[KNOT_SCALE_W-1:0];
      end else if (i_wr_index < COEF_INDEX_END) begin
        word_r[i_wr_bank][i_wr_index] <= i_wr_data[COEF_W-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  logic [COEF_DATA_W-1:0] rd_word;
  logic [COEF_DATA_W-1:0] rd_data_r;

  always_comb begin
    if (i_rd_index == SCALE_INDEX) begin
      rd_word = COEF_DATA_W'(scale_r[i_rd_bank]);
    end else if (i_rd_index < COEF_INDEX_END) begin
      rd_word = $unsigned(COEF_DATA_W'($signed(word_r[i_rd_bank][i_rd_index])));
    end else begin
      rd_word = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_data_r <= '0;
    end else if (i_rd_en) begin
      rd_data_r <= rd_word;
    end
  end

  assign o_rd_data = rd_data_r;

  // ---------------------------------------------------------------------------
  // Bank views
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    for (genvar t = 0; t < FIR_TAPS; t++) begin : g_tap
      assign o_banks[b].h_in[t].i  = $signed(word_r[b][BANK_HIN_BASE+2*t]);
      assign o_banks[b].h_in[t].q  = $signed(word_r[b][BANK_HIN_BASE+2*t+1]);
      assign o_banks[b].h_out[t].i = $signed(word_r[b][BANK_HOUT_BASE+2*t]);
      assign o_banks[b].h_out[t].q = $signed(word_r[b][BANK_HOUT_BASE+2*t+1]);
    end
    for (genvar k = 0; k < NUM_KNOTS; k++) begin : g_knot
      assign o_banks[b].knot[k].i = $signed(word_r[b][BANK_KNOT_BASE+2*k]);
      assign o_banks[b].knot[k].q = $signed(word_r[b][BANK_KNOT_BASE+2*k+1]);
    end
    assign o_banks[b].knot_scale = scale_r[b];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_write_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> i_wr_index <= SCALE_INDEX);

  a_read_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> i_rd_index <= SCALE_INDEX);

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |=> o_rd_data == $past(rd_word));
`endif

endmodule
