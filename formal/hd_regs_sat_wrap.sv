// Saturation counter proof

module hd_regs_sat_wrap
  import hd_pkg::*;
(
    input logic clk,
    input logic [NSAT-1:0] any_event,
    input logic [NSAT-1:0] any_clear,
    input logic any_read,
    input logic [$clog2(NSAT)-1:0] any_index
);

  localparam int INDEX_W = $clog2(NSAT);
  localparam int LOW_W = 7;
  localparam int HIGH_W = CNT_W - LOW_W;
  localparam logic [CNT_W-1:0] COUNT_MAX = '1;

  // Leave a cycle without a read after every read, as the APB setup phase does
  logic rst_n = 1'b0;
  logic read;
  logic read_r;

  assign read = any_read && !read_r;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= read;
    end
  end

  logic [CNT_W-1:0] count;
  logic [ NSAT-1:0] nonzero;

  hd_regs_sat u_dut (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_event  (any_event),
      .i_clear  (any_clear),
      .i_read   (read),
      .i_index  (any_index),
      .o_count  (count),
      .o_nonzero(nonzero)
  );

  p_visit_range :
  assert property (@(posedge clk) !rst_n || u_dut.visit_r < INDEX_W'(NSAT));

  // Compare every counter with a full-width saturating count
  for (genvar i = 0; i < NSAT; i++) begin : g_counter
    logic [CNT_W-1:0] model_r;
    logic [CNT_W-1:0] value;
    logic [INDEX_W:0] distance;
    logic [LOW_W-1:0] low;
    logic [HIGH_W-1:0] high;
    logic carry;
    logic full;

    always_ff @(posedge clk) begin
      if (!rst_n || any_clear[i]) begin
        model_r <= CNT_W'(rst_n & any_event[i]);
      end else if (any_event[i] && model_r != COUNT_MAX) begin
        model_r <= model_r + 1'b1;
      end
    end

    assign low   = u_dut.g_counter[i].g_present.low_r;
    assign high  = u_dut.g_counter[i].g_present.high_r;
    assign carry = u_dut.g_counter[i].g_present.carry_r;
    assign full  = u_dut.g_counter[i].g_present.full_r;
    assign value = {high + HIGH_W'(carry), low};

    p_value :
    assert property (@(posedge clk) !rst_n || value == model_r);

    p_read :
    assert property (@(posedge clk) !rst_n || !read || any_index != INDEX_W'(i) || count == model_r);

    p_nonzero :
    assert property (@(posedge clk) !rst_n || nonzero[i] == (model_r != '0));

    // Invariants for induction
    p_full :
    assert property (@(posedge clk) !rst_n || full == (&high));

    p_carry_not_full :
    assert property (@(posedge clk) !rst_n || !carry || !full);

    // A pending carry is moved before the low bits wrap again. The visitor needs at most two
    // cycles per counter it passes, one more when it waits out a read at this counter.
    assign distance = (INDEX_W'(i) >= u_dut.visit_r) ? (INDEX_W + 1)'(INDEX_W'(i) - u_dut.visit_r) :
        (INDEX_W + 1)'(i + NSAT) - (INDEX_W + 1)'(u_dut.visit_r);

    p_carry_in_time :
    assert property (@(posedge clk) !rst_n || !carry ||
        9'(low) + 9'(2 * distance) <= 9'(2 ** LOW_W - 3) + 9'(read_r));
  end

endmodule
