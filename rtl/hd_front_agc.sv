// Front-end AGC

module hd_front_agc
  import hd_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_test_en,
    input  logic                    i_en,
    input  logic                    i_agc_en,
    input  logic                    i_agc_freeze,
    input  logic        [      3:0] i_agc_win,
    input  logic        [      3:0] i_agc_step,
    input  logic        [     25:0] i_agc_target,
    input  logic                    i_pwr_upd,
    input  logic                    i_agc_upd,
    input  logic signed [SMP_W-1:0] i_u_re,
    input  logic signed [SMP_W-1:0] i_u_im,
    output logic signed [SMP_W-1:0] o_y_re,
    output logic signed [SMP_W-1:0] o_y_im,
    output logic                    o_sat_y,
    output logic        [     15:0] o_gain_code,
    output logic        [     25:0] o_power,
    output logic                    o_sat_pwr,
    output logic                    o_sat_lg
);

  // Estimator formats
  localparam int PWR_FRAC = 8;
  localparam int PWR_ACC_W = 40;
  localparam int PWR_W = 26;
  localparam int ERR_FRAC = 12;
  localparam int ERR_W = 14;
  localparam int DIFF_W = PWR_W + 1;
  localparam int SCALED_W = DIFF_W + ERR_FRAC;
  localparam int LG_W = 35;
  localparam int LG_FRAC = 31;
  localparam int GAIN_FRAC = 11;
  localparam int MANT_W = GAIN_FRAC + 2;
  localparam int AGC_PROD_W = SMP_W + MANT_W;

  localparam logic signed [LG_W+2:0] LG_MIN = -((LG_W + 3)'(4) <<< LG_FRAC);
  localparam logic signed [LG_W+2:0] LG_MAX = ((LG_W + 3)'(8) <<< LG_FRAC) - (LG_W + 3)'(1);
  localparam logic [PWR_W-1:0] PWR_MAX = '1;
  localparam logic signed [SCALED_W-1:0] ERR_MIN = -(SCALED_W'(1) <<< (ERR_W - 1));
  localparam logic [PWR_ACC_W-1:0] PWR_ACC_MAX = {1'b1, {(PWR_ACC_W - 1) {1'b0}}};

  typedef logic signed [SMP_W-1:0] word_t;

  // Find the octave of the target
  function automatic logic [4:0] octave_of(input logic [PWR_W-1:0] value);
    logic [4:0] msb;
    msb = '0;
    for (int b = 0; b < PWR_W; b++) begin
      if (value[b]) msb = b[4:0];
    end
    return msb;
  endfunction

  // Gate the unit clock like the rest of the front end
  logic clk_unit;

  hd_clock_gate u_gate_unit (
      .i_clk    (i_clk),
      .i_en     (i_en | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_unit)
  );

  logic signed [LG_W-1:0] lg_nxt, lg_r;
  word_t gain_code;
  logic signed [MANT_W-1:0] mant_nxt, mant_r;
  logic [4:0] shift_nxt, shift_r, shift8_r, shift9_r;

  // Split the log gain into mantissa and shift
  always_comb begin
    gain_code = SMP_W'(lg_r >>> (LG_FRAC - GAIN_FRAC));
    mant_nxt  = $signed({2'b01, gain_code[GAIN_FRAC-1:0]});
    shift_nxt = 5'd12 - $unsigned(gain_code[SMP_W-1:GAIN_FRAC]);
  end

  always_ff @(posedge clk_unit) begin
    mant_r   <= mant_nxt;
    shift_r  <= shift_nxt;
    shift8_r <= shift_r;
    shift9_r <= shift8_r;
  end

  logic signed [AGC_PROD_W-1:0] agc_re, agc_im;

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(MANT_W)
  ) u_mul_agc_re (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(i_u_re),
      .i_b(mant_r),
      .o_p(agc_re)
  );

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(MANT_W)
  ) u_mul_agc_im (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(i_u_im),
      .i_b(mant_r),
      .o_p(agc_im)
  );

  // Shift down, keeping one bit for rounding
  logic signed [24:0] half_re_nxt, half_im_nxt, half_re_r, half_im_r;

  always_comb begin
    half_re_nxt = 25'(agc_re >>> shift9_r);
    half_im_nxt = 25'(agc_im >>> shift9_r);
  end

  always_ff @(posedge clk_unit) begin
    half_re_r <= half_re_nxt;
    half_im_r <= half_im_nxt;
  end

  // Round and clamp the output
  word_t y_re_nxt, y_im_nxt, y_re_r, y_im_r;
  logic sat_y_nxt, sat_y_r;
  logic signed [24:0] y_re_raw, y_im_raw;

  always_comb begin
    y_re_raw  = (half_re_r + 25'sd1) >>> 1;
    y_im_raw  = (half_im_r + 25'sd1) >>> 1;
    y_re_nxt  = front_clamp(y_re_raw);
    y_im_nxt  = front_clamp(y_im_raw);
    sat_y_nxt = front_clamps(y_re_raw) | front_clamps(y_im_raw);
  end

  always_ff @(posedge clk_unit) begin
    y_re_r  <= y_re_nxt;
    y_im_r  <= y_im_nxt;
    sat_y_r <= sat_y_nxt;
  end

  // Square the output
  logic signed [2*SMP_W-1:0] pwr_re, pwr_im;

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_pwr_re (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(y_re_r),
      .i_b(y_re_r),
      .o_p(pwr_re)
  );

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(SMP_W)
  ) u_mul_pwr_im (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(y_im_r),
      .i_b(y_im_r),
      .o_p(pwr_im)
  );

  logic [2*SMP_W-1:0] pwr_sum;
  logic [PWR_ACC_W-1:0] pwr_nxt, pwr_r;

  // Scale the new power by the window before the accumulator
  always_comb begin
    pwr_sum = $unsigned(pwr_re) + $unsigned(pwr_im);
    pwr_nxt = {pwr_sum, {PWR_FRAC{1'b0}}} >> i_agc_win;
  end

  always_ff @(posedge clk_unit) begin
    pwr_r <= pwr_nxt;
  end

  // Update the leaky mean
  logic [PWR_ACC_W-1:0] pacc_nxt, pacc_r;
  logic [PWR_ACC_W-1:0] pacc_sum;

  always_comb begin
    pacc_sum = pacc_r - (pacc_r >> i_agc_win) + pwr_r;
    pacc_nxt = i_pwr_upd ? pacc_sum : pacc_r;
  end

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      pacc_r <= '0;
    end else begin
      pacc_r <= pacc_nxt;
    end
  end

  // Report the mean, limited to 26 bits
  logic [PWR_W-1:0] pmean_nxt, pmean_r;
  logic sat_pwr_nxt, sat_pwr_r;

  always_comb begin
    sat_pwr_nxt = |pacc_r[PWR_ACC_W-1:PWR_FRAC+PWR_W];
    pmean_nxt   = sat_pwr_nxt ? PWR_MAX : pacc_r[PWR_FRAC+:PWR_W];
  end

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      pmean_r   <= '0;
      sat_pwr_r <= 1'b0;
    end else begin
      pmean_r   <= pmean_nxt;
      sat_pwr_r <= sat_pwr_nxt;
    end
  end

  // Take the power deficit and the octave of the target
  logic signed [DIFF_W-1:0] diff_r;
  logic [4:0] octave_r;

  always_ff @(posedge clk_unit) begin
    diff_r   <= $signed({1'b0, i_agc_target}) - $signed({1'b0, pmean_r});
    octave_r <= octave_of(i_agc_target);
  end

  logic signed [SCALED_W-1:0] agc_scaled;
  logic signed [ERR_W-1:0] agc_err;
  logic sat_err_nxt, sat_err_r;
  logic signed [LG_W+2:0] agc_err_nxt, agc_err_r;

  // Scale the deficit to the target octave, limit it, and apply the step
  always_comb begin
    agc_scaled  = (SCALED_W'(diff_r) <<< ERR_FRAC) >>> octave_r;
    sat_err_nxt = agc_scaled < ERR_MIN;
    agc_err     = sat_err_nxt ? ERR_W'(ERR_MIN) : ERR_W'(agc_scaled);
    agc_err_nxt = (LG_W + 3)'(agc_err) <<< (4'd15 - i_agc_step);
  end

  always_ff @(posedge clk_unit) begin
    agc_err_r <= agc_err_nxt;
    sat_err_r <= sat_err_nxt;
  end

  // Step the log gain
  logic signed [LG_W+2:0] lg_sum;
  logic sat_lg_nxt, sat_lg_r;

  always_comb begin
    lg_sum     = (LG_W + 3)'(lg_r) + agc_err_r;
    lg_nxt     = lg_r;
    sat_lg_nxt = 1'b0;
    if (i_agc_upd) begin
      if (!i_agc_en) begin
        lg_nxt = '0;
      end else if (!i_agc_freeze) begin
        lg_nxt = LG_W'(lg_sum);
        if (lg_sum > LG_MAX) lg_nxt = LG_W'(LG_MAX);
        if (lg_sum < LG_MIN) lg_nxt = LG_W'(LG_MIN);
        sat_lg_nxt = (lg_sum > LG_MAX) || (lg_sum < LG_MIN) || sat_err_r;
      end
    end
  end

  always_ff @(posedge clk_unit) begin
    if (!i_rst_n) begin
      lg_r     <= '0;
      sat_lg_r <= 1'b0;
    end else begin
      lg_r     <= lg_nxt;
      sat_lg_r <= sat_lg_nxt;
    end
  end

  assign o_y_re = y_re_r;
  assign o_y_im = y_im_r;
  assign o_sat_y = sat_y_r;
  assign o_gain_code = $unsigned(gain_code);
  assign o_power = pmean_r;
  assign o_sat_pwr = sat_pwr_r;
  assign o_sat_lg = sat_lg_r;

  // Keep the log gain in range
  a_gain_range :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n)
      (LG_W + 3)'(lg_r) >= LG_MIN && (LG_W + 3)'(lg_r) <= LG_MAX);

  // Keep the power mean below 2^39
  a_pwr_range :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) pacc_r <= PWR_ACC_MAX);

  // Keep the gain shift in range
  a_shift_range :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) shift_r >= 5'd5 && shift_r <= 5'd16);

  // Updates while frozen
  let frozen_update = i_agc_upd && i_agc_en && i_agc_freeze;

  // Hold the log gain while frozen
  a_freeze_holds :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) frozen_update |=> $stable(lg_r));

  // Raise no clamp flag while frozen
  a_freeze_no_flag :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) frozen_update |=> !sat_lg_r);

  // Hold every register while the enable is low
  // verilog_format: off
  let unit_state = {
      mant_r, shift_r, shift8_r, shift9_r, agc_re, agc_im, half_re_r, half_im_r, y_re_r, y_im_r,
      sat_y_r, pwr_re, pwr_im, pwr_r, pacc_r, pmean_r, sat_pwr_r, diff_r, octave_r, agc_err_r,
      sat_err_r, lg_r, sat_lg_r
  };
  // verilog_format: on

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(unit_state));

  // Reach the estimators with a reset whatever the enable
  a_reset_reaches :
  assert property (@(posedge i_clk) !i_rst_n |=> (pacc_r == '0) && (pmean_r == '0) && (lg_r == '0));

endmodule
