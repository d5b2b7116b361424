// Equalizer carry-save adder tree

module hd_feq_tree #(
    parameter int N_ROW = 64,
    parameter int IN_W = 35,
    parameter int OUT_W = 40,
    parameter int HEAD_LEVELS = 6
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_test_en,
    input  logic                       i_en,
    input  logic                       i_valid,
    input  logic [N_ROW-1:0][IN_W-1:0] i_re,
    input  logic [N_ROW-1:0][IN_W-1:0] i_im,
    output logic                       o_valid,
    output logic [OUT_W-1:0]           o_re_sum,
    output logic [OUT_W-1:0]           o_re_carry,
    output logic [OUT_W-1:0]           o_im_sum,
    output logic [OUT_W-1:0]           o_im_carry
);

  typedef logic [N_ROW-1:0][OUT_W-1:0] rows_t;

  // Lane rows are positive and zero above IN_W
  // Their sum fits in OUT_W bits, so no carry of the reduction is ever lost.
  localparam rows_t ROW_MASK = {N_ROW{OUT_W'({IN_W{1'b1}})}};

  function automatic rows_t widen(logic [N_ROW-1:0][IN_W-1:0] rows_in);
    rows_t rows;
    for (int row = 0; row < N_ROW; row++) begin
      rows[row] = OUT_W'(rows_in[row]);
    end
    return rows;
  endfunction

  logic clk_mid;
  logic clk_out;
  logic mid_vld_r;
  logic out_vld_r;

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_vld_r <= 1'b0;
      out_vld_r <= 1'b0;
    end else begin
      mid_vld_r <= i_valid;
      out_vld_r <= mid_vld_r;
    end
  end

  // Reduce each part in two register stages
  hd_clock_gate u_gate_mid (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mid)
  );

  hd_clock_gate u_gate_out (
      .i_clk    (i_clk),
      .i_en     ((i_en & mid_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_out)
  );

  hd_csa #(
      .N_ROW       (N_ROW),
      .W           (OUT_W),
      .ROW_MASK    (ROW_MASK),
      .CONSTANT_ROW(1'b0),
      .HEAD_LEVELS (HEAD_LEVELS)
  ) u_csa_re (
      .i_clk_mid(clk_mid),
      .i_clk_out(clk_out),
      .i_rows   (widen(i_re)),
      .o_sum    (o_re_sum),
      .o_carry  (o_re_carry)
  );

  hd_csa #(
      .N_ROW       (N_ROW),
      .W           (OUT_W),
      .ROW_MASK    (ROW_MASK),
      .CONSTANT_ROW(1'b0),
      .HEAD_LEVELS (HEAD_LEVELS)
  ) u_csa_im (
      .i_clk_mid(clk_mid),
      .i_clk_out(clk_out),
      .i_rows   (widen(i_im)),
      .o_sum    (o_im_sum),
      .o_carry  (o_im_carry)
  );

  assign o_valid = out_vld_r;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (N_ROW >= 3);
    assert (HEAD_LEVELS >= 1);
  end
`endif

endmodule
