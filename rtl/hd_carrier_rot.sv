// Carrier rotator of one polarization

module hd_carrier_rot
  import hd_pkg::*;
(
    input  logic                         i_clk_take,
    input  logic                         i_clk_hold,
    input  logic                         i_clk_direct,
    input  logic                         i_clk_mirror,
    input  logic                         i_clk_keep,
    input  logic                         i_clk_out,
    input  logic                         i_clk_first,
    input  logic                         i_clk_second,
    input  logic                         i_clk_energy,
    input  logic                         i_cycle_direct,
    input  logic                         i_cycle_mirror,
    input  cplx_t                        i_y,
    input  logic        [          11:0] i_index,
    output cplx_t                        o_z,
    output logic                         o_sat,
    output logic        [   2*SMP_W-1:0] o_energy,
    output logic signed [CAR_TRIG_W-1:0] o_trig_direct,
    output logic signed [CAR_TRIG_W-1:0] o_trig_mirror,
    output logic                         o_swap
);

  localparam int TABLE_W = CAR_TRIG_W - 1;
  localparam int INDEX_W = 12;
  localparam int ADDR_W = INDEX_W - 2;
  localparam int ROT_W = SMP_W + CAR_TRIG_W;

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

  // Hold the symbol for the energy and for the two rotation cycles
  cplx_t y_r1;
  cplx_t y_r5;

  always_ff @(posedge i_clk_take) y_r1 <= i_y;
  always_ff @(posedge i_clk_hold) y_r5 <= y_r1;

  // Cycles 5 and 6: one table read for the direct and one for the mirrored address
  logic [INDEX_W-1:0] index_5;
  logic [ADDR_W-1:0] address;
  logic [TABLE_W-1:0] table_value;
  logic [1:0] quadrant_r6;
  logic [ADDR_W-1:0] offset_r6;
  logic signed [CAR_TRIG_W-1:0] direct_r6;
  logic signed [CAR_TRIG_W-1:0] mirror_r7;

  assign index_5 = i_index;
  assign address = i_cycle_direct ? ~offset_r6 : index_5[ADDR_W-1:0];

  hd_sincos_rom u_rom (
      .i_addr(address),
      .o_data(table_value)
  );

  // The direct value is the sine in quadrants 0 and 2 and the cosine in 1 and 3.
  // It is negative in quadrants 1 and 2.
  always_ff @(posedge i_clk_direct) begin
    quadrant_r6 <= index_5[INDEX_W-1:ADDR_W];
    offset_r6 <= index_5[ADDR_W-1:0];
    direct_r6 <= (index_5[INDEX_W-1] ^ index_5[INDEX_W-2]) ? -$signed(
        {1'b0, table_value}
    ) : $signed(
        {1'b0, table_value}
    );
  end

  // The mirrored value takes the other role, negative in quadrants 2 and 3
  always_ff @(posedge i_clk_mirror) begin
    mirror_r7 <= quadrant_r6[1] ? -$signed({1'b0, table_value}) : $signed({1'b0, table_value});
  end

  // Shared products: squares in cycle 4, direct value in cycle 6, mirrored value in cycle 7
  logic signed [SMP_W-1:0] mul_re_a;
  logic signed [SMP_W-1:0] mul_im_a;
  logic signed [CAR_TRIG_W-1:0] mul_re_b;
  logic signed [CAR_TRIG_W-1:0] mul_im_b;
  logic signed [ROT_W-1:0] product_re;
  logic signed [ROT_W-1:0] product_im;

  always_comb begin
    mul_re_a = y_r5.re;
    mul_im_a = y_r5.im;
    mul_re_b = direct_r6;
    mul_im_b = direct_r6;
    if (i_cycle_mirror) begin
      mul_re_b = mirror_r7;
      mul_im_b = mirror_r7;
    end else if (!i_cycle_direct) begin
      mul_re_a = y_r1.re;
      mul_im_a = y_r1.im;
      mul_re_b = CAR_TRIG_W'(y_r1.re);
      mul_im_b = CAR_TRIG_W'(y_r1.im);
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

  // Energy of the symbol for the ring selection
  logic [2*SMP_W-1:0] energy_r7;

  always_ff @(posedge i_clk_energy) begin
    energy_r7 <= (2 * SMP_W)'(product_re) + (2 * SMP_W)'(product_im);
  end

  // Hold the direct products until the mirrored ones arrive
  logic signed [ROT_W-1:0] re_direct_r9;
  logic signed [ROT_W-1:0] im_direct_r9;

  always_ff @(posedge i_clk_keep) begin
    re_direct_r9 <= product_re;
    im_direct_r9 <= product_im;
  end

  // Cycle 9: sums, with the roles of the two values swapped in odd quadrants
  logic signed [ROT_W:0] z_re_9;
  logic signed [ROT_W:0] z_im_9;
  cplx_t z_r10;
  logic sat_r10;

  always_comb begin
    if (quadrant_r6[0]) begin
      z_re_9 = (ROT_W + 1)'(re_direct_r9) - (ROT_W + 1)'(product_im);
      z_im_9 = (ROT_W + 1)'(product_re) + (ROT_W + 1)'(im_direct_r9);
    end else begin
      z_re_9 = (ROT_W + 1)'(product_re) - (ROT_W + 1)'(im_direct_r9);
      z_im_9 = (ROT_W + 1)'(re_direct_r9) + (ROT_W + 1)'(product_im);
    end
  end

  always_ff @(posedge i_clk_out) begin
    z_r10.re <= round_sat(z_re_9);
    z_r10.im <= round_sat(z_im_9);
    sat_r10  <= round_clamps(z_re_9) || round_clamps(z_im_9);
  end

  assign o_z = z_r10;
  assign o_sat = sat_r10;
  assign o_energy = energy_r7;
  assign o_trig_direct = direct_r6;
  assign o_trig_mirror = mirror_r7;
  assign o_swap = quadrant_r6[0];

endmodule
