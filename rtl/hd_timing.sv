// Timing recovery

module hd_timing
  import hd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_test_en,
    input  logic                   i_en,
    input  cfg_timing_t            i_cfg,
    input  logic                   i_track,
    input  logic                   i_valid,
    input  cplx_t       [NPOL-1:0] i_data,
    output logic                   o_strobe,
    output logic                   o_last,
    output cplx_t       [NPOL-1:0] o_data,
    output logic        [    31:0] o_integ,
    output logic                   o_sat_nco,
    output logic                   o_sat_loop,
    output logic        [NPOL-1:0] o_sat_farrow
);

  localparam int START_SAMPLES = 32;
  localparam int START_W = $clog2(START_SAMPLES + 1);
  localparam int PHASE_W = 32;
  localparam int RECIP_W = 23;
  localparam int RES_SHIFT = 10;
  localparam int RES_W = PHASE_W - 1 - RES_SHIFT;
  localparam int RES_HALF = 10;
  localparam int PROD_W = RES_W + RECIP_W;
  localparam int MU_SHIFT = 22;
  localparam int MU_W = 16;
  localparam int U_W = 33;
  localparam int INC_DIFF_W = 35;
  localparam int DELAY = 5;
  localparam int STAGES = 14;
  localparam logic [PHASE_W-1:0] INC_MAX = 32'h8000_0000;

  // Unit clock and start state
  logic clk_unit;
  logic sat_loop;
  logic [START_W-1:0] start_cnt_r;
  logic running;
  logic [PHASE_W-1:0] acc_r;
  logic [PHASE_W-1:0] inc_r;
  logic inc_sat_r;
  logic wrap_r;
  logic signed [U_W-1:0] loop_u;
  logic signed [INC_DIFF_W-1:0] inc_diff;
  logic [PHASE_W-1:0] inc_min;
  logic [PHASE_W:0] acc_sum;

  // Fractional interval
  logic [RECIP_W-1:0] recip;
  logic [RES_W-1:0] res_top;
  logic [RES_W-RES_HALF-1:0] mu_mul_a;
  logic [RECIP_W-1:0] mu_mul_b;
  logic [RES_W-RES_HALF+RECIP_W-1:0] mu_mul_p;
  logic [RES_HALF-1:0] res_low_r;
  logic [RECIP_W-1:0] recip_hold_r;
  logic [RES_W-RES_HALF+RECIP_W-1:0] mu_pp_hi_r;
  logic [RES_HALF+RECIP_W-1:0] mu_pp_lo_r;
  logic [PROD_W-1:MU_SHIFT] mu_prod_r;
  // Low product bits are dropped by the floor
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PROD_W-1:0] mu_prod;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MU_W-1:0] mu_r;
  logic mu_pp_vld_r;
  logic mu_prod_vld_r;
  logic mu_vld_r;

  // Delay line and Farrow stages
  cplx_t [NPOL-1:0] delay_r[DELAY];
  logic [STAGES:1] stage_vld_r;
  logic [STAGES:1] stage_en;
  logic [STAGES:1] stage_clk;
  logic half_r;
  logic last_r;
  logic [NPOL-1:0][1:0] lane_sat;

  // Gate the unit clock
  // Open the gate while reset is asserted, so that a reset in idle mode reaches every flop.
  hd_clock_gate u_gate_unit (
      .i_clk    (i_clk),
      .i_en     (i_en | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_unit)
  );

  // Start the NCO once the first reciprocal is ready
  // Cycles are counted rather than valid samples, so the front end latency does not move the sample index.
  assign running = (start_cnt_r == START_W'(START_SAMPLES));

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      start_cnt_r <= '0;
    end else if (!running) begin
      start_cnt_r <= start_cnt_r + 1'b1;
    end
  end

  // Total increment
  // The lower bound is half the programmed increment rather than 0, because an increment of 0 stops
  // the strobes and with them every later loop update, so an overdriven loop would never recover.
  assign inc_diff = $signed(INC_DIFF_W'({1'b0, i_cfg.inc})) - INC_DIFF_W'(loop_u);
  assign inc_min  = {1'b0, i_cfg.inc[PHASE_W-1:1]};

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      inc_r     <= '0;
      inc_sat_r <= 1'b0;
    end else if (inc_diff < $signed(INC_DIFF_W'(inc_min))) begin
      inc_r     <= inc_min;
      inc_sat_r <= 1'b1;
    end else if (inc_diff > $signed(INC_DIFF_W'({1'b0, INC_MAX}))) begin
      inc_r     <= INC_MAX;
      inc_sat_r <= 1'b1;
    end else begin
      inc_r     <= inc_diff[PHASE_W-1:0];
      inc_sat_r <= 1'b0;
    end
  end

  // Phase accumulator
  assign acc_sum = {1'b0, acc_r} + {1'b0, inc_r};

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      acc_r  <= '0;
      wrap_r <= 1'b0;
    end else if (running) begin
      acc_r  <= acc_sum[PHASE_W-1:0];
      wrap_r <= acc_sum[PHASE_W];
    end else begin
      wrap_r <= 1'b0;
    end
  end

  assign o_sat_nco = inc_sat_r & running & i_en;

  // Reciprocal of the programmed increment
  hd_timing_recip #(
      .RECIP_W(RECIP_W)
  ) u_recip (
      .i_clk  (clk_unit),
      .i_rst_n(i_rst_n),
      .i_inc  (i_cfg.inc),
      .o_recip(recip)
  );

  // mu = residue times reciprocal
  assign res_top = acc_r[PHASE_W-2:RES_SHIFT];

  assign mu_prod = (PROD_W'(mu_pp_hi_r) << RES_HALF) + PROD_W'(mu_pp_lo_r);

  // Share one multiplier between the two halves of the residue, upper half first, because wraps
  // are at least two cycles apart and mu is not needed before the second Farrow stage
  assign mu_mul_a = wrap_r ? res_top[RES_W-1:RES_HALF] : (RES_W - RES_HALF)'(res_low_r);
  assign mu_mul_b = wrap_r ? recip : recip_hold_r;
  assign mu_mul_p = (RES_W - RES_HALF + RECIP_W)'(mu_mul_a) * (RES_W - RES_HALF + RECIP_W)'(mu_mul_b);

  always_ff @(posedge clk_unit) begin
    if (wrap_r) begin
      mu_pp_hi_r   <= mu_mul_p;
      res_low_r    <= res_top[RES_HALF-1:0];
      recip_hold_r <= recip;
    end
    if (mu_pp_vld_r) begin
      mu_pp_lo_r <= (RES_HALF + RECIP_W)'(mu_mul_p);
    end
    if (mu_prod_vld_r) begin
      mu_prod_r <= mu_prod[PROD_W-1:MU_SHIFT];
    end
    if (mu_vld_r) begin
      if (|mu_prod_r[PROD_W-1:MU_SHIFT+MU_W]) begin
        mu_r <= '1;
      end else begin
        mu_r <= mu_prod_r[MU_SHIFT+:MU_W];
      end
    end
  end

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      mu_pp_vld_r   <= 1'b0;
      mu_prod_vld_r <= 1'b0;
      mu_vld_r      <= 1'b0;
    end else begin
      mu_pp_vld_r   <= wrap_r;
      mu_prod_vld_r <= mu_pp_vld_r;
      mu_vld_r      <= mu_prod_vld_r;
    end
  end

  // Input delay line
  always_ff @(posedge clk_unit) begin
    delay_r[0] <= i_data;
    for (int k = 1; k < DELAY; k++) begin
      delay_r[k] <= delay_r[k-1];
    end
  end

  // Farrow stage valid bits
  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      stage_vld_r <= '0;
    end else begin
      stage_vld_r <= {stage_vld_r[STAGES-1:1], mu_vld_r};
    end
  end

  // Stage clock gates
  for (genvar s = 1; s <= STAGES; s++) begin : g_gate
    if (s == 1) begin : g_first
      assign stage_en[s] = (i_en & mu_vld_r) | ~i_rst_n;
    end else begin : g_next
      assign stage_en[s] = (i_en & stage_vld_r[s-1]) | ~i_rst_n;
    end

    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (stage_en[s]),
        .i_test_en(i_test_en),
        .o_clk    (stage_clk[s])
    );
  end

  // mu joins the Farrow stages at stage 2
  for (genvar s = 2; s <= 8; s++) begin : g_mu
    logic [MU_W-1:0] mu_stage_r;
    if (s == 2) begin : g_first
      always_ff @(posedge stage_clk[s]) begin
        mu_stage_r <= mu_r;
      end
    end else begin : g_next
      always_ff @(posedge stage_clk[s]) begin
        mu_stage_r <= g_mu[s-1].mu_stage_r;
      end
    end
  end

  // One lane per real component
  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    hd_timing_farrow #(
        .STAGES(STAGES),
        .MU_W  (MU_W)
    ) u_farrow_re (
        .i_rst_n    (i_rst_n),
        .i_clk_stage(stage_clk),
        .i_vm1      (delay_r[1][p].re),
        .i_v0       (delay_r[2][p].re),
        .i_v1       (delay_r[3][p].re),
        .i_v2       (delay_r[4][p].re),
        .i_mu_c3    (g_mu[2].mu_stage_r),
        .i_mu_h2    (g_mu[5].mu_stage_r),
        .i_mu_h1    (g_mu[8].mu_stage_r),
        .o_y        (o_data[p].re),
        .o_sat      (lane_sat[p][0])
    );

    hd_timing_farrow #(
        .STAGES(STAGES),
        .MU_W  (MU_W)
    ) u_farrow_im (
        .i_rst_n    (i_rst_n),
        .i_clk_stage(stage_clk),
        .i_vm1      (delay_r[1][p].im),
        .i_v0       (delay_r[2][p].im),
        .i_v1       (delay_r[3][p].im),
        .i_v2       (delay_r[4][p].im),
        .i_mu_c3    (g_mu[2].mu_stage_r),
        .i_mu_h2    (g_mu[5].mu_stage_r),
        .i_mu_h1    (g_mu[8].mu_stage_r),
        .o_y        (o_data[p].im),
        .o_sat      (lane_sat[p][1])
    );

    assign o_sat_farrow[p] = o_strobe & (|lane_sat[p]);
  end

  // Pair phase, mid-symbol first
  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      half_r <= 1'b0;
      last_r <= 1'b0;
    end else if (stage_vld_r[STAGES-1]) begin
      half_r <= ~half_r;
      last_r <= half_r;
    end
  end

  assign o_strobe = stage_vld_r[STAGES] & i_en;
  assign o_last   = stage_vld_r[STAGES] & last_r;

  // Narrow the loop in steps while the sequencer tracks
  logic [3:0] narrow_r;
  logic [15:0] narrow_count_r;
  logic [3:0] narrow_step;
  logic [5:0] kp_shift_sum;
  logic [6:0] ki_shift_sum;
  step_t kp_eff;
  step_t ki_eff;

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n || !i_track) begin
      narrow_r       <= '0;
      narrow_count_r <= '0;
    end else if (o_strobe && o_last && narrow_r < i_cfg.narrow_steps) begin
      if (narrow_count_r + 1'b1 >= i_cfg.narrow_period) begin
        narrow_r       <= narrow_r + 1'b1;
        narrow_count_r <= '0;
      end else begin
        narrow_count_r <= narrow_count_r + 1'b1;
      end
    end
  end

  // Halve kp and quarter ki per step, which keeps the damping
  assign narrow_step  = (narrow_r < i_cfg.narrow_steps) ? narrow_r : i_cfg.narrow_steps;
  assign kp_shift_sum = 6'(i_cfg.kp.shift) + 6'(narrow_step);
  assign ki_shift_sum = 7'(i_cfg.ki.shift) + 7'({narrow_step, 1'b0});

  always_comb begin
    kp_eff       = i_cfg.kp;
    ki_eff       = i_cfg.ki;
    kp_eff.shift = (kp_shift_sum > 6'd31) ? 5'd31 : kp_shift_sum[4:0];
    ki_eff.shift = (ki_shift_sum > 7'd31) ? 5'd31 : ki_shift_sum[4:0];
  end

  // Detector and loop filter
  hd_timing_loop #(
      .U_W(U_W)
  ) u_loop (
      .i_clk     (clk_unit),
      .i_rst_n   (i_rst_n),
      .i_loop_en (i_cfg.loop_en),
      .i_freeze  (i_cfg.freeze),
      .i_kp      (kp_eff),
      .i_ki      (ki_eff),
      .i_strobe  (o_strobe),
      .i_last    (o_last),
      .i_data    (o_data),
      .o_u       (loop_u),
      .o_integ   (o_integ),
      .o_sat_loop(sat_loop)
  );

  assign o_sat_loop = sat_loop & i_en;

  // Assertions
`ifndef SYNTHESIS
  logic last_prev_r;
  cplx_t [NPOL-1:0] delay_first;
  cplx_t [NPOL-1:0] delay_last;

  assign delay_first = delay_r[0];
  assign delay_last  = delay_r[DELAY-1];

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      last_prev_r <= 1'b1;
    end else if (o_strobe) begin
      last_prev_r <= o_last;
    end
  end

  a_strobe_spacing :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) o_strobe |=> !o_strobe)
  else $error("hd_timing: strobes less than two cycles apart");

  a_last_alternates :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) o_strobe |-> (o_last != last_prev_r))
  else $error("hd_timing: o_last does not alternate");

  a_inc_clamp :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) inc_r <= INC_MAX)
  else $error("hd_timing: increment above the clamp");

  a_wrap_spacing :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) wrap_r |=> !wrap_r)
  else $error("hd_timing: wraps in consecutive cycles share the mu multiplier");

  a_valid_running :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) running |-> i_valid)
  else $error("hd_timing: input gap while the NCO runs");

  a_stages_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |-> stage_en == '0)
  else $error("hd_timing: Farrow stage gate open with the unit enable low");

  // Hold every register while the enable is low
  // verilog_format: off
  let unit_state = {
      start_cnt_r, acc_r, inc_r, inc_sat_r, wrap_r, recip, mu_pp_vld_r, mu_prod_vld_r, mu_vld_r,
      mu_r, stage_vld_r, half_r, last_r, delay_first, delay_last, loop_u, o_integ, o_data,
      narrow_r, narrow_count_r
  };
  // verilog_format: on

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(unit_state))
  else $error("hd_timing: state changed with the unit enable low");

  a_reset_reaches :
  assert property (@(posedge i_clk)
      !i_rst_n |=> (start_cnt_r == '0) && (acc_r == '0) && (inc_r == '0) && !wrap_r &&
                   (stage_vld_r == '0) && !mu_vld_r && !half_r && (loop_u == '0) &&
                   (o_integ == '0) && (narrow_r == '0) && (narrow_count_r == '0))
  else $error("hd_timing: reset did not reach the unit");
`endif

endmodule
