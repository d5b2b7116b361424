// Decision-feedback loop of one polarization

module hd_dfe_loop
  import hd_pkg::*;
#(
    parameter int STAGES = 8
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_test_en,
    input  logic                       i_en,
    input  logic      [      STAGES:0] i_valid,
    input  dfe_sym_t  [      STAGES:0] i_sym,
    input  cplx_t                      i_r,
    input  dfe_sum_t  [           1:0] i_sum,
    input  ctap_t                      i_b1,
    input  logic                       i_fallback,
    output cplx_t                      o_z,
    output logic                       o_sat,
    output logic                       o_on,
    output dfe_mode_e                  o_mode,
    output logic                       o_start,
    output logic      [ DFE_LEN_W-1:0] o_start_len,
    output logic      [DFE_HIST_W-1:0] o_start_base,
    output dfe_fb_t   [  DFE_HIST-1:0] o_hist,
    output logic                       o_err_active,
    output logic                       o_err_soft,
    output step_t                      o_err_step,
    output logic      [ DFE_LEN_W-1:0] o_err_len,
    output cplx_t                      o_dec,
    output logic                       o_clamp
);

  localparam int SUM_STAGE = 7;
  localparam int LAUNCH_STAGE = SUM_STAGE - FOLD;
  localparam int MODE_STAGE = SUM_STAGE - 1;
  localparam int DECIDE_STAGE = SUM_STAGE + 1;
  localparam int G_W = 9;
  localparam int A_W = DEC_A_W;
  localparam int A_LO_W = 6;
  localparam int COEF_W = TAP_W + A_W;
  localparam int COEF_PART_W = TAP_W + A_LO_W + 1;
  localparam int WIDE_W = SMP_W + DFE_SUM_W - 15 + 1;
  localparam logic [DFE_LEN_W-1:0] LEN_MAX = DFE_LEN_W'(DFE_TAPS);

  typedef logic signed [G_W-1:0] factor_t;

  // History length as seen by the next symbol
  logic [DFE_LEN_W-1:0] len_r;
  logic [DFE_LEN_W-1:0] len_nxt;
  dfe_mode_e mode_6;
  step_t step_6;
  logic clk_len;

  dfe_sym_t sym_6;

  assign sym_6 = i_sym[MODE_STAGE];

  always_comb begin
    dfe_mode_e fallback_mode;
    fallback_mode = (sym_6.cfg.fallback == 2'd0) ? DFE_OFF : DFE_SOFT;
    mode_6 = (sym_6.sched == DFE_HARD && i_fallback) ? fallback_mode : sym_6.sched;
    if (sym_6.track) begin
      step_6 = sym_6.cfg.step_track;
    end else if (mode_6 == DFE_SOFT) begin
      step_6 = sym_6.cfg.step_soft;
    end else begin
      step_6 = sym_6.cfg.step_hard;
    end
    if (mode_6 == DFE_OFF || sym_6.restart) begin
      len_nxt = '0;
    end else begin
      len_nxt = (len_r == LEN_MAX) ? LEN_MAX : len_r + DFE_LEN_W'(1);
    end
  end

  hd_clock_gate u_gate_len (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid[MODE_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_len)
  );

  // The history is data, but its length is control state, so it reads empty after a reset
  always_ff @(posedge clk_len) begin
    if (!i_rst_n) begin
      len_r <= '0;
    end else begin
      len_r <= len_nxt;
    end
  end

  // Launch the pre-sum of the next symbol
  dfe_sym_t sym_launch;

  assign sym_launch = i_sym[LAUNCH_STAGE];
  assign o_start = i_valid[LAUNCH_STAGE] & (sym_launch.sched != DFE_OFF) & ~sym_launch.restart
      & (len_r != '0);
  assign o_start_len = len_r;
  assign o_start_base = sym_launch.count;

  // Mode, step and history length of the symbol, fixed once the guard has seen the one before
  typedef struct packed {
    logic [DFE_LEN_W-1:0] len;
    dfe_mode_e mode;
    step_t step;
  } state_t;

  logic   clk_mode;
  logic   clk_mode_later;
  state_t mode_r;
  state_t mode_later_r;

  hd_clock_gate u_gate_mode (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid[MODE_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mode)
  );

  always_ff @(posedge clk_mode) begin
    if (!i_rst_n) begin
      mode_r <= '{len: '0, mode: DFE_OFF, step: '0};
    end else begin
      mode_r <= '{len: len_r, mode: mode_6, step: step_6};
    end
  end

  hd_clock_gate u_gate_mode_later (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid[SUM_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mode_later)
  );

  always_ff @(posedge clk_mode_later) begin
    if (!i_rst_n) begin
      mode_later_r <= '{len: '0, mode: DFE_OFF, step: '0};
    end else begin
      mode_later_r <= mode_r;
    end
  end

  assign o_mode = mode_r.mode;

  // First-tap coefficient of the next symbol: b[1] * A in HARD mode, b[1] * 16 in SOFT mode
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [COEF_PART_W-1:0] coef_part_t;

  logic clk_coef_a;
  logic clk_coef_b;
  ctap_t b1_a_r;
  coef_part_t [1:0][1:0] coef_a_r;
  coef_t [1:0] coef_r;

  hd_clock_gate u_gate_coef_a (
      .i_clk    (i_clk),
      .i_en     (i_en & i_valid[MODE_STAGE] & (mode_6 != DFE_OFF)),
      .i_test_en(i_test_en),
      .o_clk    (clk_coef_a)
  );

  hd_clock_gate u_gate_coef_b (
      .i_clk    (i_clk),
      .i_en     (i_en & i_valid[SUM_STAGE] & (mode_r.mode != DFE_OFF)),
      .i_test_en(i_test_en),
      .o_clk    (clk_coef_b)
  );

  always_ff @(posedge clk_coef_a) begin
    logic [A_W-1:0] level_a;
    level_a = dec_level_a(i_sym[MODE_STAGE].order);
    b1_a_r <= i_b1;
    coef_a_r[0][0] <= COEF_PART_W'(i_b1.re) * $signed({1'b0, level_a[A_W-1:A_LO_W]});
    coef_a_r[0][1] <= COEF_PART_W'(i_b1.re) * $signed({1'b0, level_a[A_LO_W-1:0]});
    coef_a_r[1][0] <= COEF_PART_W'(i_b1.im) * $signed({1'b0, level_a[A_W-1:A_LO_W]});
    coef_a_r[1][1] <= COEF_PART_W'(i_b1.im) * $signed({1'b0, level_a[A_LO_W-1:0]});
  end

  always_ff @(posedge clk_coef_b) begin
    if (mode_r.mode == DFE_SOFT) begin
      coef_r[0] <= COEF_W'(b1_a_r.re) <<< DFE_SOFT_SHIFT;
      coef_r[1] <= COEF_W'(b1_a_r.im) <<< DFE_SOFT_SHIFT;
    end else begin
      coef_r[0] <= (COEF_W'(coef_a_r[0][0]) <<< A_LO_W) + COEF_W'(coef_a_r[0][1]);
      coef_r[1] <= (COEF_W'(coef_a_r[1][0]) <<< A_LO_W) + COEF_W'(coef_a_r[1][1]);
    end
  end

  // Subtract the feedback sum
  dfe_sum_t [1:0] loop_r;
  logic [1:0] z_clamp;
  cplx_t z_sum;
  cplx_t z_r;
  logic sat_r;
  logic on_r;
  logic clk_z;

  function automatic smp_t subtract(input smp_t r, input logic signed [DFE_SUM_W-1:0] sum,
                                    input logic signed [DFE_SUM_W-1:0] loop, input logic use_sum,
                                    input logic use_loop, output logic clamp);
    logic signed [DFE_SUM_W+1:0] total;
    logic signed [WIDE_W-1:0] value;
    total = (use_sum ? (DFE_SUM_W + 2)'(sum) : '0) + (use_loop ? (DFE_SUM_W + 2)'(loop) : '0)
        + (DFE_SUM_W + 2)'(2 ** 14);
    value = WIDE_W'(r) - WIDE_W'(total >>> 15);
    clamp = (value > WIDE_W'(32767)) || (value < -WIDE_W'(32768));
    if (value > WIDE_W'(32767)) begin
      return smp_t'(32767);
    end else if (value < -WIDE_W'(32768)) begin
      return smp_t'(-32768);
    end
    return smp_t'(value);
  endfunction

  always_comb begin
    logic use_sum;
    logic use_loop;
    use_loop = mode_r.len >= DFE_LEN_W'(1);
    use_sum  = mode_r.len >= DFE_LEN_W'(2);
    z_sum.re = subtract(i_r.re, i_sum[0], loop_r[0], use_sum, use_loop, z_clamp[0]);
    z_sum.im = subtract(i_r.im, i_sum[1], loop_r[1], use_sum, use_loop, z_clamp[1]);
  end

  hd_clock_gate u_gate_z (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid[SUM_STAGE]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_z)
  );

  always_ff @(posedge clk_z) begin
    if (!i_rst_n) begin
      sat_r <= 1'b0;
    end else begin
      sat_r <= (mode_r.mode != DFE_OFF) & (|z_clamp);
    end
  end

  always_ff @(posedge clk_z) begin
    z_r  <= (mode_r.mode == DFE_OFF) ? i_r : z_sum;
    on_r <= mode_r.mode != DFE_OFF;
  end

  assign o_z   = z_r;
  assign o_on  = on_r;
  assign o_sat = sat_r;

  // Decide: offset and reciprocal in HARD mode, clamp and round in SOFT mode
  state_t mode_8;
  order_t order_8;
  logic clk_dec_a;
  logic hard_8;
  logic soft_8;
  dec_offset_t [1:0] offset_a_r;
  dec_quot_t [1:0] quot_a_r;
  factor_t [1:0] soft_a_r;
  logic hard_a_r;
  order_t order_a_r;
  logic [DFE_HIST_W-1:0] count_a_r;

  assign mode_8  = mode_later_r;
  assign order_8 = i_sym[DECIDE_STAGE].order;
  assign hard_8  = mode_8.mode == DFE_HARD;
  assign soft_8  = mode_8.mode == DFE_SOFT;

  function automatic logic signed [G_W-1:0] soft_value(input smp_t value, input order_t order);
    logic signed [SMP_W:0] edge_value;
    logic signed [SMP_W:0] clamped;
    edge_value = (SMP_W + 1)'(dec_span(order, -1));
    if ((SMP_W + 1)'(value) > edge_value) begin
      clamped = edge_value;
    end else if ((SMP_W + 1)'(value) < -edge_value) begin
      clamped = -edge_value;
    end else begin
      clamped = (SMP_W + 1)'(value);
    end
    return G_W'((clamped + (SMP_W + 1)'(2 ** (DFE_SOFT_SHIFT - 1))) >>> DFE_SOFT_SHIFT);
  endfunction

  hd_clock_gate u_gate_dec_a (
      .i_clk    (i_clk),
      .i_en     (i_en & i_valid[DECIDE_STAGE] & (hard_8 | soft_8)),
      .i_test_en(i_test_en),
      .o_clk    (clk_dec_a)
  );

  always_ff @(posedge clk_dec_a) begin
    offset_a_r[0] <= dec_offset(z_r.re, order_8);
    offset_a_r[1] <= dec_offset(z_r.im, order_8);
    quot_a_r[0] <= dec_quotient(dec_offset(z_r.re, order_8), order_8);
    quot_a_r[1] <= dec_quotient(dec_offset(z_r.im, order_8), order_8);
    soft_a_r[0] <= soft_value(z_r.re, order_8);
    soft_a_r[1] <= soft_value(z_r.im, order_8);
    hard_a_r <= hard_8;
    order_a_r <= order_8;
    count_a_r <= i_sym[DECIDE_STAGE].count;
  end

  assign o_clamp = hard_8 & (dec_clamped(z_r.re, order_8) | dec_clamped(z_r.im, order_8));

  // Pick the level and write the fed-back value
  logic [1:0] vld_b_r;
  logic clk_dec_b;
  dec_t [1:0] pick_b;
  factor_t [1:0] factor_b_r;
  cplx_t dec_b_r;
  dfe_fb_t fb_b;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_b_r <= '0;
    end else if (i_en) begin
      vld_b_r <= {vld_b_r[0], i_valid[DECIDE_STAGE] & (hard_8 | soft_8)};
    end
  end

  assign pick_b[0] = dec_pick(offset_a_r[0], quot_a_r[0], order_a_r);
  assign pick_b[1] = dec_pick(offset_a_r[1], quot_a_r[1], order_a_r);

  always_comb begin
    if (hard_a_r) begin
      fb_b.re = DFE_FB_W'(pick_b[0].value);
      fb_b.im = DFE_FB_W'(pick_b[1].value);
    end else begin
      fb_b.re = DFE_FB_W'(soft_a_r[0]) <<< DFE_SOFT_SHIFT;
      fb_b.im = DFE_FB_W'(soft_a_r[1]) <<< DFE_SOFT_SHIFT;
    end
  end

  hd_clock_gate u_gate_dec_b (
      .i_clk    (i_clk),
      .i_en     (i_en & vld_b_r[0]),
      .i_test_en(i_test_en),
      .o_clk    (clk_dec_b)
  );

  always_ff @(posedge clk_dec_b) begin
    for (int a = 0; a < 2; a++) begin
      factor_b_r[a] <= hard_a_r ? G_W'(pick_b[a].level) : soft_a_r[a];
    end
    dec_b_r.re <= pick_b[0].value;
    dec_b_r.im <= pick_b[1].value;
  end

  // History of fed-back values, indexed by the low count bits
  dfe_fb_t [DFE_HIST-1:0] hist_r;

  for (genvar h = 0; h < DFE_HIST; h++) begin : g_hist
    logic clk_hist;

    hd_clock_gate u_gate_hist (
        .i_clk    (i_clk),
        .i_en     (i_en & vld_b_r[0] & (count_a_r == DFE_HIST_W'(h))),
        .i_test_en(i_test_en),
        .o_clk    (clk_hist)
    );

    dfe_fb_t entry_r;

    always_ff @(posedge clk_hist) begin
      entry_r <= fb_b;
    end

    assign hist_r[h] = entry_r;
  end

  assign o_hist = hist_r;
  assign o_dec  = dec_b_r;

  // First-tap product for the next symbol
  logic clk_loop;

  hd_clock_gate u_gate_loop (
      .i_clk    (i_clk),
      .i_en     (i_en & vld_b_r[1]),
      .i_test_en(i_test_en),
      .o_clk    (clk_loop)
  );

  function automatic logic signed [DFE_SUM_W-1:0] product(input coef_t coef,
                                                          input logic signed [G_W-1:0] factor);
    logic signed [COEF_W+G_W-1:0] full;
    full = (COEF_W + G_W)'(coef) * (COEF_W + G_W)'(factor);
    return DFE_SUM_W'(full);
  endfunction

  always_ff @(posedge clk_loop) begin
    loop_r[0] <= product(coef_r[0], factor_b_r[0]) - product(coef_r[1], factor_b_r[1]);
    loop_r[1] <= product(coef_r[0], factor_b_r[1]) + product(coef_r[1], factor_b_r[0]);
  end

  // Error control of the symbol
  assign o_err_active = (mode_8.mode != DFE_OFF) & ~i_sym[DECIDE_STAGE].hold;
  assign o_err_soft = soft_8;
  assign o_err_step = mode_8.step;
  assign o_err_len = mode_8.len;

  // Collect unused bits
  logic unused_bits;

  assign unused_bits = ^{pick_b[0].index, pick_b[1].index, i_valid[LAUNCH_STAGE-1:0],
                         i_valid[MODE_STAGE-1:LAUNCH_STAGE+1], i_sym[LAUNCH_STAGE-1:0],
                         i_sym[MODE_STAGE-1:LAUNCH_STAGE+1], i_sym[SUM_STAGE], sym_6, sym_launch};

`ifndef SYNTHESIS
  // The loop closes inside the slot: the first-tap product is written before the next sum
  logic [DFE_HIST_W-1:0] loop_count_r;
  logic loop_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_seen_r <= 1'b0;
    end else if (vld_b_r[1]) begin
      loop_seen_r  <= 1'b1;
      loop_count_r <= count_a_r;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid[SUM_STAGE] && mode_r.mode != DFE_OFF && mode_r.len != '0 |->
      loop_seen_r && loop_count_r + DFE_HIST_W'(1) == i_sym[SUM_STAGE].count)
  else $error("hd_dfe_loop: first-tap product of the previous symbol not ready");

  // An OFF symbol or a restart leaves the next symbol an empty history
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid[MODE_STAGE] && (mode_6 == DFE_OFF || i_sym[MODE_STAGE].restart) |=> len_r == '0)
  else $error("hd_dfe_loop: history not cleared");

  // The fallback never selects HARD
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid[MODE_STAGE] && i_fallback && i_sym[MODE_STAGE].sched == DFE_HARD |-> mode_6 != DFE_HARD)
  else $error("hd_dfe_loop: HARD mode while the guard is in fallback");

  // The history never claims more than the taps
  assert property (@(posedge i_clk) disable iff (!i_rst_n) len_r <= LEN_MAX)
  else $error("hd_dfe_loop: history length out of range");
`endif

endmodule
