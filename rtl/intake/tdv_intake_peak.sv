// =============================================================================
// tdv_intake_peak.sv : first-peak tracker over received samples
// =============================================================================
module tdv_intake_peak
  import tdv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_valid,
    input logic                        i_first,
    input logic                        i_close,
    input csample_t                    i_sample,
    input logic     [SAMPLE_IDX_W-1:0] i_index,

    output logic                    o_done,
    output logic [PEAK_POWER_W-1:0] o_power,
    output logic [SAMPLE_IDX_W-1:0] o_index
);

  // ---------------------------------------------------------------------------
  // Reset register
  // ---------------------------------------------------------------------------
  // Every part of the intake takes the port reset through one register of its
  // own, so all parts enter and leave reset on the same edges.
  (* keep *) logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  localparam int PRODUCT_W = 2 * SAMPLE_W;

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                        valid_s0_r;
  logic                        first_s0_r;
  logic                        close_s0_r;
  csample_t                    sample_s0_r;
  logic     [SAMPLE_IDX_W-1:0] index_s0_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      valid_s0_r <= 1'b0;
      first_s0_r <= 1'b0;
      close_s0_r <= 1'b0;
    end else begin
      valid_s0_r <= i_valid;
      first_s0_r <= i_first;
      close_s0_r <= i_close;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sample_s0_r <= i_sample;
      index_s0_r  <= i_index;
    end
  end

  // ---------------------------------------------------------------------------
  // Squares
  // ---------------------------------------------------------------------------
  logic                           valid_s1_r;
  logic                           first_s1_r;
  logic                           close_s1_r;
  logic signed [   PRODUCT_W-1:0] square_i_s1_r;
  logic signed [   PRODUCT_W-1:0] square_q_s1_r;
  logic        [SAMPLE_IDX_W-1:0] index_s1_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      valid_s1_r <= 1'b0;
      first_s1_r <= 1'b0;
      close_s1_r <= 1'b0;
    end else begin
      valid_s1_r <= valid_s0_r;
      first_s1_r <= first_s0_r;
      close_s1_r <= close_s0_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_s0_r) begin
      square_i_s1_r <= PRODUCT_W'(sample_s0_r.i) * PRODUCT_W'(sample_s0_r.i);
      square_q_s1_r <= PRODUCT_W'(sample_s0_r.q) * PRODUCT_W'(sample_s0_r.q);
      index_s1_r    <= index_s0_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Power
  // ---------------------------------------------------------------------------
  logic                    valid_s2_r;
  logic                    first_s2_r;
  logic                    close_s2_r;
  logic [PEAK_POWER_W-1:0] power_s2_r;
  logic [SAMPLE_IDX_W-1:0] index_s2_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      valid_s2_r <= 1'b0;
      first_s2_r <= 1'b0;
      close_s2_r <= 1'b0;
    end else begin
      valid_s2_r <= valid_s1_r;
      first_s2_r <= first_s1_r;
      close_s2_r <= close_s1_r;
    end
  end

  // Each square is at most 2^30, so the sum fits 32 bits unsigned.
  always_ff @(posedge i_clk) begin
    if (valid_s1_r) begin
      power_s2_r <= unsigned'(square_i_s1_r) + unsigned'(square_q_s1_r);
      index_s2_r <= index_s1_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Running maximum
  // ---------------------------------------------------------------------------
  logic [PEAK_POWER_W-1:0] max_r;
  logic [SAMPLE_IDX_W-1:0] max_index_r;
  logic [PEAK_POWER_W-1:0] max_nxt;
  logic [SAMPLE_IDX_W-1:0] max_index_nxt;
  logic                    done_r;
  logic [PEAK_POWER_W-1:0] power_r;
  logic [SAMPLE_IDX_W-1:0] index_r;

  // Strictly greater, so the lowest index keeps a tie.
  always_comb begin
    max_nxt       = max_r;
    max_index_nxt = max_index_r;
    if (valid_s2_r && (first_s2_r || (power_s2_r > max_r))) begin
      max_nxt       = power_s2_r;
      max_index_nxt = index_s2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      max_r       <= '0;
      max_index_r <= '0;
      done_r      <= 1'b0;
      power_r     <= '0;
      index_r     <= '0;
    end else begin
      max_r       <= max_nxt;
      max_index_r <= max_index_nxt;
      done_r      <= close_s2_r;
      if (close_s2_r) begin
        power_r <= max_nxt;
        index_r <= max_index_nxt;
      end
    end
  end

  assign o_done  = done_r;
  assign o_power = power_r;
  assign o_index = index_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_first_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) i_first |-> i_valid);
  a_square_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
      valid_s1_r |-> (square_i_s1_r >= 0) && (square_i_s1_r <= (1 <<< 30))
      && (square_q_s1_r >= 0) && (square_q_s1_r <= (1 <<< 30)));
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) !$isunknown(
      {i_valid, i_first, i_close}
  ));
`endif

endmodule
