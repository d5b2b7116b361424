// Decision-feedback pre-sum over taps 2 to 16

module hd_dfe_sum
  import hd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_test_en,
    input  logic                      i_en,
    input  logic                      i_start,
    input  logic     [ DFE_LEN_W-1:0] i_len,
    input  logic     [DFE_HIST_W-1:0] i_base,
    input  ctap_t    [  DFE_TAPS-1:0] i_taps,
    input  dfe_fb_t  [  DFE_HIST-1:0] i_hist,
    output logic                      o_done,
    output dfe_sum_t [           1:0] o_sum
);

  localparam int LANES = DFE_TAPS / FOLD;
  localparam int PROD_W = DFE_PROD_W;
  localparam int LANE_W = PROD_W + 2;
  localparam int STAGES = FOLD + 4;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [LANE_W-1:0] lane_t;
  typedef logic signed [LANE_W:0] pair_t;

  // Tap of lane j in phase p is 4j + PHASE_TAP[p], so b[2] with the newest value comes last
  localparam int PHASE_TAP[FOLD] = '{0, 3, 2, 1};

  // Phase and stage valids
  logic [STAGES:1] vld_r;
  logic [DFE_LEN_W-1:0] len_r;
  logic [DFE_HIST_W-1:0] base_r;
  logic [FOLD-1:0] phase;
  logic clk_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else if (i_en) begin
      vld_r <= {vld_r[STAGES-1:1], i_start};
    end
  end

  hd_clock_gate u_gate_hold (
      .i_clk    (i_clk),
      .i_en     (i_en & i_start),
      .i_test_en(i_test_en),
      .o_clk    (clk_hold)
  );

  always_ff @(posedge clk_hold) begin
    len_r  <= i_len;
    base_r <= i_base;
  end

  assign phase = {vld_r[FOLD-1:1], i_start};

  // Stage 0: select taps and history, partial products
  logic [DFE_LEN_W-1:0] len_0;
  logic [DFE_HIST_W-1:0] base_0;
  logic [1:0] phase_0;
  logic [LANES-1:0][DFE_IDX_W-1:0] tap_0;
  logic clk_a;
  dfe_part_t [LANES-1:0][3:0] part_a_r;
  logic [1:0] phase_a_r;

  assign len_0  = i_start ? i_len : len_r;
  assign base_0 = i_start ? i_base : base_r;

  always_comb begin
    phase_0 = '0;
    for (int p = 0; p < FOLD; p++) begin
      if (phase[p]) begin
        phase_0 = 2'(p);
      end
    end
    for (int j = 0; j < LANES; j++) begin
      tap_0[j] = DFE_IDX_W'(FOLD * j + PHASE_TAP[phase_0]);
    end
  end

  hd_clock_gate u_gate_a (
      .i_clk    (i_clk),
      .i_en     (i_en & (|phase)),
      .i_test_en(i_test_en),
      .o_clk    (clk_a)
  );

  // b[1] closes the loop elsewhere, and taps beyond the history add nothing
  always_ff @(posedge clk_a) begin
    for (int j = 0; j < LANES; j++) begin
      int k;
      dfe_fb_t value;
      ctap_t tap;
      k = int'(tap_0[j]) + 1;
      value = (k >= 2 && k - 1 <= int'(len_0)) ? i_hist[DFE_HIST_W'(int'(base_0)+1-k)] : '0;
      tap = i_taps[tap_0[j]];
      part_a_r[j][0] <= dfe_multiply(tap.re, value.re);
      part_a_r[j][1] <= dfe_multiply(tap.im, value.im);
      part_a_r[j][2] <= dfe_multiply(tap.re, value.im);
      part_a_r[j][3] <= dfe_multiply(tap.im, value.re);
    end
    phase_a_r <= phase_0;
  end

  // Stage 1: complex products
  logic clk_b;
  prod_t [LANES-1:0][1:0] prod_b_r;
  logic [1:0] phase_b_r;

  hd_clock_gate u_gate_b (
      .i_clk    (i_clk),
      .i_en     (i_en & (|vld_r[FOLD:1])),
      .i_test_en(i_test_en),
      .o_clk    (clk_b)
  );

  always_ff @(posedge clk_b) begin
    for (int j = 0; j < LANES; j++) begin
      prod_b_r[j][0] <= dfe_combine(part_a_r[j][0]) - dfe_combine(part_a_r[j][1]);
      prod_b_r[j][1] <= dfe_combine(part_a_r[j][2]) + dfe_combine(part_a_r[j][3]);
    end
    phase_b_r <= phase_a_r;
  end

  // Stage 2: lane accumulators, loaded in phase 0
  logic clk_c;
  lane_t [LANES-1:0][1:0] lane_c_r;

  hd_clock_gate u_gate_c (
      .i_clk    (i_clk),
      .i_en     (i_en & (|vld_r[FOLD+1:2])),
      .i_test_en(i_test_en),
      .o_clk    (clk_c)
  );

  always_ff @(posedge clk_c) begin
    for (int j = 0; j < LANES; j++) begin
      for (int a = 0; a < 2; a++) begin
        lane_c_r[j][a] <= (phase_b_r == '0 ? '0 : lane_c_r[j][a]) + LANE_W'(prod_b_r[j][a]);
      end
    end
  end

  // Adder tree, one register per level
  logic clk_d;
  logic clk_e;
  pair_t [1:0][1:0] pair_d_r;
  dfe_sum_t [1:0] sum_e_r;

  hd_clock_gate u_gate_d (
      .i_clk    (i_clk),
      .i_en     (i_en & vld_r[FOLD+2]),
      .i_test_en(i_test_en),
      .o_clk    (clk_d)
  );

  hd_clock_gate u_gate_e (
      .i_clk    (i_clk),
      .i_en     (i_en & vld_r[FOLD+3]),
      .i_test_en(i_test_en),
      .o_clk    (clk_e)
  );

  always_ff @(posedge clk_d) begin
    for (int h = 0; h < 2; h++) begin
      for (int a = 0; a < 2; a++) begin
        pair_d_r[h][a] <= (LANE_W + 1)'(lane_c_r[2*h][a]) + (LANE_W + 1)'(lane_c_r[2*h+1][a]);
      end
    end
  end

  always_ff @(posedge clk_e) begin
    for (int a = 0; a < 2; a++) begin
      sum_e_r[a] <= DFE_SUM_W'(pair_d_r[0][a]) + DFE_SUM_W'(pair_d_r[1][a]);
    end
  end

  assign o_sum  = sum_e_r;
  assign o_done = vld_r[STAGES];

`ifndef SYNTHESIS
  // One pre-sum at a time, four cycles apart at least
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> vld_r[FOLD-1:1] == '0)
  else $error("hd_dfe_sum: pre-sum started before the last one left its lanes");

`endif

endmodule
