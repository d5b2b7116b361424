// Carrier fourth-power frequency estimator, datapath of one polarization

module hd_carrier_fe_pol
  import hd_pkg::*;
(
    input  logic                          i_rst_n,
    input  logic                          i_clk_sq_first,
    input  logic                          i_clk_sq_second,
    input  logic                          i_sq_im,
    input  logic                          i_clk_u_first,
    input  logic                          i_clk_u_second,
    input  logic                          i_u_im,
    input  logic                          i_clk_s_re,
    input  logic                          i_clk_s_im,
    input  logic                          i_clk_s_keep,
    input  logic                          i_clk_sum_re,
    input  logic                          i_clk_sum_im,
    input  logic                          i_open,
    input  logic                          i_clk_mean_re,
    input  logic                          i_clk_mean_im,
    input  logic                          i_mean_im,
    input  logic        [ CAR_FE_B_W-1:0] i_mean_b,
    input  logic                          i_clk_sat,
    input  logic                          i_sat_block_end,
    input  logic                          i_clk_prod_first,
    input  logic                          i_clk_prod_second,
    input  logic        [            1:0] i_prod_sel,
    input  logic                          i_clk_pair_re,
    input  logic                          i_clk_pair_im,
    input  logic                          i_pair_zero,
    input  logic                          i_pair_sub,
    input  logic                          i_clk_prev,
    input  logic                          i_clk_mag,
    input  logic                          i_clk_shift,
    input  logic                          i_clk_cordic,
    input  logic                          i_cordic_start,
    input  logic        [            3:0] i_iter,
    input  logic                          i_clk_delta,
    input  logic        [ CAR_FE_B_W-1:0] i_delta_b,
    input  cplx_t                         i_z,
    output logic                          o_sat,
    output logic signed [CAR_PHASE_W-1:0] o_delta
);

  localparam int SQ_W = CAR_FE_SQ_W + 1;
  localparam int SQ_PROD_W = 2 * SQ_W;
  localparam int SQ_SHIFT = 12;
  localparam int SQ_RAW_W = 2 * SMP_W + 2 - SQ_SHIFT;
  localparam int U_RAW_W = SQ_PROD_W - SQ_SHIFT;
  localparam int U_W = CAR_FE_U_W;
  localparam int A_W = CAR_FE_A_W;
  localparam int BLK_W = CAR_FE_BLK_W;
  localparam int PROD_W = 2 * BLK_W;
  localparam int P_W = CAR_FE_P_W;
  localparam int NORM_W = CAR_FE_NORM_W;
  localparam int XY_W = CAR_FE_XY_W;
  localparam int T_W = CAR_PHASE_W;
  localparam int H_W = $clog2(P_W);
  localparam longint SQ_MAX = (64'sd1 <<< (CAR_FE_SQ_W - 1)) - 64'sd1;
  localparam longint BLK_MAX = (64'sd1 <<< (BLK_W - 1)) - 64'sd1;

  function automatic logic signed [CAR_FE_SQ_W-1:0] sat_sq(input logic signed [SQ_RAW_W-1:0] value);
    if (value > SQ_RAW_W'(SQ_MAX)) return CAR_FE_SQ_W'(SQ_MAX);
    if (value < SQ_RAW_W'(-SQ_MAX - 1)) return CAR_FE_SQ_W'(-SQ_MAX - 1);
    return CAR_FE_SQ_W'(value);
  endfunction

  function automatic logic sq_clamps(input logic signed [SQ_RAW_W-1:0] value);
    return value > SQ_RAW_W'(SQ_MAX) || value < SQ_RAW_W'(-SQ_MAX - 1);
  endfunction

  // Square z in cycles 10 and 11. The imaginary product takes twice the first operand, so both
  // products round at the same bit.
  logic signed [CAR_FE_SQ_W-1:0] s_re_r13;
  logic signed [CAR_FE_SQ_W-1:0] s_im_r14;
  logic signed [SMP_W:0] sq_a;
  logic signed [SMP_W:0] sq_b;
  logic signed [2*SMP_W+1:0] sq_prod;
  logic signed [SQ_RAW_W-1:0] sq_raw;

  assign sq_a = i_sq_im ? (SMP_W + 1)'(i_z.re) <<< 1 : (SMP_W + 1)'(i_z.re) + (SMP_W + 1)'(i_z.im);
  assign sq_b = i_sq_im ? (SMP_W + 1)'(i_z.im) : (SMP_W + 1)'(i_z.re) - (SMP_W + 1)'(i_z.im);

  hd_carrier_mul #(
      .A_W (SMP_W + 1),
      .B_W (SMP_W + 1),
      .LO_W(9),
      .RND (1 << (SQ_SHIFT - 1))
  ) u_mul_sq (
      .i_clk_first (i_clk_sq_first),
      .i_clk_second(i_clk_sq_second),
      .i_a         (sq_a),
      .i_b         (sq_b),
      .o_p         (sq_prod)
  );

  assign sq_raw = SQ_RAW_W'(sq_prod >>> SQ_SHIFT);

  // Clamp the square
  logic s_clamp_r13;
  logic s_clamp_r14;
  logic s_clamp_r18;

  always_ff @(posedge i_clk_s_re) begin
    s_re_r13 <= sat_sq(sq_raw);
    s_clamp_r13 <= sq_clamps(sq_raw);
  end

  always_ff @(posedge i_clk_s_im) begin
    s_im_r14 <= sat_sq(sq_raw);
    s_clamp_r14 <= s_clamp_r13 | sq_clamps(sq_raw);
  end

  always_ff @(posedge i_clk_s_keep) s_clamp_r18 <= s_clamp_r14;

  // Square s in cycles 14 and 15
  logic signed [SQ_W-1:0] u_a;
  logic signed [SQ_W-1:0] u_b;
  logic signed [SQ_PROD_W-1:0] u_prod;

  assign u_a = i_u_im ? SQ_W'(s_re_r13) <<< 1 : SQ_W'(s_re_r13) + SQ_W'(s_im_r14);
  assign u_b = i_u_im ? SQ_W'(s_im_r14) : SQ_W'(s_re_r13) - SQ_W'(s_im_r14);

  hd_carrier_mul #(
      .A_W (SQ_W),
      .B_W (SQ_W),
      .LO_W(10),
      .RND (1 << (SQ_SHIFT - 1))
  ) u_mul_u (
      .i_clk_first (i_clk_u_first),
      .i_clk_second(i_clk_u_second),
      .i_a         (u_a),
      .i_b         (u_b),
      .o_p         (u_prod)
  );

  // Add u to the block sum, real part in cycle 16 and imaginary part in cycle 17
  logic signed [U_RAW_W-1:0] u_raw;
  logic signed [U_W-1:0] u;
  logic signed [A_W-1:0] sum_re_r;
  logic signed [A_W-1:0] sum_im_r;

  assign u_raw = U_RAW_W'(u_prod >>> SQ_SHIFT);
  assign u = U_W'(u_raw);

  always_ff @(posedge i_clk_sum_re) sum_re_r <= (i_open ? sum_re_r : '0) + A_W'(u);
  always_ff @(posedge i_clk_sum_im) sum_im_r <= (i_open ? sum_im_r : '0) + A_W'(u);

  // Reduce the block to its mean, rounded half up and clamped
  logic signed [A_W-1:0] mean_in;
  logic signed [A_W-1:0] mean_shifted;
  logic mean_round;
  logic signed [A_W-1:0] mean;
  logic mean_clamp;
  logic signed [BLK_W-1:0] mean_sat;

  assign mean_in = i_mean_im ? sum_im_r : sum_re_r;
  assign mean_shifted = mean_in >>> i_mean_b;
  assign mean_round = (i_mean_b != '0) && mean_in[H_W'(i_mean_b)-H_W'(1)];
  assign mean = mean_shifted + A_W'(mean_round);

  always_comb begin
    mean_clamp = 1'b1;
    if (mean > A_W'(BLK_MAX)) begin
      mean_sat = BLK_W'(BLK_MAX);
    end else if (mean < A_W'(-BLK_MAX - 1)) begin
      mean_sat = BLK_W'(-BLK_MAX - 1);
    end else begin
      mean_sat   = BLK_W'(mean);
      mean_clamp = 1'b0;
    end
  end

  logic signed [BLK_W-1:0] a_re_r;
  logic signed [BLK_W-1:0] a_im_r;
  logic a_clamp_re_r;
  logic sat_r;

  always_ff @(posedge i_clk_mean_re) begin
    a_re_r <= mean_sat;
    a_clamp_re_r <= mean_clamp;
  end

  always_ff @(posedge i_clk_mean_im) a_im_r <= mean_sat;

  // Flag a clamp of the symbol, the block mean only counting at a block end
  always_ff @(posedge i_clk_sat)
    sat_r <= s_clamp_r18 | (i_sat_block_end & (a_clamp_re_r | mean_clamp));

  assign o_sat = sat_r;

  // Multiply with the block before, one term per cycle
  logic signed [ BLK_W-1:0] prev_re_r;
  logic signed [ BLK_W-1:0] prev_im_r;
  logic signed [ BLK_W-1:0] prod_a;
  logic signed [ BLK_W-1:0] prod_b;
  logic signed [PROD_W-1:0] prod;

  always_comb begin
    case (i_prod_sel)
      2'd0: begin
        prod_a = a_re_r;
        prod_b = prev_re_r;
      end
      2'd1: begin
        prod_a = a_im_r;
        prod_b = prev_im_r;
      end
      2'd2: begin
        prod_a = a_im_r;
        prod_b = prev_re_r;
      end
      default: begin
        prod_a = a_re_r;
        prod_b = prev_im_r;
      end
    endcase
  end

  hd_carrier_mul #(
      .A_W (BLK_W),
      .B_W (BLK_W),
      .LO_W(9)
  ) u_mul_prod (
      .i_clk_first (i_clk_prod_first),
      .i_clk_second(i_clk_prod_second),
      .i_a         (prod_a),
      .i_b         (prod_b),
      .o_p         (prod)
  );

  // Accumulate the product sum and keep the block for the next product
  logic signed [P_W-1:0] pair_re_r;
  logic signed [P_W-1:0] pair_im_r;

  always_ff @(posedge i_clk_pair_re) begin
    pair_re_r <= i_pair_zero ? '0 : pair_re_r + P_W'(prod);
  end

  always_ff @(posedge i_clk_pair_im) begin
    if (i_pair_zero) begin
      pair_im_r <= '0;
    end else if (i_pair_sub) begin
      pair_im_r <= pair_im_r - P_W'(prod);
    end else begin
      pair_im_r <= pair_im_r + P_W'(prod);
    end
  end

  always_ff @(posedge i_clk_prev) begin
    if (!i_rst_n) begin
      prev_re_r <= '0;
      prev_im_r <= '0;
    end else begin
      prev_re_r <= a_re_r;
      prev_im_r <= a_im_r;
    end
  end

  // Normalize to 17 bits by the bit length of the larger part
  logic [P_W-1:0] abs_re;
  logic [P_W-1:0] abs_im;
  logic [P_W-1:0] mag_r;
  logic [H_W-1:0] length;
  logic [H_W-1:0] shift_r;
  logic zero_r;

  assign abs_re = pair_re_r[P_W-1] ? P_W'(-pair_re_r) : P_W'(pair_re_r);
  assign abs_im = pair_im_r[P_W-1] ? P_W'(-pair_im_r) : P_W'(pair_im_r);

  // The bit length of the larger part is that of the two parts ORed together
  always_ff @(posedge i_clk_mag) mag_r <= abs_re | abs_im;

  always_comb begin
    length = '0;
    for (int k = 0; k < P_W; k++) begin
      if (mag_r[k]) length = H_W'(k + 1);
    end
  end

  always_ff @(posedge i_clk_shift) begin
    shift_r <= (length > H_W'(NORM_W - 1)) ? length - H_W'(NORM_W - 1) : '0;
    zero_r  <= mag_r == '0;
  end

  // Turn to the right half plane, then rotate toward the real axis one iteration per cycle
  logic signed [NORM_W-1:0] x0;
  logic signed [NORM_W-1:0] y0;
  logic signed [XY_W-1:0] x_r;
  logic signed [XY_W-1:0] y_r;
  logic signed [T_W-1:0] t_r;
  logic signed [XY_W-1:0] x_step;
  logic signed [XY_W-1:0] y_step;
  logic signed [T_W-1:0] angle_step;

  assign x0 = NORM_W'(pair_re_r >>> shift_r);
  assign y0 = NORM_W'(pair_im_r >>> shift_r);
  assign x_step = x_r >>> i_iter;
  assign y_step = y_r >>> i_iter;
  assign angle_step = T_W'(CAR_FE_ATAN[i_iter]);

  always_ff @(posedge i_clk_cordic) begin
    if (i_cordic_start) begin
      x_r <= x0[NORM_W-1] ? -XY_W'(x0) : XY_W'(x0);
      y_r <= x0[NORM_W-1] ? -XY_W'(y0) : XY_W'(y0);
      t_r <= x0[NORM_W-1] ? T_W'(1 << (T_W - 1)) : '0;
    end else if (!y_r[XY_W-1]) begin
      x_r <= x_r + y_step;
      y_r <= y_r - x_step;
      t_r <= t_r + angle_step;
    end else begin
      x_r <= x_r - y_step;
      y_r <= y_r + x_step;
      t_r <= t_r - angle_step;
    end
  end

  // Form the frequency word, kept until the next stage ends
  logic signed [T_W-1:0] angle;
  logic signed [T_W+1:0] delta_sum;
  logic signed [T_W-1:0] delta_r;

  assign angle = zero_r ? T_W'(0) : t_r;
  assign delta_sum = (T_W + 2)'(angle) + ((T_W + 2)'(1) <<< (5'(i_delta_b) + 5'd1));

  always_ff @(posedge i_clk_delta) begin
    if (!i_rst_n) begin
      delta_r <= '0;
    end else begin
      delta_r <= T_W'(delta_sum >>> (5'(i_delta_b) + 5'd2));
    end
  end

  assign o_delta = delta_r;

`ifndef SYNTHESIS
  // The fourth power fits its width without a clamp
  assert property (@(posedge i_clk_sum_re) disable iff (!i_rst_n) u_raw == U_RAW_W'(u))
  else $error("hd_carrier_fe_pol: fourth power outside %0d bits", U_W);

  assert property (@(posedge i_clk_sum_im) disable iff (!i_rst_n) u_raw == U_RAW_W'(u))
  else $error("hd_carrier_fe_pol: fourth power outside %0d bits", U_W);

  // The product sum never overflows
  logic signed [P_W:0] pair_re_full;
  logic signed [P_W:0] pair_im_full;

  assign pair_re_full = (P_W + 1)'(pair_re_r) + (P_W + 1)'(prod);
  assign pair_im_full = i_pair_sub ? (P_W + 1)'(pair_im_r) - (P_W + 1)'(prod)
      : (P_W + 1)'(pair_im_r) + (P_W + 1)'(prod);

  assert property (@(posedge i_clk_pair_re) disable iff (!i_rst_n)
    !i_pair_zero |-> pair_re_full == (P_W + 1)'(P_W'(pair_re_full)))
  else $error("hd_carrier_fe_pol: product sum overflow");

  assert property (@(posedge i_clk_pair_im) disable iff (!i_rst_n)
    !i_pair_zero |-> pair_im_full == (P_W + 1)'(P_W'(pair_im_full)))
  else $error("hd_carrier_fe_pol: product sum overflow");

  // The normalized vector fits 17 bits
  assert property (@(posedge i_clk_cordic) disable iff (!i_rst_n)
    i_cordic_start |-> ((pair_re_r >>> shift_r) == P_W'(x0) && (pair_im_r >>> shift_r) == P_W'(y0)))
  else $error("hd_carrier_fe_pol: normalized product outside %0d bits", NORM_W);
`endif

endmodule
