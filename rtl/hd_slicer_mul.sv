// Slicer two-stage multiplier

module hd_slicer_mul #(
    parameter int A_W  = 11,
    parameter int B_W  = 16,
    parameter int LO_W = 8
) (
    input  logic               i_clk_first,
    input  logic               i_clk_second,
    input  logic [    A_W-1:0] i_a,
    input  logic [    B_W-1:0] i_b,
    output logic [A_W+B_W-1:0] o_p
);

  localparam int HI_W = B_W - LO_W;

  logic [A_W+LO_W-1:0] low_r;
  logic [A_W+HI_W-1:0] high_r;
  logic [ A_W+B_W-1:0] product_r;

  // Partial products
  always_ff @(posedge i_clk_first) begin
    low_r  <= (A_W + LO_W)'(i_a) * (A_W + LO_W)'(i_b[LO_W-1:0]);
    high_r <= (A_W + HI_W)'(i_a) * (A_W + HI_W)'(i_b[B_W-1:LO_W]);
  end

  // Sum
  always_ff @(posedge i_clk_second) begin
    product_r <= (A_W + B_W)'(low_r) + ((A_W + B_W)'(high_r) << LO_W);
  end

  assign o_p = product_r;

endmodule
