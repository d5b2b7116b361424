// Adaptation output-side error

module hd_adapt_cma
  import hd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_test_en,
    input  logic                             i_en,
    input  logic                             i_y_valid,
    input  cplx_t      [           NPOL-1:0] i_y,
    input  logic       [ADAPT_SYM_IDX_W-1:0] i_y_idx,
    input  eq_mode_e                         i_mode,
    input  order_t                           i_order,
    input  step_t                            i_step,
    output logic                             o_valid,
    output logic                             o_cma,
    output cplx_t      [           NPOL-1:0] o_y,
    output eq_mode_e                         o_mode,
    output step_t                            o_step,
    output logic       [ADAPT_SYM_IDX_W-1:0] o_idx,
    output adapt_err_t [           NPOL-1:0] o_cma_err
);

  localparam int SYM_IDX_W = ADAPT_SYM_IDX_W;
  localparam int K_W = 25;
  localparam int P_W = 34;
  localparam int Q_W = 23;
  localparam int CMA_PART_W = Q_W + 9;
  localparam int CMA_W = SMP_W + Q_W + 1;

  typedef logic signed [ADAPT_ERR_W-1:0] err_t;

  typedef struct packed {
    logic signed [CMA_PART_W-1:0] hi;
    logic signed [CMA_PART_W-1:0] lo;
  } cma_part_t;

  // Pass data of the output side
  typedef struct packed {
    cplx_t [NPOL-1:0] y;
    eq_mode_e mode;
    step_t step;
    logic [SYM_IDX_W-1:0] idx;
  } pass_t;

  logic clk_a;
  logic clk_b;
  logic clk_c;
  logic clk_d;
  logic clk_cma_b;
  logic clk_cma_c;
  logic clk_cma_d;

  logic a_vld_r;
  logic b_vld_r;
  logic c_vld_r;
  logic d_vld_r;
  logic a_cma_r;
  logic b_cma_r;
  logic c_cma_r;
  logic d_cma_r;
  logic y_pass;
  logic y_cma;

  pass_t a_r;
  pass_t b_r;
  pass_t c_r;
  pass_t d_r;
  logic signed [K_W-1:0] k_a_r;
  logic [NPOL-1:0][P_W-1:0] power_sum_r;
  logic [NPOL-1:0][P_W-1:0] power_carry_r;
  logic signed [NPOL-1:0][Q_W-1:0] q_c_r;
  cma_part_t [NPOL-1:0][1:0] cma_d_r;

  assign y_pass = i_y_valid & (i_mode != EQ_HOLD);
  assign y_cma  = i_y_valid & ((i_mode == EQ_CMA) | (i_mode == EQ_SAG));

  // Valid chain, every symbol passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_vld_r <= 1'b0;
      b_vld_r <= 1'b0;
      c_vld_r <= 1'b0;
      d_vld_r <= 1'b0;
      a_cma_r <= 1'b0;
      b_cma_r <= 1'b0;
      c_cma_r <= 1'b0;
      d_cma_r <= 1'b0;
    end else if (i_en) begin
      a_vld_r <= i_y_valid;
      b_vld_r <= a_vld_r;
      c_vld_r <= b_vld_r;
      d_vld_r <= c_vld_r;
      a_cma_r <= y_cma;
      b_cma_r <= a_cma_r;
      c_cma_r <= b_cma_r;
      d_cma_r <= c_cma_r;
    end
  end

  // Stage clock gates
  hd_clock_gate u_gate_a (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_y_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_a)
  );

  hd_clock_gate u_gate_b (
      .i_clk    (i_clk),
      .i_en     ((i_en & a_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_b)
  );

  hd_clock_gate u_gate_c (
      .i_clk    (i_clk),
      .i_en     ((i_en & b_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_c)
  );

  hd_clock_gate u_gate_d (
      .i_clk    (i_clk),
      .i_en     ((i_en & c_vld_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_d)
  );

  hd_clock_gate u_gate_cma_b (
      .i_clk    (i_clk),
      .i_en     ((i_en & a_cma_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cma_b)
  );

  hd_clock_gate u_gate_cma_c (
      .i_clk    (i_clk),
      .i_en     ((i_en & b_cma_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cma_c)
  );

  hd_clock_gate u_gate_cma_d (
      .i_clk    (i_clk),
      .i_en     ((i_en & c_cma_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cma_d)
  );

  // Register the output and the radius offset, zero y for a held symbol
  always_ff @(posedge clk_a) begin
    a_r.y    <= y_pass ? i_y : '0;
    a_r.mode <= i_mode;
    a_r.step <= i_step;
    a_r.idx  <= i_y_idx;
    k_a_r    <= K_W'(2 ** (ADAPT_CMA_Q_SHIFT - 1)) - K_W'(CMA_R2[int'(i_order)]);
  end

  always_ff @(posedge clk_b) begin
    b_r <= a_r;
  end

  // Square both parts and add the radius offset in carry-save form
  for (genvar p = 0; p < NPOL; p++) begin : g_power
    logic [P_W-1:0] sum;
    logic [P_W-1:0] carry;

    hd_adapt_square #(
        .W      (SMP_W),
        .N_VALUE(2),
        .SUM_W  (P_W),
        .OFFSET (1'b1)
    ) u_square (
        .i_values({a_r.y[p].re, a_r.y[p].im}),
        .i_offset(P_W'(k_a_r)),
        .o_sum   (sum),
        .o_carry (carry)
    );

    always_ff @(posedge clk_cma_b) begin
      power_sum_r[p]   <= sum;
      power_carry_r[p] <= carry;
    end
  end

  // Resolve the power and round off ten bits
  always_ff @(posedge clk_c) begin
    c_r <= b_r;
  end

  always_ff @(posedge clk_cma_c) begin
    for (int p = 0; p < NPOL; p++) begin
      logic signed [P_W-1:0] power;
      power = power_sum_r[p] + power_carry_r[p];
      q_c_r[p] <= Q_W'(power >>> ADAPT_CMA_Q_SHIFT);
    end
  end

  // Multiply y by Q from 8-bit halves of y
  function automatic cma_part_t cma_multiply(smp_t value, logic signed [Q_W-1:0] q);
    cma_part_t part;
    part.hi = CMA_PART_W'($signed(value[SMP_W-1:8])) * CMA_PART_W'(q);
    part.lo = CMA_PART_W'($signed({1'b0, value[7:0]})) * CMA_PART_W'(q);
    return part;
  endfunction

  always_ff @(posedge clk_d) begin
    d_r <= c_r;
  end

  always_ff @(posedge clk_cma_d) begin
    for (int p = 0; p < NPOL; p++) begin
      cma_d_r[p][0] <= cma_multiply(c_r.y[p].re, signed'(q_c_r[p]));
      cma_d_r[p][1] <= cma_multiply(c_r.y[p].im, signed'(q_c_r[p]));
    end
  end

  // Combine and round the CMA error
  function automatic err_t cma_round(cma_part_t part);
    logic signed [CMA_W-1:0] full;
    full = (CMA_W'(part.hi) <<< 8) + CMA_W'(part.lo) + CMA_W'(2 ** (ADAPT_CMA_SHIFT - 1));
    return ADAPT_ERR_W'(full >>> ADAPT_CMA_SHIFT);
  endfunction

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      o_cma_err[p].re = cma_round(cma_d_r[p][0]);
      o_cma_err[p].im = cma_round(cma_d_r[p][1]);
    end
  end

  assign o_valid = d_vld_r;
  assign o_cma   = d_cma_r;
  assign o_y     = d_r.y;
  assign o_mode  = d_r.mode;
  assign o_step  = d_r.step;
  assign o_idx   = d_r.idx;

`ifndef SYNTHESIS
  // Assertions
  a_symbol_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_y_valid |-> !a_vld_r);
`endif

endmodule
