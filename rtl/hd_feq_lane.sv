// Equalizer MAC lane

module hd_feq_lane
  import hd_pkg::*;
#(
    parameter int LANE_W = 35
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_test_en,
    input  logic               i_en,
    input  logic               i_valid,
    input  cplx_t              i_x,
    input  ctap_t              i_w,
    output logic  [LANE_W-1:0] o_re_sum,
    output logic  [LANE_W-1:0] o_re_carry,
    output logic  [LANE_W-1:0] o_im_sum,
    output logic  [LANE_W-1:0] o_im_carry
);

  localparam int DIGITS = SMP_W / 2;
  localparam int PICK_W = TAP_W + 1;
  localparam int N_PRODUCT_ROW = DIGITS + 1;
  localparam int N_ROW = 2 * N_PRODUCT_ROW;

  typedef booth_t [DIGITS-1:0] digits_t;
  typedef logic [N_PRODUCT_ROW-1:0][LANE_W-1:0] product_rows_t;
  typedef logic [N_ROW-1:0][LANE_W-1:0] part_rows_t;

  // Bits that the rows of one product can set
  function automatic product_rows_t product_mask();
    product_rows_t mask;
    mask = '0;
    for (int j = 0; j < DIGITS; j++) begin
      mask[j] = mask[j] | (LANE_W'({PICK_W{1'b1}}) << (2 * j));
      mask[j+1][2*j] = 1'b1;
    end
    return mask;
  endfunction

  // Pair the rows of two products by weight
  function automatic part_rows_t interleave(product_rows_t first, product_rows_t second);
    part_rows_t rows;
    for (int j = 0; j < N_PRODUCT_ROW; j++) begin
      rows[2*j]   = first[j];
      rows[2*j+1] = second[j];
    end
    return rows;
  endfunction

  localparam part_rows_t ROW_MASK = interleave(product_mask(), product_mask());

  logic clk_op;
  logic op_vld_r;
  cplx_t x_r;
  ctap_t w_r;

  digits_t re_digits;
  digits_t im_digits;
  digits_t im_digits_neg;
  part_rows_t re_rows;
  part_rows_t im_rows;

  // Valid of the operand stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_vld_r <= 1'b0;
    end else begin
      op_vld_r <= i_valid;
    end
  end

  // Register operands
  hd_clock_gate u_gate_op (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_op)
  );

  always_ff @(posedge clk_op) begin
    x_r <= i_x;
    w_r <= i_w;
  end

  // Recode the sample into radix-4 digits
  // A lane that is not valid gets zero digits, so its rows sum to the sign offsets alone.
  hd_booth #(
      .W(SMP_W)
  ) u_booth_re (
      .i_factor(x_r.re),
      .i_valid (op_vld_r),
      .o_digits(re_digits)
  );

  hd_booth #(
      .W(SMP_W)
  ) u_booth_im (
      .i_factor(x_r.im),
      .i_valid (op_vld_r),
      .o_digits(im_digits)
  );

  // Negate every digit
  function automatic digits_t negate(digits_t digits);
    digits_t negated;
    for (int j = 0; j < DIGITS; j++) begin
      negated[j] = '{neg: ~digits[j].neg, two: digits[j].two, one: digits[j].one};
    end
    return negated;
  endfunction

  assign im_digits_neg = negate(im_digits);

  // Pick the rows of one product
  // Each row flips its sign bit instead of extending it, so every row is a positive number.
  // The rows of one product sum to the product plus a fixed offset, which hd_feq removes
  // once per slot. The negate bit of digit j rides in the free low bits of row j+1.
  function automatic product_rows_t pick(digits_t digits, tap_t tap);
    product_rows_t rows;
    rows = '0;
    for (int j = 0; j < DIGITS; j++) begin
      logic [PICK_W-1:0] magnitude;
      logic [PICK_W-1:0] picked;
      if (digits[j].two) begin
        magnitude = PICK_W'(tap) << 1;
      end else if (digits[j].one) begin
        magnitude = PICK_W'(tap);
      end else begin
        magnitude = '0;
      end
      picked = magnitude ^ {PICK_W{digits[j].neg}};
      rows[j] = rows[j] | (LANE_W'({~picked[PICK_W-1], picked[PICK_W-2:0]}) << (2 * j));
      rows[j+1][2*j] = digits[j].neg;
    end
    return rows;
  endfunction

  // Real part xr*wr - xi*wi, imaginary part xr*wi + xi*wr
  assign re_rows = interleave(pick(re_digits, w_r.re), pick(im_digits_neg, w_r.im));
  assign im_rows = interleave(pick(re_digits, w_r.im), pick(im_digits, w_r.re));

  // Reduce each part to carry-save form
  hd_csa #(
      .N_ROW   (N_ROW),
      .W       (LANE_W),
      .ROW_MASK(ROW_MASK)
  ) u_csa_re (
      .i_clk_mid(1'b0),
      .i_clk_out(1'b0),
      .i_rows   (re_rows),
      .o_sum    (o_re_sum),
      .o_carry  (o_re_carry)
  );

  hd_csa #(
      .N_ROW   (N_ROW),
      .W       (LANE_W),
      .ROW_MASK(ROW_MASK)
  ) u_csa_im (
      .i_clk_mid(1'b0),
      .i_clk_out(1'b0),
      .i_rows   (im_rows),
      .o_sum    (o_im_sum),
      .o_carry  (o_im_carry)
  );

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (SMP_W % 2 == 0);
    assert (LANE_W >= PICK_W + 2 * DIGITS);
  end
`endif

endmodule
