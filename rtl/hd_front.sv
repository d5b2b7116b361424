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

  localparam logic signed [IQ_ACC_W+2:0] IQ_ACC_MIN = -(34'sd1 <<< 30);
  localparam logic signed [IQ_ACC_W+2:0] IQ_ACC_MAX = (34'sd1 <<< 30) - 34'sd1;
  localparam logic signed [LG_W+2:0] LG_MIN = -((LG_W + 3)'(4) <<< LG_FRAC);
  localparam logic signed [LG_W+2:0] LG_MAX = ((LG_W + 3)'(8) <<< LG_FRAC) - (LG_W + 3)'(1);
  localparam logic [PWR_W-1:0] PWR_MAX = '1;
  localparam logic signed [SCALED_W-1:0] ERR_MIN = -(SCALED_W'(1) <<< (ERR_W - 1));
  localparam logic [PWR_ACC_W-1:0] PWR_ACC_MAX = {1'b1, {(PWR_ACC_W - 1) {1'b0}}};
  localparam logic signed [DC_W-1:0] DC_MAX = DC_W'((1 <<< (IN_W - 1)) - 1) <<< DC_FRAC;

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

  // Clamp to a 16-bit sample
  function automatic word_t clamp_word(input logic signed [24:0] value);
    if (value > 25'sd32767) return 16'sh7fff;
    if (value < -25'sd32768) return 16'sh8000;
    return $signed(value[SMP_W-1:0]);
  endfunction

  function automatic logic over_word(input logic signed [24:0] value);
    return (value > 25'sd32767) || (value < -25'sd32768);
  endfunction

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
  cfg_front_t cfg_r;
  logic track_r;

  always_ff @(posedge clk_unit) begin
    cfg_r   <= i_cfg;
    track_r <= i_track;
  end

  // Use the tracking AGC step while the sequencer tracks
  logic [3:0] agc_step;

  assign agc_step = track_r ? cfg_r.agc_step_track : cfg_r.agc_step;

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
    d_re_nxt   = clamp_word(d_re_raw);
    d_im_nxt   = clamp_word(d_im_raw);
    sat_dc_nxt = over_word(d_re_raw) | over_word(d_im_raw);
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
    u_im_nxt   = clamp_word(u_im_raw);
    sat_uq_nxt = over_word(u_im_raw);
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
      .i_a(u_re_r),
      .i_b(mant_r),
      .o_p(agc_re)
  );

  hd_front_mul #(
      .A_W(SMP_W),
      .B_W(MANT_W)
  ) u_mul_agc_im (
      .i_clk(clk_unit),
      .i_rst_n(i_rst_n),
      .i_a(u_im_r),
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
    y_re_nxt  = clamp_word(y_re_raw);
    y_im_nxt  = clamp_word(y_im_raw);
    sat_y_nxt = over_word(y_re_raw) | over_word(y_im_raw);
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
    pwr_nxt = {pwr_sum, {PWR_FRAC{1'b0}}} >> cfg_r.agc_win;
  end

  always_ff @(posedge clk_unit) begin
    pwr_r <= pwr_nxt;
  end

  // Update the leaky mean
  logic [PWR_ACC_W-1:0] pacc_nxt, pacc_r;
  logic [PWR_ACC_W-1:0] pacc_sum;

  always_comb begin
    pacc_sum = pacc_r - (pacc_r >> cfg_r.agc_win) + pwr_r;
    pacc_nxt = fill_r[ST_PWR_UPD] ? pacc_sum : pacc_r;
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
    diff_r   <= $signed({1'b0, cfg_r.agc_target}) - $signed({1'b0, pmean_r});
    octave_r <= octave_of(cfg_r.agc_target);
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
    agc_err_nxt = (LG_W + 3)'(agc_err) <<< (4'd15 - agc_step);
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
    if (fill_r[ST_AGC_UPD]) begin
      if (!cfg_r.agc_en) begin
        lg_nxt = '0;
      end else if (!cfg_r.agc_freeze) begin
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

  // Align flags with the output sample

  logic [LAT:ST_DC+1] sat_dc_pipe_r;
  logic [LAT:ST_IQ+1] sat_uq_pipe_r;

  always_ff @(posedge clk_unit) begin
    sat_dc_pipe_r <= {sat_dc_pipe_r[LAT-1:ST_DC+1], sat_dc_r};
    sat_uq_pipe_r <= {sat_uq_pipe_r[LAT-1:ST_IQ+1], sat_uq_r};
  end

  always_comb begin
    o_valid    = fill_r[LAT] & i_en;
    o_data.re  = y_re_r;
    o_data.im  = y_im_r;
    o_agc_gain = $unsigned(gain_code);
    o_iq_gain  = acc_g_r[IQ_ACC_W-1-:SMP_W];
    o_iq_phase = acc_p_r[IQ_ACC_W-1-:SMP_W];
    o_power    = pmean_r;
    o_in_gap   = o_valid & gap_r[LAT];
    o_sat_dc   = o_valid & sat_dc_pipe_r[LAT];
    o_sat_iq   = o_valid & (sat_uq_pipe_r[LAT] | sat_acc_r);
    o_sat_agc  = o_valid & (sat_y_r | sat_lg_r | sat_pwr_r);
  end

  // Keep the output valid once filled
  a_valid_continuous :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) o_valid |=> o_valid);

  // Raise flags only with valid samples
  a_flags_valid :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n)
      (o_sat_dc | o_sat_iq | o_sat_agc | o_in_gap) |-> o_valid);

  // Keep the DC estimate in the input range
  a_dc_range :
  assert property (@(posedge clk_unit) disable iff (!i_rst_n) dc_re_r <= DC_MAX && dc_im_r <= DC_MAX);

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

  // Hold every register while the enable is low
  // verilog_format: off
  let unit_state = {
      cfg_r, track_r, fill_r, gap_r, x_re_r, x_im_r, xs_re_r, xs_im_r, dc_re_r, dc_im_r, x2_re_r,
      x2_im_r, dcr_re_r, dcr_im_r, d_re_r, d_im_r, sat_dc_r, coef_g_r, coef_p_r, prod_g, prod_p,
      d4_re_r, d4_im_r, d5_re_r, d5_im_r, d6_re_r, d6_im_r, corr_r, u_re_r, u_im_r, sat_uq_r, sq_re,
      sq_im, prod_cross, err_g_r, err_p_r, acc_g_r, acc_p_r, sat_acc_r, mant_r, shift_r, shift8_r,
      shift9_r, agc_re, agc_im, half_re_r, half_im_r, y_re_r, y_im_r, sat_y_r, pwr_re, pwr_im,
      pwr_r, pacc_r, pmean_r, sat_pwr_r, diff_r, octave_r, agc_err_r, sat_err_r, lg_r, sat_lg_r,
      sat_dc_pipe_r, sat_uq_pipe_r
  };
  // verilog_format: on

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_en |=> $stable(unit_state));

  // Reach the estimators with a reset whatever the enable
  a_reset_reaches :
  assert property (@(posedge i_clk)
      !i_rst_n |=> (fill_r == '0) && (dc_re_r == '0) && (dc_im_r == '0) && (acc_g_r == '0) &&
                   (acc_p_r == '0) && (pacc_r == '0) && (pmean_r == '0) && (lg_r == '0));

endmodule
