// Carrier error derotation and DD phase detector of one polarization

module hd_carrier_err
  import hd_pkg::*;
(
    input  logic                         i_clk_take,
    input  logic                         i_clk_direct,
    input  logic                         i_clk_sum,
    input  logic                         i_clk_hold,
    input  logic                         i_clk_first,
    input  logic                         i_clk_second,
    input  logic                         i_cycle_mirror,
    input  logic                         i_cycle_detect,
    input  cplx_t                        i_dec,
    input  cplx_t                        i_dec_err,
    input  logic signed [CAR_TRIG_W-1:0] i_trig_direct,
    input  logic signed [CAR_TRIG_W-1:0] i_trig_mirror,
    input  logic                         i_swap,
    output cplx_t                        o_err,
    output logic                         o_sat,
    output logic signed [  CAR_PD_W-1:0] o_pd
);

  localparam int TABLE_W = CAR_TRIG_W - 1;
  localparam int ROT_W = SMP_W + CAR_TRIG_W;
  localparam int PD_SHIFT = 6;

  function automatic smp_t round_sat(input logic signed [ROT_W:0] sum);
    logic signed [ROT_W:0] shifted;
    shifted = (sum + (ROT_W + 1)'(1 << (TABLE_W - 1))) >>> TABLE_W;
    if (shifted > (ROT_W + 1)'(32767)) begin
      return smp_t'(32767);
    end else if (shifted < -(ROT_W + 1)'(32768)) begin
      return smp_t'(-32768);
    end
    return smp_t'(shifted);
  endfunction

  function automatic logic round_clamps(input logic signed [ROT_W:0] sum);
    logic signed [ROT_W:0] shifted;
    shifted = (sum + (ROT_W + 1)'(1 << (TABLE_W - 1))) >>> TABLE_W;
    return (shifted > (ROT_W + 1)'(32767)) || (shifted < -(ROT_W + 1)'(32768));
  endfunction

  // Take the error, the decision and the mirrored value of the symbol
  cplx_t err_r1;
  cplx_t dec_r1;
  logic signed [CAR_TRIG_W-1:0] mirror_r1;
  logic swap_r1;

  always_ff @(posedge i_clk_take) begin
    err_r1 <= i_dec_err;
    dec_r1 <= i_dec;
    mirror_r1 <= i_trig_mirror;
    swap_r1 <= i_swap;
  end

  // Shared products: direct value in cycle 0, mirrored value in cycle 1, detector in cycle 2
  logic signed [SMP_W-1:0] mul_re_a;
  logic signed [SMP_W-1:0] mul_im_a;
  logic signed [CAR_TRIG_W-1:0] mul_re_b;
  logic signed [CAR_TRIG_W-1:0] mul_im_b;
  logic signed [ROT_W-1:0] product_re;
  logic signed [ROT_W-1:0] product_im;

  always_comb begin
    mul_re_a = err_r1.re;
    mul_im_a = err_r1.im;
    if (i_cycle_detect) begin
      mul_re_b = CAR_TRIG_W'(dec_r1.im);
      mul_im_b = CAR_TRIG_W'(dec_r1.re);
    end else if (i_cycle_mirror) begin
      mul_re_b = mirror_r1;
      mul_im_b = mirror_r1;
    end else begin
      mul_re_a = i_dec_err.re;
      mul_im_a = i_dec_err.im;
      mul_re_b = i_trig_direct;
      mul_im_b = i_trig_direct;
    end
  end

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (CAR_TRIG_W),
      .LO_W(8)
  ) u_mul_re (
      .i_clk_first (i_clk_first),
      .i_clk_second(i_clk_second),
      .i_a         (mul_re_a),
      .i_b         (mul_re_b),
      .o_p         (product_re)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (CAR_TRIG_W),
      .LO_W(8)
  ) u_mul_im (
      .i_clk_first (i_clk_first),
      .i_clk_second(i_clk_second),
      .i_a         (mul_im_a),
      .i_b         (mul_im_b),
      .o_p         (product_im)
  );

  // Hold the direct products until the mirrored ones arrive
  logic signed [ROT_W-1:0] re_direct_r3;
  logic signed [ROT_W-1:0] im_direct_r3;

  always_ff @(posedge i_clk_direct) begin
    re_direct_r3 <= product_re;
    im_direct_r3 <= product_im;
  end

  // Cycle 3: derotated error, the roles of the two values swapped in odd quadrants
  logic signed [ROT_W:0] err_re_3;
  logic signed [ROT_W:0] err_im_3;
  cplx_t err_r4;
  logic sat_r4;

  always_comb begin
    if (swap_r1) begin
      err_re_3 = (ROT_W + 1)'(re_direct_r3) + (ROT_W + 1)'(product_im);
      err_im_3 = (ROT_W + 1)'(im_direct_r3) - (ROT_W + 1)'(product_re);
    end else begin
      err_re_3 = (ROT_W + 1)'(product_re) + (ROT_W + 1)'(im_direct_r3);
      err_im_3 = (ROT_W + 1)'(product_im) - (ROT_W + 1)'(re_direct_r3);
    end
  end

  always_ff @(posedge i_clk_sum) begin
    err_r4.re <= round_sat(err_re_3);
    err_r4.im <= round_sat(err_im_3);
    sat_r4 <= round_clamps(err_re_3) || round_clamps(err_im_3);
  end

  // Cycle 4: detector output, held for the queue push
  logic signed [ROT_W:0] cross_4;
  logic signed [CAR_PD_W-1:0] pd_r5;

  assign cross_4 = (ROT_W + 1)'(product_re) - (ROT_W + 1)'(product_im);

  always_ff @(posedge i_clk_hold) begin
    pd_r5 <= CAR_PD_W'((cross_4 + (ROT_W + 1)'(1 << (PD_SHIFT - 1))) >>> PD_SHIFT);
  end

  assign o_err = err_r4;
  assign o_sat = sat_r4;
  assign o_pd  = pd_r5;

endmodule
