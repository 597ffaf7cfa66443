// =============================================================================
// tdv_adapt_compare.sv : E/P rollback comparison by cross-multiplication
// =============================================================================
module tdv_adapt_compare
  import tdv_adapt_pkg::*;
  import tdv_adapt_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    input logic                i_start,
    input logic [    EP_W-1:0] i_err_new,
    input logic [    EP_W-1:0] i_pwr_new,
    input logic [    EP_W-1:0] i_err_prev,
    input logic [    EP_W-1:0] i_pwr_prev,
    input logic [MARGIN_W-1:0] i_margin,

    output logic o_done,
    output logic o_worse
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int UNITY_SHIFT = MARGIN_FRAC;
  localparam int SCALE_W = MARGIN_W + 1;  // 2^11 + margin
  localparam int PRODUCT_W = 2 * EP_W;
  localparam int WIDE_W = PRODUCT_W + SCALE_W;
  localparam int COUNT_W = $clog2(EP_W + 1);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  compare_phase_e               phase_r;
  compare_phase_e               phase_nxt;
  logic           [COUNT_W-1:0] count_r;
  logic           [COUNT_W-1:0] count_nxt;

  // Left side E_new P_prev, right side E_prev P_new
  logic           [ WIDE_W-1:0] left_addend_r;
  logic           [ WIDE_W-1:0] left_addend_nxt;
  logic           [   EP_W-1:0] left_bits_r;
  logic           [   EP_W-1:0] left_bits_nxt;
  logic           [ WIDE_W-1:0] left_sum_r;
  logic           [ WIDE_W-1:0] left_sum_nxt;
  logic           [ WIDE_W-1:0] right_addend_r;
  logic           [ WIDE_W-1:0] right_addend_nxt;
  logic           [   EP_W-1:0] right_bits_r;
  logic           [   EP_W-1:0] right_bits_nxt;
  logic           [ WIDE_W-1:0] right_sum_r;
  logic           [ WIDE_W-1:0] right_sum_nxt;

  logic                         done_r;
  logic                         done_nxt;
  logic                         worse_r;
  logic                         worse_nxt;

  // ---------------------------------------------------------------------------
  // Shift-add sequence
  // ---------------------------------------------------------------------------
  // The products are formed one multiplier bit per cycle, so every cycle holds
  // one gated add and the sequence needs no multiplier at all.
  always_comb begin
    phase_nxt        = phase_r;
    count_nxt        = count_r;
    left_addend_nxt  = left_addend_r;
    left_bits_nxt    = left_bits_r;
    left_sum_nxt     = left_sum_r;
    right_addend_nxt = right_addend_r;
    right_bits_nxt   = right_bits_r;
    right_sum_nxt    = right_sum_r;
    done_nxt         = 1'b0;
    worse_nxt        = worse_r;

    case (phase_r)
      COMPARE_IDLE: begin
        if (i_start) begin
          phase_nxt        = COMPARE_PRODUCT;
          count_nxt        = COUNT_W'(EP_W);
          left_addend_nxt  = WIDE_W'(i_err_new);
          left_bits_nxt    = i_pwr_prev;
          left_sum_nxt     = '0;
          right_addend_nxt = WIDE_W'(i_err_prev);
          right_bits_nxt   = i_pwr_new;
          right_sum_nxt    = '0;
        end
      end

      COMPARE_PRODUCT: begin
        if (left_bits_r[0]) begin
          left_sum_nxt = left_sum_r + left_addend_r;
        end
        if (right_bits_r[0]) begin
          right_sum_nxt = right_sum_r + right_addend_r;
        end
        left_addend_nxt  = left_addend_r << 1;
        left_bits_nxt    = left_bits_r >> 1;
        right_addend_nxt = right_addend_r << 1;
        right_bits_nxt   = right_bits_r >> 1;
        count_nxt        = count_r - 1'b1;

        if (count_r == COUNT_W'(1)) begin
          phase_nxt        = COMPARE_SCALE;
          count_nxt        = COUNT_W'(SCALE_W);
          right_addend_nxt = right_sum_nxt;
          right_bits_nxt   = EP_W'((SCALE_W)'(1 << UNITY_SHIFT) + SCALE_W'(i_margin));
          right_sum_nxt    = '0;
        end
      end

      COMPARE_SCALE: begin
        if (right_bits_r[0]) begin
          right_sum_nxt = right_sum_r + right_addend_r;
        end
        right_addend_nxt = right_addend_r << 1;
        right_bits_nxt   = right_bits_r >> 1;
        count_nxt        = count_r - 1'b1;

        if (count_r == COUNT_W'(1)) begin
          phase_nxt = COMPARE_DECIDE;
        end
      end

      COMPARE_DECIDE: begin
        phase_nxt = COMPARE_IDLE;
        done_nxt  = 1'b1;
        worse_nxt = (left_sum_r << UNITY_SHIFT) > right_sum_r;
      end

      default: phase_nxt = COMPARE_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r        <= COMPARE_IDLE;
      count_r        <= '0;
      left_addend_r  <= '0;
      left_bits_r    <= '0;
      left_sum_r     <= '0;
      right_addend_r <= '0;
      right_bits_r   <= '0;
      right_sum_r    <= '0;
      done_r         <= 1'b0;
      worse_r        <= 1'b0;
    end else if (i_abort) begin
      phase_r <= COMPARE_IDLE;
      done_r  <= 1'b0;
    end else begin
      phase_r        <= phase_nxt;
      count_r        <= count_nxt;
      left_addend_r  <= left_addend_nxt;
      left_bits_r    <= left_bits_nxt;
      left_sum_r     <= left_sum_nxt;
      right_addend_r <= right_addend_nxt;
      right_bits_r   <= right_bits_nxt;
      right_sum_r    <= right_sum_nxt;
      done_r         <= done_nxt;
      worse_r        <= worse_nxt;
    end
  end

  assign o_done  = done_r;
  assign o_worse = worse_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == COMPARE_IDLE);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);
  a_left_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      phase_r == COMPARE_DECIDE |-> left_sum_r[WIDE_W-1-:UNITY_SHIFT] == '0);
`endif

endmodule
