// Decision-feedback tap store and update lanes

module hd_dfe_store
  import hd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_test_en,
    input  logic                     i_en,
    input  logic                     i_valid,
    input  logic                     i_apply,
    input  logic                     i_zero,
    input  logic    [           3:0] i_leak_shift,
    input  eps_t                     i_eps,
    input  logic                     i_clip,
    input  logic    [ DFE_LEN_W-1:0] i_len,
    input  logic    [DFE_HIST_W-1:0] i_base,
    input  dfe_fb_t [  DFE_HIST-1:0] i_hist,
    input  logic                     i_we,
    input  logic    [ DFE_IDX_W-1:0] i_idx,
    input  ctap_t                    i_wdata,
    output ctap_t   [  DFE_TAPS-1:0] o_taps,
    output logic                     o_write,
    output logic                     o_sat_tap
);

  localparam int LANES = DFE_TAPS / FOLD;
  localparam int SUM_W = ADAPT_EPS_W + DFE_FB_W + 2;
  localparam int D_W = SUM_W - ADAPT_PROD_SHIFT;
  localparam int EXTRA_W = TAP_ACC_W - TAP_W;
  localparam logic signed [TAP_ACC_W-1:0] ACC_MAX = {1'b0, {(TAP_ACC_W - 1) {1'b1}}};
  localparam logic signed [TAP_ACC_W-1:0] ACC_MIN = {1'b1, {(TAP_ACC_W - 1) {1'b0}}};

  // Tap of lane j in phase p is 4j + PHASE_TAP[p], taps numbered from 0 for b[1]
  localparam int PHASE_TAP[FOLD] = '{0, 3, 2, 1};

  typedef logic signed [TAP_ACC_W-1:0] acc_t;
  typedef logic signed [D_W-1:0] grad_t;

  typedef struct packed {
    logic apply;
    logic zero;
    logic [3:0] leak_shift;
    eps_t eps;
    logic clip;
    logic [DFE_LEN_W-1:0] len;
    logic [DFE_HIST_W-1:0] base;
  } ctrl_t;

  // Hold the control of the symbol for the later phases
  ctrl_t ctrl_in;
  ctrl_t ctrl_r;
  logic [FOLD-1:1] phase_r;
  logic [FOLD-1:0] phase;
  logic run;
  logic clk_ctrl;

  assign run = i_valid & (i_apply | i_zero);
  assign ctrl_in = '{
          apply: i_apply,
          zero: i_zero,
          leak_shift: i_leak_shift,
          eps: i_eps,
          clip: i_clip,
          len: i_len,
          base: i_base
      };

  hd_clock_gate u_gate_ctrl (
      .i_clk    (i_clk),
      .i_en     ((i_en & (run | (|phase_r))) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_ctrl)
  );

  always_ff @(posedge clk_ctrl) begin
    if (!i_rst_n) begin
      phase_r <= '0;
    end else begin
      phase_r <= {phase_r[FOLD-2:1], run};
    end
  end

  logic clk_hold;

  hd_clock_gate u_gate_hold (
      .i_clk    (i_clk),
      .i_en     (i_en & run),
      .i_test_en(i_test_en),
      .o_clk    (clk_hold)
  );

  always_ff @(posedge clk_hold) begin
    ctrl_r <= ctrl_in;
  end

  assign phase = {phase_r, run};

  // Stage 0: select the history and form partial products
  ctrl_t ctrl_0;
  logic [LANES-1:0][DFE_IDX_W-1:0] tap_0;
  logic [1:0] phase_0;

  // Phase 0 takes the next symbol's error entry from registers, so no input reaches the products
  assign ctrl_0 = (|phase_r) ? ctrl_r : ctrl_in;

  always_comb begin
    phase_0 = '0;
    for (int p = 1; p < FOLD; p++) begin
      if (phase_r[p]) begin
        phase_0 = 2'(p);
      end
    end
    for (int j = 0; j < LANES; j++) begin
      tap_0[j] = DFE_IDX_W'(FOLD * j + PHASE_TAP[phase_0]);
    end
  end

  logic [1:0] vld_r;
  logic clk_lane_a;
  logic clk_lane_b;
  logic clk_lane_c;
  dfe_part_t [LANES-1:0][3:0] part_a_r;
  logic [LANES-1:0][DFE_IDX_W-1:0] tap_a_r;
  logic zero_a_r;
  logic apply_a_r;
  logic clip_a_r;
  logic [1:0] phase_a_r;
  logic [3:0] leak_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else if (i_en) begin
      vld_r <= {vld_r[0], |phase};
    end
  end

  hd_clock_gate u_gate_a (
      .i_clk    (i_clk),
      .i_en     (i_en & (|phase)),
      .i_test_en(i_test_en),
      .o_clk    (clk_lane_a)
  );

  always_ff @(posedge clk_lane_a) begin
    for (int j = 0; j < LANES; j++) begin
      int k;
      dfe_fb_t value;
      k = int'(tap_0[j]) + 1;
      value = (k <= int'(ctrl_0.len)) ? i_hist[DFE_HIST_W'(int'(ctrl_0.base)-k)] : '0;
      part_a_r[j][0] <= dfe_multiply(tap_t'(ctrl_0.eps.re), value.re);
      part_a_r[j][1] <= dfe_multiply(tap_t'(ctrl_0.eps.im), value.im);
      part_a_r[j][2] <= dfe_multiply(tap_t'(ctrl_0.eps.im), value.re);
      part_a_r[j][3] <= dfe_multiply(tap_t'(ctrl_0.eps.re), value.im);
      tap_a_r[j] <= tap_0[j];
    end
    zero_a_r  <= ctrl_0.zero;
    apply_a_r <= ctrl_0.apply;
    clip_a_r  <= ctrl_0.clip;
    phase_a_r <= phase_0;
    leak_a_r  <= ctrl_0.leak_shift;
  end

  // Stage 1: gradient step of every lane
  grad_t [LANES-1:0][1:0] step_b_r;
  logic [LANES-1:0][DFE_IDX_W-1:0] tap_b_r;
  logic zero_b_r;
  logic apply_b_r;
  logic clip_b_r;
  logic [1:0] phase_b_r;
  logic [3:0] leak_b_r;

  hd_clock_gate u_gate_b (
      .i_clk    (i_clk),
      .i_en     (i_en & vld_r[0]),
      .i_test_en(i_test_en),
      .o_clk    (clk_lane_b)
  );

  always_ff @(posedge clk_lane_b) begin
    for (int j = 0; j < LANES; j++) begin
      logic signed [SUM_W-1:0] sum_re;
      logic signed [SUM_W-1:0] sum_im;
      sum_re = SUM_W'(dfe_combine(part_a_r[j][0])) + SUM_W'(dfe_combine(part_a_r[j][1])) +
          SUM_W'(2 ** (ADAPT_PROD_SHIFT - 1));
      sum_im = SUM_W'(dfe_combine(part_a_r[j][2])) - SUM_W'(dfe_combine(part_a_r[j][3])) +
          SUM_W'(2 ** (ADAPT_PROD_SHIFT - 1));
      step_b_r[j][0] <= D_W'(sum_re >>> ADAPT_PROD_SHIFT);
      step_b_r[j][1] <= D_W'(sum_im >>> ADAPT_PROD_SHIFT);
    end
    tap_b_r   <= tap_a_r;
    zero_b_r  <= zero_a_r;
    apply_b_r <= apply_a_r;
    clip_b_r  <= clip_a_r;
    phase_b_r <= phase_a_r;
    leak_b_r  <= leak_a_r;
  end

  // Stage 2: leak, add and saturate
  acc_t [DFE_TAPS-1:0][1:0] acc_r;
  acc_t [LANES-1:0][1:0] acc_next;
  logic [LANES-1:0] clamp_c;

  function automatic acc_t leak_add(input acc_t acc, input grad_t step, input logic [3:0] shift,
                                    output logic clamp);
    logic signed [TAP_ACC_W+1:0] raw;
    acc_t leak;
    leak  = (shift == '0) ? acc_t'(0) : acc >>> shift;
    raw   = (TAP_ACC_W + 2)'(acc) - (TAP_ACC_W + 2)'(leak) + (TAP_ACC_W + 2)'(step);
    clamp = (raw > (TAP_ACC_W + 2)'(ACC_MAX)) || (raw < (TAP_ACC_W + 2)'(ACC_MIN));
    if (raw > (TAP_ACC_W + 2)'(ACC_MAX)) begin
      return ACC_MAX;
    end else if (raw < (TAP_ACC_W + 2)'(ACC_MIN)) begin
      return ACC_MIN;
    end
    return TAP_ACC_W'(raw);
  endfunction

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic clamp_re;
      logic clamp_im;
      acc_next[j][0] = leak_add(acc_r[tap_b_r[j]][0], step_b_r[j][0], leak_b_r, clamp_re);
      acc_next[j][1] = leak_add(acc_r[tap_b_r[j]][1], step_b_r[j][1], leak_b_r, clamp_im);
      clamp_c[j] = clamp_re | clamp_im;
    end
  end

  // Tap writes: a restart clears, a host write overrides the update of the same edge
  logic lane_write;

  assign lane_write = i_rst_n & i_en & vld_r[1] & (zero_b_r | apply_b_r);
  assign o_write = lane_write | (i_rst_n & i_we);

  for (genvar t = 0; t < DFE_TAPS; t++) begin : g_tap
    localparam int LANE = t / FOLD;
    logic lane_hit;
    logic host_hit;
    logic clk_tap;

    assign lane_hit = lane_write & (tap_b_r[LANE] == DFE_IDX_W'(t));
    assign host_hit = i_rst_n & i_we & (i_idx == DFE_IDX_W'(t));

    hd_clock_gate u_gate_tap (
        .i_clk    (i_clk),
        .i_en     (lane_hit | host_hit),
        .i_test_en(i_test_en),
        .o_clk    (clk_tap)
    );

    acc_t [1:0] tap_r;

    always_ff @(posedge clk_tap) begin
      if (lane_hit && zero_b_r) begin
        tap_r <= '0;
      end else if (host_hit) begin
        tap_r[0] <= {i_wdata.re, {EXTRA_W{1'b0}}};
        tap_r[1] <= {i_wdata.im, {EXTRA_W{1'b0}}};
      end else begin
        tap_r <= acc_next[LANE];
      end
    end

    assign acc_r[t] = tap_r;

    assign o_taps[t].re = acc_r[t][0][TAP_ACC_W-1:EXTRA_W];
    assign o_taps[t].im = acc_r[t][1][TAP_ACC_W-1:EXTRA_W];
  end

  // Collect the clamps of the four phases
  logic sat_acc_r;
  logic sat_r;
  logic last_c;
  logic sat_c;

  assign last_c = vld_r[1] & (phase_b_r == 2'(FOLD - 1));
  assign sat_c  = apply_b_r & (sat_acc_r | (|clamp_c));

  hd_clock_gate u_gate_c (
      .i_clk    (i_clk),
      .i_en     ((i_en & (vld_r[1] | sat_r)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_lane_c)
  );

  always_ff @(posedge clk_lane_c) begin
    if (!i_rst_n) begin
      sat_acc_r <= 1'b0;
      sat_r <= 1'b0;
    end else begin
      sat_acc_r <= vld_r[1] & ~last_c & sat_c;
      sat_r <= last_c & (sat_c | (apply_b_r & clip_b_r));
    end
  end

  assign o_sat_tap = sat_r;

`ifndef SYNTHESIS
  // The four phases of a symbol run back to back
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run |-> phase_r == '0)
  else $error("hd_dfe_store: update of a symbol started before the last one ended");

  // Every lane writes only its own taps
  for (genvar j = 0; j < LANES; j++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) vld_r[1] |-> int'(tap_b_r[j]) / FOLD == j)
    else $error("hd_dfe_store: lane %0d addressed a tap of another lane", j);
  end

  // The products take eps as a tap-wide factor
  initial begin
    assert (ADAPT_EPS_W == TAP_W);
  end
`endif

endmodule
