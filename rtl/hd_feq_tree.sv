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

  // Rows left after a number of 3:2 levels
  function automatic int rows_after(int levels);
    int rows;
    rows = N_ROW;
    for (int level = 0; level < levels; level++) begin
      rows = (rows / 3) * 2 + rows % 3;
    end
    return rows;
  endfunction

  function automatic int level_count();
    int levels;
    levels = 0;
    while (rows_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int N_LEVEL = level_count();
  localparam int N_HEAD = (HEAD_LEVELS < N_LEVEL) ? HEAD_LEVELS : N_LEVEL - 1;
  localparam int N_MID = rows_after(N_HEAD);

  // Run 3:2 levels from first to last, modulo 2^OUT_W
  // The rows are positive and their sum fits in OUT_W bits, so no carry is ever lost.
  function automatic rows_t reduce(rows_t rows_in, int first, int last);
    rows_t rows;
    rows_t next;
    rows = rows_in;
    for (int level = first; level < last; level++) begin
      next = '0;
      for (int group = 0; group < rows_after(level) / 3; group++) begin
        next[2*group] = rows[3*group] ^ rows[3*group+1] ^ rows[3*group+2];
        next[2*group+1] = ((rows[3*group] & rows[3*group+1]) |
                           (rows[3*group] & rows[3*group+2]) |
                           (rows[3*group+1] & rows[3*group+2])) << 1;
      end
      for (int rest = 0; rest < rows_after(level) % 3; rest++) begin
        next[2*(rows_after(level)/3)+rest] = rows[3*(rows_after(level)/3)+rest];
      end
      rows = next;
    end
    return rows;
  endfunction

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
  logic [N_MID-1:0][OUT_W-1:0] re_head;
  logic [N_MID-1:0][OUT_W-1:0] im_head;
  rows_t re_tail;
  rows_t im_tail;
  logic [N_MID-1:0][OUT_W-1:0] re_mid_r;
  logic [N_MID-1:0][OUT_W-1:0] im_mid_r;
  logic [OUT_W-1:0] re_sum_r;
  logic [OUT_W-1:0] re_carry_r;
  logic [OUT_W-1:0] im_sum_r;
  logic [OUT_W-1:0] im_carry_r;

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

  // Reduce the lane rows to the middle register
  always_comb begin
    rows_t re_rows;
    rows_t im_rows;
    re_rows = widen(i_re);
    im_rows = widen(i_im);
    re_rows = reduce(re_rows, 0, N_HEAD);
    im_rows = reduce(im_rows, 0, N_HEAD);
    re_head = re_rows[N_MID-1:0];
    im_head = im_rows[N_MID-1:0];
  end

  hd_clock_gate u_gate_mid (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mid)
  );

  always_ff @(posedge clk_mid) begin
    re_mid_r <= re_head;
    im_mid_r <= im_head;
  end

  // Reduce the rest to a sum and a carry
  always_comb begin
    re_tail = '0;
    im_tail = '0;
    re_tail[N_MID-1:0] = re_mid_r;
    im_tail[N_MID-1:0] = im_mid_r;
    re_tail = reduce(re_tail, N_HEAD, N_LEVEL);
    im_tail = reduce(im_tail, N_HEAD, N_LEVEL);
  end

  hd_clock_gate u_gate_out (
      .i_clk    (i_clk),
      .i_en     ((i_en & mid_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_out)
  );

  always_ff @(posedge clk_out) begin
    re_sum_r   <= re_tail[0];
    re_carry_r <= re_tail[1];
    im_sum_r   <= im_tail[0];
    im_carry_r <= im_tail[1];
  end

  assign o_valid    = out_vld_r;
  assign o_re_sum   = re_sum_r;
  assign o_re_carry = re_carry_r;
  assign o_im_sum   = im_sum_r;
  assign o_im_carry = im_carry_r;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (N_ROW >= 3);
    assert (HEAD_LEVELS >= 1);
  end
`endif

endmodule
