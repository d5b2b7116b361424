// Front end two-stage multiplier

module hd_front_mul #(
    parameter int A_W = 16,
    parameter int B_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic signed [    A_W-1:0] i_a,
    input  logic signed [    B_W-1:0] i_b,
    output logic signed [A_W+B_W-1:0] o_p
);

  localparam int LO_W = B_W / 2;
  localparam int HI_W = B_W - LO_W;

  logic signed [A_W+LO_W:0] part_lo_nxt, part_lo_r;
  logic signed [A_W+HI_W-1:0] part_hi_nxt, part_hi_r;
  logic signed [A_W+B_W-1:0] prod_nxt, prod_r;

  // Split the multiplier into an unsigned low half and a signed high half
  always_comb begin
    part_lo_nxt = (A_W + LO_W + 1)'(i_a) * (A_W + LO_W + 1)'($signed({1'b0, i_b[LO_W-1:0]}));
    part_hi_nxt = (A_W + HI_W)'(i_a) * (A_W + HI_W)'($signed(i_b[B_W-1:LO_W]));
  end

  // Combine the partial products
  always_comb begin
    prod_nxt = ((A_W + B_W)'(part_hi_r) <<< LO_W) + (A_W + B_W)'(part_lo_r);
  end

  always_ff @(posedge i_clk) begin
    part_lo_r <= part_lo_nxt;
    part_hi_r <= part_hi_nxt;
    prod_r    <= prod_nxt;
  end

  assign o_p = prod_r;

`ifndef SYNTHESIS
  logic [1:0] reset_hist_r;
  logic signed [A_W+B_W-1:0] expect_s1_r;
  logic signed [A_W+B_W-1:0] expect_s2_r;

  // Model the product two cycles behind the operands
  always_ff @(posedge i_clk) begin
    reset_hist_r <= {reset_hist_r[0], i_rst_n};
    expect_s1_r  <= (A_W + B_W)'(i_a) * (A_W + B_W)'(i_b);
    expect_s2_r  <= expect_s1_r;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) &reset_hist_r |-> o_p == expect_s2_r)
  else $error("hd_front_mul: product differs from a * b");
`endif

endmodule
