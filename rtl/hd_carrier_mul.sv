// Carrier two-stage signed multiplier

module hd_carrier_mul #(
    parameter int A_W  = 16,
    parameter int B_W  = 17,
    parameter int LO_W = 8,
    parameter int RND  = 0
) (
    input  logic                      i_clk_first,
    input  logic                      i_clk_second,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_p
);

  localparam int HI_W = B_W - LO_W;
  localparam int P_W = A_W + B_W;

  logic signed [A_W+LO_W:0] low_r;
  logic signed [A_W+HI_W-1:0] high_r;
  logic signed [P_W-1:0] product_r;

  // Partial products, the low part of i_b is unsigned
  always_ff @(posedge i_clk_first) begin
    low_r  <= (A_W + LO_W + 1)'(i_a) * $signed({1'b0, i_b[LO_W-1:0]});
    high_r <= (A_W + HI_W)'(i_a) * (A_W + HI_W)'($signed(i_b[B_W-1:LO_W]));
  end

  // Sum with the rounding constant
  always_ff @(posedge i_clk_second) begin
    product_r <= P_W'(low_r) + (P_W'(high_r) <<< LO_W) + P_W'(RND);
  end

  assign o_p = product_r;

endmodule
