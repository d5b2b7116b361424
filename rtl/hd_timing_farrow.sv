// Timing cubic Farrow lane

module hd_timing_farrow
  import hd_pkg::*;
#(
    parameter int STAGES = 14,
    parameter int MU_W   = 16
) (
    input  logic            i_rst_n,
    input  logic [STAGES:1] i_clk_stage,
    input  smp_t            i_vm1,
    input  smp_t            i_v0,
    input  smp_t            i_v1,
    input  smp_t            i_v2,
    input  logic [MU_W-1:0] i_mu_c3,
    input  logic [MU_W-1:0] i_mu_h2,
    input  logic [MU_W-1:0] i_mu_h1,
    output smp_t            o_y,
    output logic            o_sat
);

  localparam int DIFF_W = SMP_W + 1;
  localparam int C_W = 20;
  localparam int T3_W = 22;
  localparam int H2_W = 23;
  localparam int H1_W = 24;
  localparam int PP_W = 34;
  localparam int SUM_W = 42;
  localparam int Q_W = 43;
  localparam int D_W = 21;
  localparam int HALF_W = MU_W / 2;
  localparam logic signed [9:0] K_HI = 10'sd341;
  localparam logic signed [9:0] K_LO = 10'sd171;
  localparam int K_SPLIT = 9;
  localparam int GUARD = 2;
  localparam int ROUND_SHIFT = 22;

  // Stage data
  logic signed [DIFF_W-1:0] a_r;
  logic signed [DIFF_W-1:0] b_r;
  logic signed [DIFF_W:0] c_r;
  logic signed [C_W-1:0] c3_r;
  logic signed [C_W-1:0] c2_s2_r;
  logic signed [C_W-1:0] c2_s3_r;
  logic signed [C_W-1:0] c2_s4_r;
  logic signed [C_W:0] t_r;
  logic signed [C_W-1:0] c1_s3_r;
  logic signed [C_W-1:0] c1_s4_r;
  logic signed [C_W-1:0] c1_s5_r;
  logic signed [C_W-1:0] c1_s6_r;
  logic signed [C_W-1:0] c1_s7_r;
  logic signed [PP_W-1:0] pp3_hi_r;
  logic signed [PP_W-1:0] pp3_lo_r;
  logic signed [T3_W-1:0] t3_r;
  logic signed [H2_W-1:0] h2_r;
  logic signed [PP_W-1:0] pp2_hi_r;
  logic signed [PP_W-1:0] pp2_lo_r;
  logic signed [H2_W-1:0] t2_r;
  logic signed [H1_W-1:0] h1_r;
  logic signed [PP_W-1:0] pp1_hi_r;
  logic signed [PP_W-1:0] pp1_lo_r;
  logic signed [H1_W-1:0] t1_r;
  logic signed [PP_W-1:0] ppk_hi_r;
  logic signed [PP_W-1:0] ppk_lo_r;
  logic signed [Q_W-1:0] q_r;
  logic signed [D_W-1:0] d_r;
  smp_t y_r;
  logic sat_r;

  logic signed [SUM_W-1:0] sum3;
  logic signed [SUM_W-1:0] sum2;
  logic signed [SUM_W-1:0] sum1;
  logic signed [Q_W-1:0] q_nxt;
  logic signed [Q_W-1:0] rounded;
  logic signed [D_W:0] y_wide;

  // Base sample follows the stages
  for (genvar s = 1; s < STAGES; s++) begin : g_v0
    smp_t v0_r;
    if (s == 1) begin : g_first
      always_ff @(posedge i_clk_stage[s]) begin
        v0_r <= i_v0;
      end
    end else begin : g_next
      always_ff @(posedge i_clk_stage[s]) begin
        v0_r <= g_v0[s-1].v0_r;
      end
    end
  end

  // Differences of the four points
  always_ff @(posedge i_clk_stage[1]) begin
    a_r <= DIFF_W'(i_v0) - DIFF_W'(i_v1);
    b_r <= DIFF_W'(i_v2) - DIFF_W'(i_vm1);
    c_r <= (DIFF_W + 1)'(i_vm1) + (DIFF_W + 1)'(i_v1) - ((DIFF_W + 1)'(i_v0) <<< 1);
  end

  // Coefficients C3, C2 and the first part of C1
  always_ff @(posedge i_clk_stage[2]) begin
    c3_r    <= C_W'(b_r) + C_W'(a_r) + (C_W'(a_r) <<< 1);
    c2_s2_r <= C_W'(c_r) + (C_W'(c_r) <<< 1);
    t_r     <= ((C_W + 1)'(a_r) <<< 3) + (C_W + 1)'(a_r) + (C_W + 1)'(b_r);
  end

  // C1 and the partial products of C3 * mu, C1 fits in C_W bits although t does not
  always_ff @(posedge i_clk_stage[3]) begin
    c1_s3_r  <= C_W'(-(C_W + 1)'(t_r) - (C_W + 1)'(c2_s2_r));
    pp3_hi_r <= PP_W'(c3_r * $signed({1'b0, i_mu_c3[MU_W-1:HALF_W]}));
    pp3_lo_r <= PP_W'(c3_r * $signed({1'b0, i_mu_c3[HALF_W-1:0]}));
    c2_s3_r  <= c2_s2_r;
  end

  // t3 = floor(C3 * mu / 2^14)
  assign sum3 = (SUM_W'(pp3_hi_r) <<< HALF_W) + SUM_W'(pp3_lo_r);

  always_ff @(posedge i_clk_stage[4]) begin
    t3_r    <= T3_W'(sum3 >>> (MU_W - GUARD));
    c2_s4_r <= c2_s3_r;
    c1_s4_r <= c1_s3_r;
  end

  // h2 = t3 + 4 * C2
  always_ff @(posedge i_clk_stage[5]) begin
    h2_r    <= H2_W'(t3_r) + (H2_W'(c2_s4_r) <<< GUARD);
    c1_s5_r <= c1_s4_r;
  end

  // Partial products of h2 * mu
  always_ff @(posedge i_clk_stage[6]) begin
    pp2_hi_r <= PP_W'(h2_r * $signed({1'b0, i_mu_h2[MU_W-1:HALF_W]}));
    pp2_lo_r <= PP_W'(h2_r * $signed({1'b0, i_mu_h2[HALF_W-1:0]}));
    c1_s6_r  <= c1_s5_r;
  end

  // t2 = floor(h2 * mu / 2^16)
  assign sum2 = (SUM_W'(pp2_hi_r) <<< HALF_W) + SUM_W'(pp2_lo_r);

  always_ff @(posedge i_clk_stage[7]) begin
    t2_r    <= H2_W'(sum2 >>> MU_W);
    c1_s7_r <= c1_s6_r;
  end

  // h1 = t2 + 4 * C1
  always_ff @(posedge i_clk_stage[8]) begin
    h1_r <= H1_W'(t2_r) + (H1_W'(c1_s7_r) <<< GUARD);
  end

  // Partial products of h1 * mu
  always_ff @(posedge i_clk_stage[9]) begin
    pp1_hi_r <= PP_W'(h1_r * $signed({1'b0, i_mu_h1[MU_W-1:HALF_W]}));
    pp1_lo_r <= PP_W'(h1_r * $signed({1'b0, i_mu_h1[HALF_W-1:0]}));
  end

  // t1 = floor(h1 * mu / 2^16)
  assign sum1 = (SUM_W'(pp1_hi_r) <<< HALF_W) + SUM_W'(pp1_lo_r);

  always_ff @(posedge i_clk_stage[10]) begin
    t1_r <= H1_W'(sum1 >>> MU_W);
  end

  // Partial products of t1 * round(2^20 / 6)
  always_ff @(posedge i_clk_stage[11]) begin
    ppk_hi_r <= PP_W'(t1_r * K_HI);
    ppk_lo_r <= PP_W'(t1_r * K_LO);
  end

  assign q_nxt = (Q_W'(ppk_hi_r) <<< K_SPLIT) + Q_W'(ppk_lo_r);

  always_ff @(posedge i_clk_stage[12]) begin
    q_r <= q_nxt;
  end

  // Round the correction to the sample LSB
  assign rounded = q_r + (Q_W'(1) <<< (ROUND_SHIFT - 1));

  always_ff @(posedge i_clk_stage[13]) begin
    d_r <= D_W'(rounded >>> ROUND_SHIFT);
  end

  // Add the base sample and saturate
  assign y_wide = (D_W + 1)'(d_r) + (D_W + 1)'(g_v0[13].v0_r);

  always_ff @(posedge i_clk_stage[14]) begin
    if (y_wide > (D_W + 1)'(32767)) begin
      y_r   <= 16'sh7FFF;
      sat_r <= 1'b1;
    end else if (y_wide < -(D_W + 1)'(32768)) begin
      y_r   <= 16'sh8000;
      sat_r <= 1'b1;
    end else begin
      y_r   <= smp_t'(y_wide);
      sat_r <= 1'b0;
    end
  end

  assign o_y   = y_r;
  assign o_sat = sat_r;

  // Assertions
`ifndef SYNTHESIS
  a_c1_range :
  assert property (@(posedge i_clk_stage[3]) disable iff (!i_rst_n)
      ((-(C_W + 2)'(t_r) - (C_W + 2)'(c2_s2_r)) == (C_W + 2)'(C_W'(-(C_W + 1)'(t_r) - (C_W + 1)'(c2_s2_r)))))
  else $error("hd_timing_farrow: C1 outside %0d bits", C_W);

  a_t3_range :
  assert property (@(posedge i_clk_stage[4]) disable iff (!i_rst_n)
      (sum3 >>> (MU_W - GUARD)) == SUM_W'(T3_W'(sum3 >>> (MU_W - GUARD))))
  else $error("hd_timing_farrow: t3 outside %0d bits", T3_W);

  a_t2_range :
  assert property (@(posedge i_clk_stage[7]) disable iff (!i_rst_n)
      (sum2 >>> MU_W) == SUM_W'(H2_W'(sum2 >>> MU_W)))
  else $error("hd_timing_farrow: t2 outside %0d bits", H2_W);

  a_t1_range :
  assert property (@(posedge i_clk_stage[10]) disable iff (!i_rst_n)
      (sum1 >>> MU_W) == SUM_W'(H1_W'(sum1 >>> MU_W)))
  else $error("hd_timing_farrow: t1 outside %0d bits", H1_W);
`endif

endmodule
