// Rotator sum mutant proof

package hd_carrier_rot_mut_pkg;
  import hd_pkg::*;

  localparam int ROT_W = SMP_W + CAR_TRIG_W;
  localparam int LO_W = 8;
  localparam int HI_W = CAR_TRIG_W - LO_W;
  localparam logic signed [CAR_TRIG_W-1:0] TRIG_MIN = {1'b1, {(CAR_TRIG_W - 1) {1'b0}}};

  typedef logic signed [SMP_W+LO_W:0] low_t;
  typedef logic signed [SMP_W+HI_W-1:0] high_t;
  typedef logic signed [ROT_W-1:0] product_t;

  // Partial products and their sum, as the two multiplier stages form them
  function automatic low_t low_of(input logic signed [SMP_W-1:0] a,
                                  input logic signed [CAR_TRIG_W-1:0] b);
    return (SMP_W + LO_W + 1)'(a) * $signed({1'b0, b[LO_W-1:0]});
  endfunction

  function automatic high_t high_of(input logic signed [SMP_W-1:0] a,
                                    input logic signed [CAR_TRIG_W-1:0] b);
    return (SMP_W + HI_W)'(a) * (SMP_W + HI_W)'($signed(b[CAR_TRIG_W-1:LO_W]));
  endfunction

  function automatic product_t sum_of(input low_t low, input high_t high);
    return ROT_W'(low) + (ROT_W'(high) <<< LO_W);
  endfunction

  // M31: dropping the top bit of the product leaves the sum unchanged
  function automatic logic top_bit_redundant(input product_t product);
    return (ROT_W + 1)'((ROT_W - 1)'(product)) == (ROT_W + 1)'(product);
  endfunction
endpackage

// Range lemma: the product of any sample and any table value other than -2^16 keeps its top bit
// redundant. It is proved on its own, because the solver handles it well only without the unit
// around it.
module hd_carrier_rot_mut_lemma
  import hd_pkg::*;
  import hd_carrier_rot_mut_pkg::*;
(
    input logic signed [     SMP_W-1:0] any_a,
    input logic signed [CAR_TRIG_W-1:0] any_b
);

  always_comb begin
    p_range_lemma :
    assert (any_b == TRIG_MIN || top_bit_redundant(
        sum_of(low_of(any_a, any_b), high_of(any_a, any_b))
    ));
  end

endmodule

module hd_carrier_rot_mut_wrap
  import hd_pkg::*;
  import hd_carrier_rot_mut_pkg::*;
(
    input logic         any_clk_take,
    input logic         any_clk_hold,
    input logic         any_clk_direct,
    input logic         any_clk_mirror,
    input logic         any_clk_keep,
    input logic         any_clk_out,
    input logic         any_clk_first,
    input logic         any_clk_second,
    input logic         any_clk_energy,
    input logic         any_cycle_direct,
    input logic         any_cycle_mirror,
    input cplx_t        any_y,
    input logic  [11:0] any_index
);

  // Let every clock of the unit run on its own, which covers every order the carrier can give them.
  // The proof cuts the sine table loose, so it holds for any table contents.
  cplx_t z;
  logic sat;
  logic [2*SMP_W-1:0] energy;
  logic signed [CAR_TRIG_W-1:0] trig_direct;
  logic signed [CAR_TRIG_W-1:0] trig_mirror;
  logic swap;

  hd_carrier_rot u_dut (
      .i_clk_take    (any_clk_take),
      .i_clk_hold    (any_clk_hold),
      .i_clk_direct  (any_clk_direct),
      .i_clk_mirror  (any_clk_mirror),
      .i_clk_keep    (any_clk_keep),
      .i_clk_out     (any_clk_out),
      .i_clk_first   (any_clk_first),
      .i_clk_second  (any_clk_second),
      .i_clk_energy  (any_clk_energy),
      .i_cycle_direct(any_cycle_direct),
      .i_cycle_mirror(any_cycle_mirror),
      .i_y           (any_y),
      .i_index       (any_index),
      .o_z           (z),
      .o_sat         (sat),
      .o_energy      (energy),
      .o_trig_direct (trig_direct),
      .o_trig_mirror (trig_mirror),
      .o_swap        (swap)
  );

  // Note the first load of each table register, because the unit has no reset
  logic direct_loaded = 1'b0;
  logic mirror_loaded = 1'b0;

  always_ff @(posedge any_clk_direct) direct_loaded <= 1'b1;
  always_ff @(posedge any_clk_mirror) mirror_loaded <= 1'b1;

  // Follow whether each stage of the H multiplier holds a product of loaded operands
  logic operand_ok;
  logic first_ok = 1'b0;
  logic second_ok = 1'b0;

  assign operand_ok = any_cycle_mirror ? mirror_loaded : (!any_cycle_direct || direct_loaded);

  always_ff @(posedge any_clk_first) first_ok <= operand_ok;
  always_ff @(posedge any_clk_second) second_ok <= first_ok;

  // Use the range lemma, proved by the task lemma, on the operands of the multiplier.
  // It is stated on the multiplier's own inputs, so that after flattening the solver sees the same
  // partial products as in the unit and never has to match two multipliers.
  always_comb begin
    a_range_lemma :
    assume (u_dut.mul_re_b == TRIG_MIN || top_bit_redundant(
        sum_of(low_of(u_dut.mul_re_a, u_dut.mul_re_b), high_of(u_dut.mul_re_a, u_dut.mul_re_b))
    ));
  end

  // Check the table values, the operands and the range of both stages
  always_comb begin
    p_direct_range : assert (!direct_loaded || u_dut.direct_r6 != TRIG_MIN);
    p_mirror_range : assert (!mirror_loaded || u_dut.mirror_r7 != TRIG_MIN);
    p_operand : assert (!operand_ok || u_dut.mul_re_b != TRIG_MIN);
    p_partial :
    assert (!first_ok || top_bit_redundant(sum_of(u_dut.u_mul_re.low_r, u_dut.u_mul_re.high_r)));

    // M31: dropping the top bit of the product leaves the sum unchanged
    p_m31_equivalent : assert (!second_ok || top_bit_redundant(u_dut.product_re));
  end

endmodule
