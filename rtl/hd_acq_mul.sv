// Acquisition two-stage signed multiplier

module hd_acq_mul #(
    parameter int A_W  = 16,
    parameter int B_W  = 16,
    parameter int LO_W = 8
) (
    input  logic                      i_clk,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_p
);

  localparam int HI_W = B_W - LO_W;

  logic signed [  A_W+LO_W:0] low_r;
  logic signed [A_W+HI_W-1:0] high_r;

  // Form partial products, the low part of i_b is unsigned
  always_ff @(posedge i_clk) begin
    low_r  <= (A_W + LO_W + 1)'(i_a) * $signed({1'b0, i_b[LO_W-1:0]});
    high_r <= (A_W + HI_W)'(i_a) * (A_W + HI_W)'($signed(i_b[B_W-1:LO_W]));
  end

  // Add the partial products
  always_ff @(posedge i_clk) begin
    o_p <= (A_W + B_W)'(low_r) + ((A_W + B_W)'(high_r) <<< LO_W);
  end

endmodule
