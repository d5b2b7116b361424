// Acquisition terms of the equalizer output

module hd_acq_terms
  import hd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_test_en,
    input  logic                             i_en,
    input  order_t                           i_order,
    input  logic                             i_valid,
    input  cplx_t       [          NPOL-1:0] i_y,
    input  meta_t                            i_meta,
    output logic                             o_valid,
    output logic        [$clog2(NPOL+1)-1:0] o_pol,
    output meta_t                            o_meta,
    output order_t                           o_order,
    output logic        [    ACQ_TERM_W-1:0] o_pow,
    output logic        [  ACQ_METRIC_W-1:0] o_kurt,
    output logic        [  ACQ_METRIC_W-1:0] o_disp,
    output logic signed [    ACQ_CORR_W-1:0] o_cr,
    output logic signed [    ACQ_CORR_W-1:0] o_ci,
    output logic                             o_sat
);

  localparam int POL_W = $clog2(NPOL + 1);
  localparam int STAGES = 14;
  localparam int U_W = 32;
  localparam int C_W = 33;
  localparam int T_W = 25;
  localparam int RINV_W = 19;
  localparam int J_W = 10;
  localparam int G_W = 24;
  localparam int DIST_W = 34;
  localparam logic [ACQ_TERM_W-1:0] TERM_MAX = '1;
  localparam logic signed [ACQ_CORR_W-1:0] CORR_MAX = {1'b0, {(ACQ_CORR_W - 1) {1'b1}}};
  localparam logic signed [ACQ_CORR_W-1:0] CORR_MIN = {1'b1, {(ACQ_CORR_W - 1) {1'b0}}};

  function automatic order_t limit_order(input order_t order);
    return (order > order_t'(MAX_ORDER_CODE)) ? order_t'(MAX_ORDER_CODE) : order;
  endfunction

  // Carry the side information of each stage
  typedef struct packed {
    logic [POL_W-1:0] pol;
    meta_t meta;
    order_t order;
  } side_t;

  logic clk_pipe;
  logic [STAGES:1] vld_r;
  side_t [STAGES:1] side_r;
  logic [POL_W-1:0] issue_left_r;
  logic busy;

  // Hold the captured symbol
  cplx_t [NPOL-1:0] y_cap_r;
  cplx_t [NPOL-1:0] prev_cap_r;
  cplx_t [NPOL-1:0] prev_r;
  meta_t meta_cap_r;
  order_t order_cap_r;
  order_t order_act_r;
  order_t order_sel;

  assign busy = i_valid | (issue_left_r != '0) | (|vld_r);

  hd_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     ((i_en & busy) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_pipe)
  );

  assign order_sel = (i_valid && i_meta.tag) ? limit_order(i_order) : order_act_r;

  // Capture both polarizations and keep the previous symbol
  always_ff @(posedge clk_pipe) begin
    if (!i_rst_n) begin
      prev_r       <= '0;
      order_act_r  <= limit_order(i_order);
      issue_left_r <= '0;
    end else if (i_valid) begin
      y_cap_r      <= i_y;
      prev_cap_r   <= prev_r;
      prev_r       <= i_y;
      meta_cap_r   <= i_meta;
      order_cap_r  <= order_sel;
      order_act_r  <= order_sel;
      issue_left_r <= POL_W'(NPOL);
    end else if (issue_left_r != '0) begin
      issue_left_r <= issue_left_r - 1'b1;
    end
  end

  // Issue one polarization per cycle
  logic issue;
  logic [POL_W-1:0] issue_pol;
  cplx_t y_sel;
  cplx_t prev_sel;

  assign issue = issue_left_r != '0;
  assign issue_pol = issue ? POL_W'(NPOL) - issue_left_r : '0;
  assign y_sel = y_cap_r[issue_pol];
  assign prev_sel = prev_cap_r[issue_pol];

  always_ff @(posedge clk_pipe) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= {vld_r[STAGES-1:1], issue};
    end
  end

  always_ff @(posedge clk_pipe) begin
    side_r[1] <= '{pol: issue_pol, meta: meta_cap_r, order: order_cap_r};
    for (int s = 2; s <= STAGES; s++) begin
      side_r[s] <= side_r[s-1];
    end
  end

  // Square and correlate, stages 1 and 2
  logic signed [2*SMP_W-1:0] sq_re;
  logic signed [2*SMP_W-1:0] sq_im;
  logic signed [2*SMP_W-1:0] lag_rr;
  logic signed [2*SMP_W-1:0] lag_ii;
  logic signed [2*SMP_W-1:0] lag_ir;
  logic signed [2*SMP_W-1:0] lag_ri;

  hd_acq_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_sq_re (
      .i_clk(clk_pipe),
      .i_a  (y_sel.re),
      .i_b  (y_sel.re),
      .o_p  (sq_re)
  );

  hd_acq_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_sq_im (
      .i_clk(clk_pipe),
      .i_a  (y_sel.im),
      .i_b  (y_sel.im),
      .o_p  (sq_im)
  );

  hd_acq_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_lag_rr (
      .i_clk(clk_pipe),
      .i_a  (y_sel.re),
      .i_b  (prev_sel.re),
      .o_p  (lag_rr)
  );

  hd_acq_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_lag_ii (
      .i_clk(clk_pipe),
      .i_a  (y_sel.im),
      .i_b  (prev_sel.im),
      .o_p  (lag_ii)
  );

  hd_acq_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_lag_ir (
      .i_clk(clk_pipe),
      .i_a  (y_sel.im),
      .i_b  (prev_sel.re),
      .o_p  (lag_ir)
  );

  hd_acq_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_lag_ri (
      .i_clk(clk_pipe),
      .i_a  (y_sel.re),
      .i_b  (prev_sel.im),
      .o_p  (lag_ri)
  );

  // Add the energy and correlation, stage 3
  logic [U_W-1:0] u3_r;
  logic signed [C_W-1:0] cr3_r;
  logic signed [C_W-1:0] ci3_r;

  always_ff @(posedge clk_pipe) begin
    u3_r  <= U_W'(unsigned'(sq_re)) + U_W'(unsigned'(sq_im));
    cr3_r <= C_W'(lag_rr) + C_W'(lag_ii);
    ci3_r <= C_W'(lag_ir) - C_W'(lag_ri);
  end

  // Clamp the power and correlation, scale the ring operand, stage 4
  logic [U_W-1:0] u4_r;
  logic [ACQ_TERM_W-1:0] w4_r;
  logic [T_W-1:0] t4_r;
  logic signed [ACQ_CORR_W-1:0] cr4_r;
  logic signed [ACQ_CORR_W-1:0] ci4_r;
  logic sat4_r;

  logic [U_W-10:0] u_shift;
  logic signed [C_W-10:0] cr_shift;
  logic signed [C_W-10:0] ci_shift;
  logic w_clip;
  logic cr_hi;
  logic cr_lo;
  logic ci_hi;
  logic ci_lo;

  assign u_shift = u3_r[U_W-1:9];
  assign cr_shift = cr3_r[C_W-1:9];
  assign ci_shift = ci3_r[C_W-1:9];
  assign w_clip = u_shift > (U_W - 9)'(TERM_MAX);
  assign cr_hi = cr_shift > (C_W - 9)'(CORR_MAX);
  assign cr_lo = cr_shift < (C_W - 9)'(CORR_MIN);
  assign ci_hi = ci_shift > (C_W - 9)'(CORR_MAX);
  assign ci_lo = ci_shift < (C_W - 9)'(CORR_MIN);

  always_ff @(posedge clk_pipe) begin
    u4_r   <= u3_r;
    w4_r   <= w_clip ? TERM_MAX : ACQ_TERM_W'(u_shift);
    t4_r   <= T_W'(({1'b0, u3_r} + (U_W + 1)'(ACQ_RING_B[side_r[3].order])) >> 8);
    cr4_r  <= cr_hi ? CORR_MAX : (cr_lo ? CORR_MIN : ACQ_CORR_W'(cr_shift));
    ci4_r  <= ci_hi ? CORR_MAX : (ci_lo ? CORR_MIN : ACQ_CORR_W'(ci_shift));
    sat4_r <= w_clip | cr_hi | cr_lo | ci_hi | ci_lo;
  end

  // Square the power and scale the ring index, stages 5 and 6
  logic signed [2*ACQ_TERM_W+1:0] w_square;
  logic signed [  T_W+RINV_W+1:0] t_scaled;

  hd_acq_mul #(
      .A_W(ACQ_TERM_W + 1),
      .B_W(ACQ_TERM_W + 1)
  ) u_mul_w (
      .i_clk(clk_pipe),
      .i_a  ($signed({1'b0, w4_r})),
      .i_b  ($signed({1'b0, w4_r})),
      .o_p  (w_square)
  );

  hd_acq_mul #(
      .A_W (T_W + 1),
      .B_W (RINV_W + 1),
      .LO_W(10)
  ) u_mul_t (
      .i_clk(clk_pipe),
      .i_a  ($signed({1'b0, t4_r})),
      .i_b  ((RINV_W + 1)'(ACQ_RING_RINV[side_r[4].order])),
      .o_p  (t_scaled)
  );

  logic [U_W-1:0] u5_r;
  logic [U_W-1:0] u6_r;
  logic [ACQ_TERM_W-1:0] w5_r;
  logic [ACQ_TERM_W-1:0] w6_r;
  logic signed [ACQ_CORR_W-1:0] cr5_r;
  logic signed [ACQ_CORR_W-1:0] cr6_r;
  logic signed [ACQ_CORR_W-1:0] ci5_r;
  logic signed [ACQ_CORR_W-1:0] ci6_r;
  logic sat5_r;
  logic sat6_r;

  always_ff @(posedge clk_pipe) begin
    u5_r   <= u4_r;
    u6_r   <= u5_r;
    w5_r   <= w4_r;
    w6_r   <= w5_r;
    cr5_r  <= cr4_r;
    cr6_r  <= cr5_r;
    ci5_r  <= ci4_r;
    ci6_r  <= ci5_r;
    sat5_r <= sat4_r;
    sat6_r <= sat5_r;
  end

  // Take the kurtosis term and the nearest ring, stage 7
  logic [U_W-1:0] u7_r;
  logic [ACQ_TERM_W-1:0] w7_r;
  logic [ACQ_METRIC_W-1:0] kurt7_r;
  logic [J_W-1:0] j7_r;
  logic signed [ACQ_CORR_W-1:0] cr7_r;
  logic signed [ACQ_CORR_W-1:0] ci7_r;
  logic sat7_r;

  logic [T_W+RINV_W-24:0] j_raw;

  assign j_raw = t_scaled[T_W+RINV_W:24];

  always_ff @(posedge clk_pipe) begin
    u7_r <= u6_r;
    w7_r <= w6_r;
    kurt7_r <= w_square[ACQ_METRIC_W+7:8];
    j7_r    <= (j_raw > (T_W + RINV_W - 23)'(ACQ_RING_J[side_r[6].order])) ?
        J_W'(ACQ_RING_J[side_r[6].order]) : J_W'(j_raw);
    cr7_r <= cr6_r;
    ci7_r <= ci6_r;
    sat7_r <= sat6_r;
  end

  // Multiply out the ring radius, stages 8 and 9
  logic signed [J_W+G_W+1:0] ring_product;

  hd_acq_mul #(
      .A_W (G_W + 1),
      .B_W (J_W + 1),
      .LO_W(6)
  ) u_mul_ring (
      .i_clk(clk_pipe),
      .i_a  ((G_W + 1)'(ACQ_RING_G[side_r[7].order])),
      .i_b  ($signed({1'b0, j7_r})),
      .o_p  (ring_product)
  );

  typedef struct packed {
    logic [U_W-1:0] u;
    logic [ACQ_TERM_W-1:0] w;
    logic [ACQ_METRIC_W-1:0] kurt;
    logic signed [ACQ_CORR_W-1:0] cr;
    logic signed [ACQ_CORR_W-1:0] ci;
    logic sat;
  } carry_t;

  carry_t carry8_r;
  carry_t carry9_r;
  carry_t carry10_r;
  carry_t carry11_r;
  carry_t carry12_r;
  carry_t carry13_r;

  always_ff @(posedge clk_pipe) begin
    carry8_r  <= '{u: u7_r, w: w7_r, kurt: kurt7_r, cr: cr7_r, ci: ci7_r, sat: sat7_r};
    carry9_r  <= carry8_r;
    carry10_r <= carry9_r;
    carry11_r <= carry10_r;
    carry12_r <= carry11_r;
    carry13_r <= carry12_r;
  end

  // Add the ring offset, stage 10
  logic [G_W:0] radius10_r;

  always_ff @(posedge clk_pipe) begin
    radius10_r <= (G_W + 1)'(ring_product) + (G_W + 1)'(ACQ_RING_B[side_r[9].order]);
  end

  // Measure the distance to the ring, stage 11
  logic signed [DIST_W-1:0] dist_up;
  logic signed [DIST_W-1:0] dist_down;
  logic [DIST_W-10:0] dist_abs;
  logic dist_clip;
  logic [ACQ_TERM_W-1:0] a11_r;
  logic sat11_r;

  assign dist_up   = DIST_W'(carry10_r.u) - DIST_W'(radius10_r);
  assign dist_down = DIST_W'(radius10_r) - DIST_W'(carry10_r.u);
  assign dist_abs  = dist_up[DIST_W-1] ? dist_down[DIST_W-1:9] : dist_up[DIST_W-1:9];
  assign dist_clip = dist_abs > (DIST_W - 9)'(TERM_MAX);

  always_ff @(posedge clk_pipe) begin
    a11_r   <= dist_clip ? TERM_MAX : ACQ_TERM_W'(dist_abs);
    sat11_r <= dist_clip;
  end

  // Square the distance, stages 12 and 13
  logic signed [2*ACQ_TERM_W+1:0] a_square;
  logic sat12_r;
  logic sat13_r;

  hd_acq_mul #(
      .A_W(ACQ_TERM_W + 1),
      .B_W(ACQ_TERM_W + 1)
  ) u_mul_a (
      .i_clk(clk_pipe),
      .i_a  ($signed({1'b0, a11_r})),
      .i_b  ($signed({1'b0, a11_r})),
      .o_p  (a_square)
  );

  always_ff @(posedge clk_pipe) begin
    sat12_r <= sat11_r;
    sat13_r <= sat12_r;
  end

  // Register the terms, stage 14
  always_ff @(posedge clk_pipe) begin
    o_pow  <= carry13_r.w;
    o_kurt <= carry13_r.kurt;
    o_disp <= a_square[ACQ_METRIC_W+7:8];
    o_cr   <= carry13_r.cr;
    o_ci   <= carry13_r.ci;
    o_sat  <= carry13_r.sat | sat13_r;
  end

  assign o_valid = vld_r[STAGES];
  assign o_pol   = side_r[STAGES].pol;
  assign o_meta  = side_r[STAGES].meta;
  assign o_order = side_r[STAGES].order;

`ifndef SYNTHESIS
  // Assertions
  a_symbol_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> issue_left_r < POL_W'(NPOL));

  a_ring_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r[8] |-> 32'(j7_r) <= 32'(ACQ_RING_J[side_r[7].order]));

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable({vld_r, prev_r, prev_cap_r}))
  else $error("hd_acq_terms: state changed with the unit enable low");
`endif

endmodule
