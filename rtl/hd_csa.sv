// Carry-save reduction tree

module hd_csa #(
    parameter int N_ROW = 8,
    parameter int W = 32,
    parameter logic [N_ROW-1:0][W-1:0] ROW_MASK = '1,
    parameter bit CONSTANT_ROW = 1'b1,
    parameter logic [W-1:0] CONSTANT = '0,
    parameter int HEAD_LEVELS = 0
) (
    input  logic                    i_clk_mid,
    input  logic                    i_clk_out,
    input  logic [N_ROW-1:0][W-1:0] i_rows,
    output logic [    W-1:0]        o_sum,
    output logic [    W-1:0]        o_carry
);

  // The constant is reduced as one more row
  localparam int N_ALL = N_ROW + int'(CONSTANT_ROW);

  typedef logic [N_ALL-1:0][W-1:0] rows_t;

  // Rows left after a number of 3:2 levels
  function automatic int rows_after(int levels);
    int rows;
    rows = N_ALL;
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

  // Run 3:2 levels from first to last, modulo 2^W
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

  // Mask the input rows and append the constant
  // Bits outside ROW_MASK are known zero, so a hierarchical synthesis run still drops their adders.
  rows_t rows_in;

  if (CONSTANT_ROW) begin : g_constant
    assign rows_in = {CONSTANT, i_rows & ROW_MASK};
  end else begin : g_no_constant
    assign rows_in = i_rows & ROW_MASK;
  end

  if (HEAD_LEVELS == 0) begin : g_comb
    logic unused_clk;

    // Reduce all rows to a sum and a carry
    always_comb begin
      rows_t rows;
      rows = rows_in;
      rows = reduce(rows, 0, N_LEVEL);
      o_sum = rows[0];
      o_carry = rows[1];
    end

    assign unused_clk = i_clk_mid ^ i_clk_out;
  end else begin : g_pipe
    logic [N_MID-1:0][W-1:0] head;
    rows_t tail;
    logic [N_MID-1:0][W-1:0] mid_r;
    logic [W-1:0] sum_r;
    logic [W-1:0] carry_r;

    // Reduce the head levels to the middle register
    always_comb begin
      rows_t rows;
      rows = rows_in;
      rows = reduce(rows, 0, N_HEAD);
      head = rows[N_MID-1:0];
    end

    always_ff @(posedge i_clk_mid) begin
      mid_r <= head;
    end

    // Reduce the rest to a registered sum and carry
    always_comb begin
      tail = '0;
      tail[N_MID-1:0] = mid_r;
      tail = reduce(tail, N_HEAD, N_LEVEL);
    end

    always_ff @(posedge i_clk_out) begin
      sum_r   <= tail[0];
      carry_r <= tail[1];
    end

    assign o_sum   = sum_r;
    assign o_carry = carry_r;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (N_ALL >= 3 || HEAD_LEVELS == 0);
    assert (N_ROW >= 1);
    assert (HEAD_LEVELS >= 0);
  end
`endif

endmodule
