// Section output turned back into the equalizer frame

module hd_carrier_derot
  import hd_pkg::*;
(
    input  logic                         i_clk_take,
    input  logic                         i_clk_first,
    input  logic                         i_clk_second,
    input  logic                         i_clk_sum,
    input  cplx_t                        i_z,
    input  logic signed [CAR_TRIG_W-1:0] i_trig_direct,
    input  logic signed [CAR_TRIG_W-1:0] i_trig_mirror,
    input  logic                         i_swap,
    output cplx_t                        o_y
);

  localparam int TABLE_W = CAR_TRIG_W - 1;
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

  // Cycle 0: take z and the table values of its symbol
  cplx_t z_r1;
  logic signed [CAR_TRIG_W-1:0] direct_r1;
  logic signed [CAR_TRIG_W-1:0] mirror_r1;
  logic swap_r1;

  always_ff @(posedge i_clk_take) begin
    z_r1      <= i_z;
    direct_r1 <= i_trig_direct;
    mirror_r1 <= i_trig_mirror;
    swap_r1   <= i_swap;
  end

  // Cycles 1 and 2: four products
  logic signed [ROT_W-1:0] re_direct;
  logic signed [ROT_W-1:0] im_direct;
  logic signed [ROT_W-1:0] re_mirror;
  logic signed [ROT_W-1:0] im_mirror;

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (CAR_TRIG_W),
      .LO_W(8)
  ) u_mul_re_direct (
      .i_clk_first (i_clk_first),
      .i_clk_second(i_clk_second),
      .i_a         (z_r1.re),
      .i_b         (direct_r1),
      .o_p         (re_direct)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (CAR_TRIG_W),
      .LO_W(8)
  ) u_mul_im_direct (
      .i_clk_first (i_clk_first),
      .i_clk_second(i_clk_second),
      .i_a         (z_r1.im),
      .i_b         (direct_r1),
      .o_p         (im_direct)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (CAR_TRIG_W),
      .LO_W(8)
  ) u_mul_re_mirror (
      .i_clk_first (i_clk_first),
      .i_clk_second(i_clk_second),
      .i_a         (z_r1.re),
      .i_b         (mirror_r1),
      .o_p         (re_mirror)
  );

  hd_carrier_mul #(
      .A_W (SMP_W),
      .B_W (CAR_TRIG_W),
      .LO_W(8)
  ) u_mul_im_mirror (
      .i_clk_first (i_clk_first),
      .i_clk_second(i_clk_second),
      .i_a         (z_r1.im),
      .i_b         (mirror_r1),
      .o_p         (im_mirror)
  );

  // Cycle 3: sum, the roles of the two values swapped in odd quadrants, as for the error
  logic signed [ROT_W:0] y_re_3;
  logic signed [ROT_W:0] y_im_3;
  cplx_t y_r4;

  always_comb begin
    if (swap_r1) begin
      y_re_3 = (ROT_W + 1)'(re_direct) + (ROT_W + 1)'(im_mirror);
      y_im_3 = (ROT_W + 1)'(im_direct) - (ROT_W + 1)'(re_mirror);
    end else begin
      y_re_3 = (ROT_W + 1)'(re_mirror) + (ROT_W + 1)'(im_direct);
      y_im_3 = (ROT_W + 1)'(im_mirror) - (ROT_W + 1)'(re_direct);
    end
  end

  always_ff @(posedge i_clk_sum) begin
    y_r4.re <= round_sat(y_re_3);
    y_r4.im <= round_sat(y_im_3);
  end

  assign o_y = y_r4;

endmodule
