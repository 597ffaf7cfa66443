// =============================================================================
// tdv_align_gain.sv : complex gain and its reciprocal from the gain sums
// =============================================================================
module tdv_align_gain
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_abort,
    input  logic                          i_start,
    input  logic signed   [NUM_ACC_W-1:0] i_num_i,
    input  logic signed   [NUM_ACC_W-1:0] i_num_q,
    input  logic          [     EP_W-1:0] i_den,
    output logic                          o_recip_start,
    output logic          [   MANT_W-1:0] o_recip_mant,
    input  logic                          i_recip_valid,
    input  logic          [   MANT_W-1:0] i_recip,
    output mul_ops_t                      o_ops,
    input  mul_products_t                 i_products,
    output logic                          o_done,
    output cgain_t                        o_gain,
    output logic signed   [    INV_W-1:0] o_inv_i,
    output logic signed   [    INV_W-1:0] o_inv_q,
    output logic          [ ZSHIFT_W-1:0] o_z_shift
);

  typedef enum logic [3:0] {
    GAIN_IDLE   = 4'd0,
    GAIN_NORM   = 4'd1,
    GAIN_SHIFT  = 4'd2,
    GAIN_RECIP  = 4'd3,
    GAIN_PROD   = 4'd4,
    GAIN_SCALE  = 4'd5,
    GAIN_ROUND  = 4'd6,
    GAIN_MAG    = 4'd7,
    GAIN_MNORM  = 4'd8,
    GAIN_MSHIFT = 4'd9,
    GAIN_MRECIP = 4'd10,
    GAIN_INV    = 4'd11,
    GAIN_OUT    = 4'd12,
    GAIN_SEED   = 4'd13,
    GAIN_MSEED  = 4'd14,
    GAIN_SQWAIT = 4'd15
  } gain_step_e;

  localparam int NUM_EXT_W = NUM_ACC_W + 1;
  localparam int GP_W = MANT_W + MANT_W + 1;  // 18 x 19 signed
  localparam int GM_W = MANT_W;
  localparam int MAG_W = 2 * GM_W;  // 36
  localparam int EXP_W = 9;
  localparam int G_SHIFT_BIAS = 31 - GAIN_FRAC;  // G is Gp >> (bias + lz_num - lz_den)
  localparam int Z_SHIFT_BIAS = 21;  // z shift is 21 + lz_den - lz_num - lz_mag
  localparam int SHIFT_MAX = 63;
  localparam logic signed [GAIN_W-1:0] GAIN_MAX = GAIN_W'(32767);
  localparam logic signed [GAIN_W-1:0] GAIN_MIN = GAIN_W'(-32768);

  gain_step_e                      step_r;
  logic        [RECIP_LATENCY-1:0] seed_pipe_r;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  logic                            zero_r;
  logic        [         LZ_W-1:0] lz_den_r;
  logic        [         LZ_W-1:0] lz_num_r;
  logic        [         LZ_W-1:0] lz_mag_r;
  logic        [       MANT_W-1:0] den_mant_r;
  logic signed [       MANT_W-1:0] num_mant_i_r;
  logic signed [       MANT_W-1:0] num_mant_q_r;
  logic signed [         GP_W-1:0] g_shifted_i_r;
  logic signed [         GP_W-1:0] g_shifted_q_r;
  logic                            g_saturate_r;
  logic signed [         GM_W-1:0] gm_i_r;
  logic signed [         GM_W-1:0] gm_q_r;
  logic        [        MAG_W-1:0] mag_r;
  logic        [       MANT_W-1:0] mag_mant_r;
  cgain_t                          gain_r;
  logic signed [        INV_W-1:0] inv_i_r;
  logic signed [        INV_W-1:0] inv_q_r;
  logic        [     ZSHIFT_W-1:0] z_shift_r;

  // ---------------------------------------------------------------------------
  // Combinational helpers
  // ---------------------------------------------------------------------------
  logic        [    NUM_ACC_W-1:0] abs_i;
  logic        [    NUM_ACC_W-1:0] abs_q;
  logic signed [        EXP_W-1:0] g_shift;
  logic signed [        EXP_W-1:0] z_shift;
  logic        [     ZSHIFT_W-1:0] g_shift_clamped;
  logic signed [         GP_W-1:0] g_round_i;
  logic signed [         GP_W-1:0] g_round_q;
  logic signed [         GP_W-1:0] product_i;
  logic signed [         GP_W-1:0] product_q;

  function automatic logic signed [GAIN_W-1:0] saturate_gain(input logic signed [GP_W-1:0] value,
                                                             input logic force_max);
    if (force_max) begin
      return value[GP_W-1] ? GAIN_MIN : GAIN_MAX;
    end
    if (value > GP_W'(GAIN_MAX)) return GAIN_MAX;
    if (value < GP_W'(GAIN_MIN)) return GAIN_MIN;
    return GAIN_W'(value);
  endfunction

  always_comb begin
    abs_i = $unsigned(i_num_i[NUM_ACC_W-1] ? -i_num_i : i_num_i);
    abs_q = $unsigned(i_num_q[NUM_ACC_W-1] ? -i_num_q : i_num_q);
    g_shift = $signed(EXP_W'(G_SHIFT_BIAS) + EXP_W'(lz_num_r) - EXP_W'(lz_den_r));
    z_shift =
        $signed(EXP_W'(Z_SHIFT_BIAS) + EXP_W'(lz_den_r) - EXP_W'(lz_num_r) - EXP_W'(lz_mag_r));
    if (g_shift < 1) begin
      g_shift_clamped = ZSHIFT_W'(1);
    end else if (g_shift > $signed(EXP_W'(SHIFT_MAX))) begin
      g_shift_clamped = ZSHIFT_W'(SHIFT_MAX);
    end else begin
      g_shift_clamped = ZSHIFT_W'($unsigned(g_shift));
    end
    g_round_i = (g_shifted_i_r + GP_W'(1)) >>> 1;
    g_round_q = (g_shifted_q_r + GP_W'(1)) >>> 1;
    product_i = GP_W'(i_products.p0);
    product_q = GP_W'(i_products.p1);
  end

  assign o_recip_start = ((step_r == GAIN_SEED) || (step_r == GAIN_MSEED)) && !zero_r;
  assign o_recip_mant  = (step_r == GAIN_MSEED) ? mag_mant_r : den_mant_r;

  // ---------------------------------------------------------------------------
  // Shared products
  // ---------------------------------------------------------------------------
  // Operands issued in one step are read two steps later: G in SCALE, the
  // squares of G in MAG and the reciprocal of G in OUT.
  always_comb begin
    o_ops = '0;
    case (step_r)
      GAIN_RECIP: begin
        o_ops.a0 = SHARED_W'(num_mant_i_r);
        o_ops.b0 = $signed(SHARED_W'(i_recip));
        o_ops.a1 = SHARED_W'(num_mant_q_r);
        o_ops.b1 = $signed(SHARED_W'(i_recip));
      end
      GAIN_ROUND: begin
        o_ops.a0 = SHARED_W'(gm_i_r);
        o_ops.b0 = SHARED_W'(gm_i_r);
        o_ops.a1 = SHARED_W'(gm_q_r);
        o_ops.b1 = SHARED_W'(gm_q_r);
      end
      GAIN_MRECIP: begin
        o_ops.a0 = SHARED_W'(gm_i_r);
        o_ops.b0 = $signed(SHARED_W'(i_recip));
        o_ops.a1 = SHARED_W'(gm_q_r);
        o_ops.b1 = $signed(SHARED_W'(i_recip));
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      step_r <= GAIN_IDLE;
    end else begin
      case (step_r)
        GAIN_IDLE:   if (i_start) step_r <= GAIN_NORM;
        GAIN_NORM:   step_r <= GAIN_SHIFT;
        GAIN_SHIFT:  step_r <= GAIN_SEED;
        GAIN_SEED:   step_r <= GAIN_RECIP;
        GAIN_RECIP:  if (seed_pipe_r[RECIP_LATENCY-1]) step_r <= GAIN_PROD;
        GAIN_PROD:   step_r <= GAIN_SCALE;
        GAIN_SCALE:  step_r <= GAIN_ROUND;
        GAIN_ROUND:  step_r <= GAIN_SQWAIT;
        GAIN_SQWAIT: step_r <= GAIN_MAG;
        GAIN_MAG:    step_r <= GAIN_MNORM;
        GAIN_MNORM:  step_r <= GAIN_MSHIFT;
        GAIN_MSHIFT: step_r <= GAIN_MSEED;
        GAIN_MSEED:  step_r <= GAIN_MRECIP;
        GAIN_MRECIP: if (seed_pipe_r[RECIP_LATENCY-1]) step_r <= GAIN_INV;
        GAIN_INV:    step_r <= GAIN_OUT;
        GAIN_OUT:    step_r <= GAIN_IDLE;
        default:     step_r <= GAIN_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (step_r)
      GAIN_NORM: begin
        zero_r   <= (i_den == '0) || ((abs_i | abs_q) == '0);
        lz_den_r <= leading_zeros(64'(i_den) << (64 - EP_W));
        lz_num_r <= leading_zeros(64'(abs_i | abs_q) << (64 - NUM_ACC_W));
      end
      GAIN_SHIFT: begin
        den_mant_r   <= MANT_W'((i_den << lz_den_r) >> (EP_W - MANT_W));
        num_mant_i_r <= MANT_W'((NUM_EXT_W'(i_num_i) <<< lz_num_r) >>> (NUM_EXT_W - MANT_W));
        num_mant_q_r <= MANT_W'((NUM_EXT_W'(i_num_q) <<< lz_num_r) >>> (NUM_EXT_W - MANT_W));
      end
      GAIN_SCALE: begin
        g_shifted_i_r <= product_i >>> (g_shift_clamped - ZSHIFT_W'(1));
        g_shifted_q_r <= product_q >>> (g_shift_clamped - ZSHIFT_W'(1));
        g_saturate_r  <= g_shift < 1;
        gm_i_r        <= GM_W'(product_i >>> MANT_FRAC);
        gm_q_r        <= GM_W'(product_q >>> MANT_FRAC);
      end
      GAIN_ROUND: begin
        gain_r.i <= saturate_gain(g_round_i, g_saturate_r);
        gain_r.q <= saturate_gain(g_round_q, g_saturate_r);
      end
      GAIN_MAG: begin
        mag_r <= $unsigned(MAG_W'(i_products.p0)) + $unsigned(MAG_W'(i_products.p1));
      end
      GAIN_MNORM: begin
        lz_mag_r <= leading_zeros(64'(mag_r) << (64 - MAG_W));
      end
      GAIN_MSHIFT: begin
        mag_mant_r <= MANT_W'((mag_r << lz_mag_r) >> (MAG_W - MANT_W));
      end
      GAIN_OUT: begin
        if (zero_r) begin
          gain_r    <= '0;
          inv_i_r   <= '0;
          inv_q_r   <= '0;
          z_shift_r <= ZSHIFT_W'(1);
        end else begin
          inv_i_r <= INV_W'(product_i >>> MANT_FRAC);
          // The conjugate is taken here, after the product.
          inv_q_r <= INV_W'(-(product_q >>> MANT_FRAC));
          if (z_shift < 1) begin
            z_shift_r <= ZSHIFT_W'(1);
          end else if (z_shift > $signed(EXP_W'(SHIFT_MAX))) begin
            z_shift_r <= ZSHIFT_W'(SHIFT_MAX);
          end else begin
            z_shift_r <= ZSHIFT_W'($unsigned(z_shift));
          end
        end
      end
      default: ;
    endcase
  end

  // A zero numerator or P still waits out both reciprocals, so the gain
  // solution takes the same number of cycles on every capture.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      seed_pipe_r <= '0;
    end else begin
      seed_pipe_r <= {
        seed_pipe_r[RECIP_LATENCY-2:0], (step_r == GAIN_SEED) || (step_r == GAIN_MSEED)
      };
    end
  end

  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      done_r <= 1'b0;
    end else begin
      done_r <= step_r == GAIN_OUT;
    end
  end

  assign o_done    = done_r;
  assign o_gain    = gain_r;
  assign o_inv_i   = inv_i_r;
  assign o_inv_q   = inv_q_r;
  assign o_z_shift = z_shift_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == GAIN_IDLE);
  a_sums_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_r != GAIN_IDLE && step_r != GAIN_NORM |-> $stable(
      {i_num_i, i_num_q, i_den}
  ));
  a_recip_returns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_recip_start |-> ##RECIP_LATENCY i_recip_valid);
`endif

endmodule
