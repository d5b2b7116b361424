// Front end conditioning

module hd_front
  import hd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_test_en,
    input  logic                  i_en,
    input  cfg_front_t            i_cfg,
    input  logic                  i_track,
    input  logic                  i_valid,
    input  logic       [IN_W-1:0] i_re,
    input  logic       [IN_W-1:0] i_im,
    output logic                  o_valid,
    output cplx_t                 o_data,
    output logic       [    15:0] o_agc_gain,
    output logic       [    15:0] o_iq_gain,
    output logic       [    15:0] o_iq_phase,
    output logic       [    25:0] o_power,
    output logic                  o_sat_dc,
    output logic                  o_sat_iq,
    output logic                  o_sat_agc,
    output logic                  o_in_gap
);

  // Pipeline positions, in cycles after the input
  localparam int LAT = 11;
  localparam int ST_DC = 3;
  localparam int ST_IQ = 7;
  localparam int ST_IQ_UPD = 10;
  localparam int ST_PWR_UPD = 14;
  localparam int ST_AGC_UPD = 18;

  // Estimator formats
  localparam int DC_FRAC = 22;
  localparam int DC_SHIFT_BASE = 6;
  localparam int DC_W = IN_W + DC_FRAC;
  localparam int IQ_ACC_W = 31;

  localparam logic signed [IQ_ACC_W+2:0] IQ_ACC_MIN = -(34'sd1 <<< 30);
  localparam logic signed [IQ_ACC_W+2:0] IQ_ACC_MAX = (34'sd1 <<< 30) - 34'sd1;
  localparam logic signed [DC_W-1:0] DC_MAX = DC_W'((1 <<< (IN_W - 1)) - 1) <<< DC_FRAC;

  typedef logic signed [SMP_W-1:0] word_t;

  // Gate the unit clock
  // Open the gate while reset is asserted, so that a reset in idle mode reaches every flop.
  logic clk_unit;

  hd_clock_gate u_gate_unit (
      .i_clk    (i_clk),
      .i_en     (i_en | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_unit)
  );

  // Register the configuration, because the loops below cannot absorb an input delay
  // Take the tracking settings in place of the normal ones while the sequencer tracks, so that the
  // switch reaches every step like a commit in the same cycle. The hold while locked is merged into
  // the registered freeze for the same reason.
  cfg_front_t cfg_r;

  always_ff @(posedge clk_unit) begin
    cfg_r <= i_cfg;
    if (i_track) begin
      cfg_r.agc_step   <= i_cfg.agc_step_track;
      cfg_r.agc_win    <= i_cfg.agc_win_track;
      cfg_r.iq_step    <= i_cfg.iq_step_track;
      cfg_r.dc_shift   <= i_cfg.dc_shift_track;
      cfg_r.agc_freeze <= i_cfg.agc_freeze | i_cfg.agc_freeze_locked;
    end
  end

  // Track pipeline fill and gaps

  logic [ST_AGC_UPD:1] fill_nxt, fill_r;
  logic [LAT:1] gap_nxt, gap_r;

  always_comb begin
    fill_nxt = {fill_r[ST_AGC_UPD-1:1], 1'b1};
    gap_nxt  = {gap_r[LAT-1:1], ~i_valid};
  end

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      fill_r <= '0;
    end else begin
      fill_r <= fill_nxt;
    end
  end

  always_ff @(posedge clk_unit) begin
    gap_r <= gap_nxt;
  end

  // Register the input, zero in gap cycles

  logic signed [IN_W-1:0] x_re_nxt, x_im_nxt, x_re_r, x_im_r;
  logic signed [DC_W-1:0] xs_re_nxt, xs_im_nxt, xs_re_r, xs_im_r;

  // Offset the DC shift code so the notch can be narrow at the lowest symbol rate
  logic [4:0] dc_shift;
  assign dc_shift = 5'(cfg_r.dc_shift) + 5'(DC_SHIFT_BASE);

  // Shift the DC input term here to keep the estimate loop short
  always_comb begin
    x_re_nxt  = i_valid ? $signed(i_re) : IN_W'(0);
    x_im_nxt  = i_valid ? $signed(i_im) : IN_W'(0);
    xs_re_nxt = $signed({x_re_nxt, {DC_FRAC{1'b0}}}) >>> dc_shift;
    xs_im_nxt = $signed({x_im_nxt, {DC_FRAC{1'b0}}}) >>> dc_shift;
  end

  always_ff @(posedge clk_unit) begin
    x_re_r  <= x_re_nxt;
    x_im_r  <= x_im_nxt;
    xs_re_r <= xs_re_nxt;
    xs_im_r <= xs_im_nxt;
  end

  // Track the DC estimate

  logic signed [DC_W-1:0] dc_re_nxt, dc_im_nxt, dc_re_r, dc_im_r;

  // Shift each term on its own so the estimate stays in the input range and needs no carry bit
  function automatic logic signed [DC_W-1:0] dc_update(input logic signed [DC_W-1:0] dc,
                                                       input logic signed [DC_W-1:0] x_shifted,
                                                       input logic [4:0] shift);
    return dc - (dc >>> shift) + x_shifted;
  endfunction

  always_comb begin
    dc_re_nxt = dc_re_r;
    dc_im_nxt = dc_im_r;
    if (fill_r[1]) begin
      if (!cfg_r.dc_en) begin
        dc_re_nxt = '0;
        dc_im_nxt = '0;
      end else begin
        dc_re_nxt = dc_update(dc_re_r, xs_re_r, dc_shift);
        dc_im_nxt = dc_update(dc_im_r, xs_im_r, dc_shift);
      end
    end
  end

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      dc_re_r <= '0;
      dc_im_r <= '0;
    end else begin
      dc_re_r <= dc_re_nxt;
      dc_im_r <= dc_im_nxt;
    end
  end

  // Round the estimate to two fraction bits
  logic signed [IN_W-1:0] x2_re_r, x2_im_r;
  word_t dcr_re_nxt, dcr_im_nxt, dcr_re_r, dcr_im_r;

  always_comb begin
    dcr_re_nxt = word_t'(((DC_W + 1)'(dc_re_r) + (DC_W + 1)'(1 <<< (DC_FRAC - 3))) >>> (DC_FRAC - 2));
    dcr_im_nxt = word_t'(((DC_W + 1)'(dc_im_r) + (DC_W + 1)'(1 <<< (DC_FRAC - 3))) >>> (DC_FRAC - 2));
  end

  always_ff @(posedge clk_unit) begin
    x2_re_r  <= x_re_r;
    x2_im_r  <= x_im_r;
    dcr_re_r <= dcr_re_nxt;
    dcr_im_r <= dcr_im_nxt;
  end

  // Subtract and clamp
  word_t d_re_nxt, d_im_nxt, d_re_r, d_im_r;
  logic sat_dc_nxt, sat_dc_r;
  logic signed [24:0] d_re_raw, d_im_raw;

  always_comb begin
    d_re_raw   = 25'($signed({x2_re_r, 2'b00})) - 25'(dcr_re_r);
    d_im_raw   = 25'($signed({x2_im_r, 2'b00})) - 25'(dcr_im_r);
    d_re_nxt   = front_clamp(d_re_raw);
    d_im_nxt   = front_clamp(d_im_raw);
    sat_dc_nxt = front_clamps(d_re_raw) | front_clamps(d_im_raw);
  end

  always_ff @(posedge clk_unit) begin
    d_re_r   <= d_re_nxt;
    d_im_r   <= d_im_nxt;
    sat_dc_r <= sat_dc_nxt;
  end

  logic signed [IQ_ACC_W-1:0] acc_g_nxt, acc_p_nxt, acc_g_r, acc_p_r;
  word_t coef_g_nxt, coef_p_nxt, coef_g_r, coef_p_r;

  // Select the coefficients
  always_comb begin
    coef_g_nxt = $signed(acc_g_r[IQ_ACC_W-1-:SMP_W]);
    coef_p_nxt = $signed(acc_p_r[IQ_ACC_W-1-:SMP_W]);
    if (!cfg_r.iq_en) begin
      coef_g_nxt = '0;
      coef_p_nxt = '0;
    end else if (cfg_r.iq_ovr) begin
      coef_g_nxt = cfg_r.iq_gain_ovr;
      coef_p_nxt = cfg_r.iq_phase_ovr;
    end
  end

  always_ff @(posedge clk_unit) begin
    coef_g_r <= coef_g_nxt;
    coef_p_r <= coef_p_nxt;
  end

  // Multiply by the gain and phase coefficients
  logic signed [2*SMP_W-1:0] prod_g, prod_p;

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_g (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(coef_g_r),
      .i_b(d_im_r),
      .o_p(prod_g)
  );

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_p (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(coef_p_r),
      .i_b(d_re_r),
      .o_p(prod_p)
  );

  word_t d4_re_r, d4_im_r, d5_re_r, d5_im_r, d6_re_r, d6_im_r;

  always_ff @(posedge clk_unit) begin
    d4_re_r <= d_re_r;
    d4_im_r <= d_im_r;
    d5_re_r <= d4_re_r;
    d5_im_r <= d4_im_r;
    d6_re_r <= d5_re_r;
    d6_im_r <= d5_im_r;
  end

  // Sum the products with the rounding constant
  logic signed [2*SMP_W:0] corr_nxt, corr_r;

  always_comb begin
    corr_nxt = (2 * SMP_W + 1)'(prod_g) + (2 * SMP_W + 1)'(prod_p) + (2 * SMP_W + 1)'(1 <<< 14);
  end

  always_ff @(posedge clk_unit) begin
    corr_r <= corr_nxt;
  end

  // Add to Q and clamp
  word_t u_re_nxt, u_im_nxt, u_re_r, u_im_r;
  logic sat_uq_nxt, sat_uq_r;
  logic signed [24:0] u_im_raw;

  always_comb begin
    u_im_raw   = 25'(d6_im_r) + 25'(corr_r >>> 15);
    u_re_nxt   = d6_re_r;
    u_im_nxt   = front_clamp(u_im_raw);
    sat_uq_nxt = front_clamps(u_im_raw);
  end

  always_ff @(posedge clk_unit) begin
    u_re_r   <= u_re_nxt;
    u_im_r   <= u_im_nxt;
    sat_uq_r <= sat_uq_nxt;
  end

  // Square and correlate the corrected sample
  logic signed [2*SMP_W-1:0] sq_re, sq_im, prod_cross;

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_sq_re (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(u_re_r),
      .i_b(u_re_r),
      .o_p(sq_re)
  );

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_sq_im (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(u_im_r),
      .i_b(u_im_r),
      .o_p(sq_im)
  );

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_cross (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(u_re_r),
      .i_b(u_im_r),
      .o_p(prod_cross)
  );

  // Scale the power difference and correlation by the step
  logic signed [2*SMP_W:0] err_g_nxt, err_g_r, err_p_nxt, err_p_r;

  always_comb begin
    err_g_nxt = ((2 * SMP_W + 1)'(sq_re) - (2 * SMP_W + 1)'(sq_im)) >>> cfg_r.iq_step;
    err_p_nxt = (2 * SMP_W + 1)'(prod_cross) >>> cfg_r.iq_step;
  end

  always_ff @(posedge clk_unit) begin
    err_g_r <= err_g_nxt;
    err_p_r <= err_p_nxt;
  end

  // Accumulate the estimates
  logic signed [IQ_ACC_W+2:0] acc_g_sum, acc_p_sum;
  logic sat_acc_nxt, sat_acc_r;

  always_comb begin
    acc_g_sum   = (IQ_ACC_W + 3)'(acc_g_r) + (IQ_ACC_W + 3)'(err_g_r);
    acc_p_sum   = (IQ_ACC_W + 3)'(acc_p_r) - (IQ_ACC_W + 3)'(err_p_r);
    acc_g_nxt   = acc_g_r;
    acc_p_nxt   = acc_p_r;
    sat_acc_nxt = 1'b0;
    if (fill_r[ST_IQ_UPD]) begin
      if (!cfg_r.iq_en) begin
        acc_g_nxt = '0;
        acc_p_nxt = '0;
      end else if (!cfg_r.iq_ovr) begin
        acc_g_nxt = IQ_ACC_W'(acc_g_sum);
        acc_p_nxt = IQ_ACC_W'(acc_p_sum);
        if (acc_g_sum > IQ_ACC_MAX) acc_g_nxt = IQ_ACC_W'(IQ_ACC_MAX);
        if (acc_g_sum < IQ_ACC_MIN) acc_g_nxt = IQ_ACC_W'(IQ_ACC_MIN);
        if (acc_p_sum > IQ_ACC_MAX) acc_p_nxt = IQ_ACC_W'(IQ_ACC_MAX);
        if (acc_p_sum < IQ_ACC_MIN) acc_p_nxt = IQ_ACC_W'(IQ_ACC_MIN);
        sat_acc_nxt = (acc_g_sum > IQ_ACC_MAX) || (acc_g_sum < IQ_ACC_MIN)
            || (acc_p_sum > IQ_ACC_MAX) || (acc_p_sum < IQ_ACC_MIN);
      end
    end
  end

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      acc_g_r   <= '0;
      acc_p_r   <= '0;
      sat_acc_r <= 1'b0;
    end else begin
      acc_g_r   <= acc_g_nxt;
      acc_p_r   <= acc_p_nxt;
      sat_acc_r <= sat_acc_nxt;
    end
  end

  // Apply the gain and close the AGC loop
  word_t y_re, y_im;
  logic sat_y;
  logic [15:0] gain_code;
  logic [25:0] power;
  logic sat_pwr;
  logic sat_lg;

  hd_front_agc u_agc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_test_en   (i_test_en),
      .i_en        (i_en),
      .i_agc_en    (cfg_r.agc_en),
      .i_agc_freeze(cfg_r.agc_freeze),
      .i_agc_win   (cfg_r.agc_win),
      .i_agc_step  (cfg_r.agc_step),
      .i_agc_target(cfg_r.agc_target),
      .i_pwr_upd   (fill_r[ST_PWR_UPD]),
      .i_agc_upd   (fill_r[ST_AGC_UPD]),
      .i_u_re      (u_re_r),
      .i_u_im      (u_im_r),
      .o_y_re      (y_re),
      .o_y_im      (y_im),
      .o_sat_y     (sat_y),
      .o_gain_code (gain_code),
      .o_power     (power),
      .o_sat_pwr   (sat_pwr),
      .o_sat_lg    (sat_lg)
  );

  // Align flags with the output sample

  logic [LAT:ST_DC+1] sat_dc_pipe_r;
  logic [LAT:ST_IQ+1] sat_uq_pipe_r;

  always_ff @(posedge clk_unit) begin
    sat_dc_pipe_r <= {sat_dc_pipe_r[LAT-1:ST_DC+1], sat_dc_r};
    sat_uq_pipe_r <= {sat_uq_pipe_r[LAT-1:ST_IQ+1], sat_uq_r};
  end

  always_comb begin
    o_valid    = fill_r[LAT] & i_en;
    o_data.re  = y_re;
    o_data.im  = y_im;
    o_agc_gain = gain_code;
    o_iq_gain  = acc_g_r[IQ_ACC_W-1-:SMP_W];
    o_iq_phase = acc_p_r[IQ_ACC_W-1-:SMP_W];
    o_power    = power;
    o_in_gap   = o_valid & gap_r[LAT];
    o_sat_dc   = o_valid & sat_dc_pipe_r[LAT];
    o_sat_iq   = o_valid & (sat_uq_pipe_r[LAT] | sat_acc_r);
    o_sat_agc  = o_valid & (sat_y | sat_lg | sat_pwr);
  end

  // Keep the output valid once filled
  a_valid_continuous :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) o_valid |=> o_valid);

  // Raise flags only with valid samples
  a_flags_valid :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n)
      (o_sat_dc | o_sat_iq | o_sat_agc | o_in_gap) |-> o_valid);

  // Freeze the AGC while locked when asked to
  a_hold_locked :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n)
      i_track && i_cfg.agc_freeze_locked |=> cfg_r.agc_freeze);

  // Keep the DC estimate in the input range
  a_dc_range :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) dc_re_r <= DC_MAX && dc_im_r <= DC_MAX);

  // Hold every register while the enable is low
  // verilog_format: off
  let unit_state = {
      cfg_r, fill_r, gap_r, x_re_r, x_im_r, xs_re_r, xs_im_r, dc_re_r, dc_im_r, x2_re_r,
      x2_im_r, dcr_re_r, dcr_im_r, d_re_r, d_im_r, sat_dc_r, coef_g_r, coef_p_r, prod_g, prod_p,
      d4_re_r, d4_im_r, d5_re_r, d5_im_r, d6_re_r, d6_im_r, corr_r, u_re_r, u_im_r, sat_uq_r, sq_re,
      sq_im, prod_cross, err_g_r, err_p_r, acc_g_r, acc_p_r, sat_acc_r, sat_dc_pipe_r, sat_uq_pipe_r
  };
  // verilog_format: on

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(unit_state));

  // Reach the estimators with a reset whatever the enable
  a_reset_reaches :
  assert property (@(posedge i_clk)
      !i_rst_n |=> (fill_r == '0) && (dc_re_r == '0) && (dc_im_r == '0) && (acc_g_r == '0) &&
                   (acc_p_r == '0));

endmodule
