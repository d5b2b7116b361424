// Equalizer MAC lane

module hd_feq_lane
  import hd_pkg::*;
#(
    parameter int LANE_W = SMP_W + TAP_W + 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_test_en,
    input  logic               i_en,
    input  logic               i_valid,
    input  cplx_t              i_x,
    input  ctap_t              i_w,
    output logic  [LANE_W-1:0] o_re,
    output logic  [LANE_W-1:0] o_im
);

  localparam int SPLIT = 9;
  localparam int PART_W = SMP_W + SPLIT + 1;
  localparam int PROD_W = SMP_W + TAP_W;

  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  // Split tap, signed upper and unsigned lower part
  typedef struct packed {
    part_t hi;
    part_t lo;
  } split_t;

  logic clk_op;
  logic clk_part;
  logic clk_prod;
  logic clk_cplx;

  logic op_vld_r;
  logic part_vld_r;
  logic prod_vld_r;
  logic cplx_vld_r;

  cplx_t x_r;
  ctap_t w_r;

  split_t rr_r;
  split_t ii_r;
  split_t ri_r;
  split_t ir_r;

  prod_t rr_prod_r;
  prod_t ii_prod_r;
  prod_t ri_prod_r;
  prod_t ir_prod_r;

  logic [LANE_W-1:0] re_r;
  logic [LANE_W-1:0] im_r;

  // Valid chain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_vld_r   <= 1'b0;
      part_vld_r <= 1'b0;
      prod_vld_r <= 1'b0;
      cplx_vld_r <= 1'b0;
    end else begin
      op_vld_r   <= i_valid;
      part_vld_r <= op_vld_r;
      prod_vld_r <= part_vld_r;
      cplx_vld_r <= prod_vld_r;
    end
  end

  // Stage clock gates
  hd_clock_gate u_gate_op (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_op)
  );

  hd_clock_gate u_gate_part (
      .i_clk    (i_clk),
      .i_en     ((i_en & op_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_part)
  );

  hd_clock_gate u_gate_prod (
      .i_clk    (i_clk),
      .i_en     ((i_en & part_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_prod)
  );

  hd_clock_gate u_gate_cplx (
      .i_clk    (i_clk),
      .i_en     ((i_en & prod_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cplx)
  );

  // Register operands
  always_ff @(posedge clk_op) begin
    x_r <= i_x;
    w_r <= i_w;
  end

  // Form partial products, first half of each multiply
  function automatic split_t multiply_part(smp_t x, tap_t w);
    split_t part;
    part.hi = PART_W'(x) * PART_W'($signed(w[TAP_W-1:SPLIT]));
    part.lo = PART_W'(x) * PART_W'($signed({1'b0, w[SPLIT-1:0]}));
    return part;
  endfunction

  always_ff @(posedge clk_part) begin
    rr_r <= multiply_part(x_r.re, w_r.re);
    ii_r <= multiply_part(x_r.im, w_r.im);
    ri_r <= multiply_part(x_r.re, w_r.im);
    ir_r <= multiply_part(x_r.im, w_r.re);
  end

  // Combine partial products
  function automatic prod_t combine(split_t part);
    return (PROD_W'($signed(part.hi)) <<< SPLIT) + PROD_W'($signed(part.lo));
  endfunction

  always_ff @(posedge clk_prod) begin
    rr_prod_r <= combine(rr_r);
    ii_prod_r <= combine(ii_r);
    ri_prod_r <= combine(ri_r);
    ir_prod_r <= combine(ir_r);
  end

  // Form complex product
  always_ff @(posedge clk_cplx) begin
    re_r <= unsigned'(LANE_W'(rr_prod_r) - LANE_W'(ii_prod_r));
    im_r <= unsigned'(LANE_W'(ri_prod_r) + LANE_W'(ir_prod_r));
  end

  // Idle or disabled lane adds zero
  assign o_re = cplx_vld_r ? re_r : '0;
  assign o_im = cplx_vld_r ? im_r : '0;

endmodule
