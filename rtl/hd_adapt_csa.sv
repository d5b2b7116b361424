// Carry-save reduction tree

module hd_adapt_csa #(
    parameter int N_ROW = 8,
    parameter int W = 32,
    parameter logic [N_ROW-1:0][W-1:0] ROW_MASK = '1,
    parameter logic [W-1:0] CONSTANT = '0
) (
    input  logic [N_ROW-1:0][W-1:0] i_rows,
    output logic [    W-1:0]        o_sum,
    output logic [    W-1:0]        o_carry
);

  // The constant is reduced as one more row
  localparam int N_ALL = N_ROW + 1;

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

  // Reduce three rows to two per group, modulo 2^W
  // Bits outside ROW_MASK are known zero, so a hierarchical synthesis run still drops their adders.
  always_comb begin
    logic [N_ALL-1:0][W-1:0] rows;
    logic [N_ALL-1:0][W-1:0] next;
    rows = {CONSTANT, i_rows & ROW_MASK};
    for (int level = 0; level < N_LEVEL; level++) begin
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
    o_sum   = rows[0];
    o_carry = rows[1];
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (N_ROW >= 1);
  end
`endif

endmodule
