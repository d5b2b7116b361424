// Carrier error derotation and DD phase detector of one polarization

module hd_carrier_err
  import hd_pkg::*;
(
    input  logic                         i_rst_n,
    input  logic                         i_clk_take,
    input  logic                         i_clk_direct,
    input  logic                         i_clk_sum,
    input  logic                         i_clk_hold,
    input  logic                         i_clk_first,
    input  logic                         i_clk_second,
    input  logic                         i_clk_index_first,
    input  logic                         i_clk_index_second,
    input  logic                         i_clk_weight_first,
    input  logic                         i_clk_weight_second,
    input  logic                         i_cycle_mirror,
    input  logic                         i_cycle_detect,
    input  order_t                       i_order,
    input  logic                         i_weight_en,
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
  localparam int LEVEL_W = SMP_W + 1;
  localparam int RECIP_W = 11;
  localparam int INDEX_LSB = 16;
  localparam int INDEX_W = 5;
  localparam int WEIGHT_SHIFT = 8;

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

  function automatic logic [SMP_W-1:0] magnitude(input smp_t value);
    return value[SMP_W-1] ? SMP_W'(-value) : SMP_W'(value);
  endfunction

  // Take the error, the decision and the mirrored value of the symbol
  cplx_t err_r1;
  cplx_t dec_r1;
  logic signed [CAR_TRIG_W-1:0] mirror_r1;
  logic swap_r1;
  order_t order_r1;
  logic weight_en_r1;
  logic [SMP_W-1:0] level_r1;
  logic [SMP_W-1:0] level_re;
  logic [SMP_W-1:0] level_im;

  assign level_re = magnitude(i_dec.re);
  assign level_im = magnitude(i_dec.im);

  always_ff @(posedge i_clk_take) begin
    err_r1 <= i_dec_err;
    dec_r1 <= i_dec;
    mirror_r1 <= i_trig_mirror;
    swap_r1 <= i_swap;
    order_r1 <= i_order;
    weight_en_r1 <= i_weight_en;
    level_r1 <= (level_re > level_im) ? level_re : level_im;
  end

  // Cycles 1 and 2: level index (m - 1) / 2 of the larger part, by the reciprocal of 2a
  logic signed [LEVEL_W+RECIP_W-1:0] index_product;

  hd_carrier_mul #(
      .A_W (LEVEL_W),
      .B_W (RECIP_W),
      .LO_W(5)
  ) u_mul_index (
      .i_clk_first (i_clk_index_first),
      .i_clk_second(i_clk_index_second),
      .i_a         ($signed({1'b0, level_r1})),
      .i_b         (RECIP_W'(car_dd_recip(order_r1))),
      .o_p         (index_product)
  );

  // Cycle 3: weight of the level, or one when weighting is off
  logic signed [CAR_DD_WEIGHT_W-1:0] weight_r4;
  logic [INDEX_W-1:0] index_3;

  assign index_3 = index_product[INDEX_LSB+:INDEX_W];

  always_ff @(posedge i_clk_sum) begin
    if (weight_en_r1) begin
      weight_r4 <= CAR_DD_WEIGHT_W'(car_dd_weight(order_r1, index_3));
    end else begin
      weight_r4 <= CAR_DD_WEIGHT_W'(1 << WEIGHT_SHIFT);
    end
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

  // Cycle 4: raw detector output
  logic signed [ROT_W:0] cross_4;
  logic signed [CAR_PD_W-1:0] raw_r5;

  assign cross_4 = (ROT_W + 1)'(product_re) - (ROT_W + 1)'(product_im);

  always_ff @(posedge i_clk_hold) begin
    raw_r5 <= CAR_PD_W'((cross_4 + (ROT_W + 1)'(1 << (PD_SHIFT - 1))) >>> PD_SHIFT);
  end

  // Cycles 5 and 6: weighted output, held for the queue push in cycle 7
  logic signed [CAR_PD_W+CAR_DD_WEIGHT_W-1:0] weighted;

  hd_carrier_mul #(
      .A_W (CAR_PD_W),
      .B_W (CAR_DD_WEIGHT_W),
      .LO_W(8),
      .RND (1 << (WEIGHT_SHIFT - 1))
  ) u_mul_weight (
      .i_clk_first (i_clk_weight_first),
      .i_clk_second(i_clk_weight_second),
      .i_a         (raw_r5),
      .i_b         (weight_r4),
      .o_p         (weighted)
  );

  // The generator bounds the weighted output to the detector width, so only the low bits are kept
  logic unused_weighted;

  assign unused_weighted = ^{weighted[CAR_PD_W+CAR_DD_WEIGHT_W-1:CAR_PD_W+WEIGHT_SHIFT],
                             weighted[WEIGHT_SHIFT-1:0], index_product[LEVEL_W+RECIP_W-1:INDEX_LSB+INDEX_W],
                             index_product[INDEX_LSB-1:0]};

  assign o_err = err_r4;
  assign o_sat = sat_r4;
  assign o_pd = weighted[WEIGHT_SHIFT+:CAR_PD_W];

`ifndef SYNTHESIS
  // Weighted output within the detector width, checked when the next symbol replaces it
  logic [CAR_DD_WEIGHT_W-WEIGHT_SHIFT:0] weighted_top;
  logic weighted_valid_r;

  assign weighted_top = weighted[CAR_PD_W+CAR_DD_WEIGHT_W-1:CAR_PD_W+WEIGHT_SHIFT-1];

  always_ff @(posedge i_clk_weight_second) begin
    weighted_valid_r <= i_rst_n;
  end

  assert property (@(posedge i_clk_weight_second) disable iff (!i_rst_n)
    weighted_valid_r |-> (&weighted_top) || !(|weighted_top))
  else $error("hd_carrier_err: weighted DD detector output beyond %0d bits", CAR_PD_W);
`endif

endmodule
