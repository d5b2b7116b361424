// Sum of signed squares in carry-save form

module hd_adapt_square #(
    parameter int W = 18,
    parameter int N_VALUE = 2,
    parameter int SUM_W = 2 * W,
    parameter bit OFFSET = 1'b0
) (
    input  logic signed [N_VALUE-1:0][W-1:0] i_values,
    input  logic        [  SUM_W-1:0]        i_offset,
    output logic        [  SUM_W-1:0]        o_sum,
    output logic        [  SUM_W-1:0]        o_carry
);

  localparam int N_ROW = N_VALUE * W + 1;

  // Bits that a row of one square can set
  function automatic logic [N_ROW-1:0][SUM_W-1:0] row_mask();
    logic [N_ROW-1:0][SUM_W-1:0] mask;
    mask = '0;
    for (int value = 0; value < N_VALUE; value++) begin
      for (int i = 0; i < W - 1; i++) begin
        mask[value*W+i] = (SUM_W'((1 << (W - 2 - i)) - 1) << (2 * i + 2)) | (SUM_W'(1) << (2 * i));
      end
      mask[value*W+W-1] = SUM_W'((1 << W) - 1);
    end
    mask[N_ROW-1] = OFFSET ? '1 : '0;
    return mask;
  endfunction

  logic [N_ROW-1:0][SUM_W-1:0] rows;

  // Fold the symmetric products of each square
  // A negative value is squared as y = ~value, because value^2 = y^2 + 2y + 1. Row i holds
  // y_i * 2^2i and y_i * y_j * 2^(i+j+1) for j > i.
  always_comb begin
    for (int value = 0; value < N_VALUE; value++) begin
      logic negative;
      logic [W-2:0] magnitude;
      negative  = i_values[value][W-1];
      magnitude = i_values[value][W-2:0] ^ {(W - 1) {negative}};
      for (int i = 0; i < W - 1; i++) begin
        logic [SUM_W-1:0] upper;
        upper = SUM_W'(magnitude >> (i + 1)) << (2 * i + 2);
        rows[value*W+i] = magnitude[i] ? (upper | (SUM_W'(1) << (2 * i))) : '0;
      end
      rows[value*W+W-1] = negative ? SUM_W'({magnitude, 1'b1}) : '0;
    end
    rows[N_ROW-1] = i_offset;
  end

  hd_csa #(
      .N_ROW   (N_ROW),
      .W       (SUM_W),
      .ROW_MASK(row_mask())
  ) u_csa (
      .i_clk_mid(1'b0),
      .i_clk_out(1'b0),
      .i_rows   (rows),
      .o_sum    (o_sum),
      .o_carry  (o_carry)
  );

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (SUM_W >= 2 * W - 1);
  end
`endif

endmodule
