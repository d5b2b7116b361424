// Shadowed configuration registers

module hd_regs_config
  import hd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_decide,
    input  logic [APB_ADDR_W-1:0] i_addr,
    input  logic                  i_write,
    input  logic [          31:0] i_wdata,
    input  logic [           3:0] i_wstrb,
    input  logic                  i_apply,
    output logic                  o_hit,
    output logic [          31:0] o_rdata,
    output cfg_t                  o_cfg
);

  // Register slots
  localparam int SH_FRONT_CTRL = 0;
  localparam int SH_AGC_TARGET = 1;
  localparam int SH_IQ_GAIN_OVR = 2;
  localparam int SH_IQ_PHASE_OVR = 3;
  localparam int SH_FRONT_TRACK = 4;
  localparam int SH_TIM_CTRL = 5;
  localparam int SH_TIM_INC = 6;
  localparam int SH_TIM_NARROW_STEPS = 7;
  localparam int SH_TIM_NARROW_PERIOD = 8;
  localparam int SH_EQ_CTRL = 9;
  localparam int SH_EQ_FREEZE = 10;
  localparam int SH_STEP_WHITEN = 11;
  localparam int SH_STEP_CMA = 12;
  localparam int SH_STEP_SAG = 13;
  localparam int SH_STEP_DD = 14;
  localparam int SH_STEP_TRACK = 15;
  localparam int SH_CAR_CTRL = 16;
  localparam int SH_CAR_GAIN = 17;
  localparam int SH_CAR_FD = 18;
  localparam int SH_CAR_FREQ_INIT = 19;
  localparam int SH_CAR_TRACK = 20;
  localparam int SH_CAR_KF_LOW = 21;
  localparam int SH_CAR_FE = 22;
  localparam int SH_CAR_FE_STAGES = 23;
  localparam int SH_ORDER = 24;
  localparam int SH_LLR_SCALE = 25;
  localparam int SH_ACQ_CTRL = 31;
  localparam int SH_ACQ_T_SETTLE = 32;
  localparam int SH_ACQ_T_WHITEN = 33;
  localparam int SH_ACQ_T_CMA = 34;
  localparam int SH_ACQ_T_SAG = 35;
  localparam int SH_ACQ_T_DD = 36;
  localparam int SH_ACQ_T_HOLDOFF = 37;
  localparam int SH_ACQ_MSE_LOCK = 38;
  localparam int SH_ACQ_MSE_LOSS = 39;
  localparam int SH_ACQ_DISP_OPEN = 40;
  localparam int SH_ACQ_KURT_FRAC = 41;
  localparam int SH_ACQ_LINE_FRAC = 42;
  localparam int SH_ACQ_DET_FRAC = 43;
  localparam int SH_ACQ_CENTER0 = 44;
  localparam int SH_ACQ_CENTER1 = 45;
  localparam int SH_ACQ_MSE_DD = 46;
  localparam int SH_ACQ_SCHED = 47;
  localparam int SH_ACQ_STEP_GEAR = 48;
  localparam int SH_ACQ_DISP_GEAR = 50;
  localparam int SH_MON_CTRL = 53;
  localparam int SH_PWR_CTRL = 54;
  localparam int SH_TRIM_THRESH = 55;
  localparam int SH_RELEASE_MSE = 56;
  localparam int SH_PROBE_INTERVAL = 57;
  localparam int SH_RESTORE_THRESH = 58;
  localparam int SH_TRIM_PACE = 59;
  localparam int NSHADOW = 60;

  // Field positions
  localparam int FRONT_CTRL_DC_EN_LSB = 0;
  localparam int FRONT_CTRL_DC_SHIFT_LSB = 4;
  localparam int FRONT_CTRL_IQ_EN_LSB = 8;
  localparam int FRONT_CTRL_IQ_OVR_LSB = 9;
  localparam int FRONT_CTRL_IQ_STEP_LSB = 12;
  localparam int FRONT_CTRL_AGC_EN_LSB = 16;
  localparam int FRONT_CTRL_AGC_FREEZE_LSB = 17;
  localparam int FRONT_CTRL_AGC_WIN_LSB = 20;
  localparam int FRONT_CTRL_AGC_STEP_LSB = 24;
  localparam int FRONT_TRACK_AGC_STEP_LSB = 0;
  localparam int FRONT_TRACK_AGC_WIN_LSB = 4;
  localparam int FRONT_TRACK_IQ_STEP_LSB = 8;
  localparam int FRONT_TRACK_DC_SHIFT_LSB = 12;

  localparam int TIM_CTRL_LOOP_EN_LSB = 0;
  localparam int TIM_CTRL_FREEZE_LSB = 1;
  localparam int TIM_CTRL_KP_MANT_LSB = 8;
  localparam int TIM_CTRL_KP_SHIFT_LSB = 12;
  localparam int TIM_CTRL_KI_MANT_LSB = 20;
  localparam int TIM_CTRL_KI_SHIFT_LSB = 24;

  localparam int EQ_CTRL_MODE_LSB = 0;
  localparam int EQ_CTRL_INIT_MODE_LSB = 4;
  localparam int EQ_CTRL_CENTER_LSB = 8;
  localparam int EQ_CTRL_DECIM_M1_LSB = 16;
  localparam int EQ_CTRL_LEAK_SHIFT_LSB = 24;
  localparam int EQ_CTRL_CMA_Y_LSB = 28;

  localparam int STEP_MANT_LSB = 0;
  localparam int STEP_SHIFT_LSB = 4;

  localparam int CAR_CTRL_LOOP_EN_LSB = 0;
  localparam int CAR_CTRL_FREEZE_LSB = 1;
  localparam int CAR_CTRL_FD_EN_LSB = 2;
  localparam int CAR_CTRL_DD_WEIGHT_LSB = 3;
  localparam int CAR_GAIN_KP_MANT_LSB = 0;
  localparam int CAR_GAIN_KP_SHIFT_LSB = 4;
  localparam int CAR_GAIN_KI_MANT_LSB = 16;
  localparam int CAR_GAIN_KI_SHIFT_LSB = 20;
  localparam int CAR_FD_FD_SPAN_LSB = 0;
  localparam int CAR_FD_FD_RING_TOL_LSB = 8;
  localparam int CAR_FD_KF_MANT_LSB = 16;
  localparam int CAR_FD_KF_SHIFT_LSB = 20;
  localparam int CAR_TRACK_KP_MANT_LSB = 0;
  localparam int CAR_TRACK_KP_SHIFT_LSB = 4;
  localparam int CAR_TRACK_KI_MANT_LSB = 16;
  localparam int CAR_TRACK_KI_SHIFT_LSB = 20;
  localparam int CAR_KF_LOW_KF_MANT_LSB = 0;
  localparam int CAR_KF_LOW_KF_SHIFT_LSB = 4;
  localparam int CAR_FE_EN_LSB = 0;
  localparam int CAR_FE_LAST_LSB = 2;
  localparam int CAR_FE_START_LSB = 16;
  localparam int CAR_FE_STAGES_B0_LSB = 0;
  localparam int CAR_FE_STAGES_N0_LSB = 4;
  localparam int CAR_FE_STAGES_STRIDE = 8;

  localparam int ACQ_CTRL_SEQ_EN_LSB = 0;
  localparam int ACQ_CTRL_AUTO_RETRY_LSB = 1;
  localparam int ACQ_CTRL_MAX_RESTARTS_LSB = 4;
  localparam int ACQ_CTRL_METRIC_WIN_LSB = 8;
  localparam int ACQ_CTRL_LOCK_WINDOWS_LSB = 12;
  localparam int ACQ_CTRL_LOSS_WINDOWS_LSB = 16;
  localparam int ACQ_CENTER_ENTRY_STRIDE = 8;
  localparam int ACQ_SCHED_GEAR_EN_LSB = 0;
  localparam int ACQ_SCHED_CAR_SCHED_LSB = 1;
  localparam int ACQ_STEP_GEAR_MANT0_LSB = 0;
  localparam int ACQ_STEP_GEAR_SHIFT0_LSB = 4;
  localparam int ACQ_STEP_GEAR_STRIDE = 16;

  localparam int MON_CTRL_MER_WIN_LSB = 0;
  localparam int MON_CTRL_CAP_POL_LSB = 4;
  localparam int MON_CTRL_CAP_POINT_LSB = 8;

  localparam int PWR_CTRL_TRIM_EN_LSB = 0;
  localparam int PWR_CTRL_AGC_FREEZE_LOCKED_LSB = 1;
  localparam int PWR_CTRL_RETRIM_WINDOWS_LSB = 8;
  localparam int TRIM_PACE_HOLD_LSB = 0;
  localparam int TRIM_PACE_STEP_LSB = 8;
  localparam int TRIM_PACE_RISE_LSB = 16;

  localparam int STEP_MANT_W = 4;
  localparam int STEP_SHIFT_W = 5;
  localparam int CENTER_PER_REG = 4;
  localparam int GEARS_PER_REG = 2;
  localparam int LLR_ORDERS = 6;

  // Build-dependent words
  localparam logic [31:0] TAP_INDEX_MASK = 32'((1 << TAP_IDX_W) - 1);
  localparam logic [31:0] CENTER_MASK = {4{8'(TAP_INDEX_MASK)}};
  localparam logic [31:0] EQ_CTRL_MASK = 32'h1F3F_0037 | (TAP_INDEX_MASK << EQ_CTRL_CENTER_LSB);
  localparam logic [31:0] EQ_FREEZE_MASK = 32'((1 << NPATH) - 1);
  localparam logic [31:0] MON_CTRL_MASK = (NPOL > 1) ? 32'h0000_031F : 32'h0000_030F;

  // Restart centers alternate around the middle in steps of NTAPS/16
  function automatic logic [31:0] center_word(input int first);
    logic [31:0] word;
    int step;
    word = '0;
    for (int k = 0; k < CENTER_PER_REG; k++) begin
      step = (first + k + 1) / 2;
      word[k*ACQ_CENTER_ENTRY_STRIDE+:8] =
          8'(NTAPS / 2 + (((first + k) % 2 == 1) ? -step : step) * NTAPS / 16);
    end
    return word;
  endfunction

  // Register table: offset, field bits and reset word
  typedef reg_entry_t [NSHADOW-1:0] table_t;

  function automatic table_t register_table();
    table_t t;
    t = '0;
    t[SH_FRONT_CTRL] = '{REG_FRONT_CTRL, 32'h0FF3_F3F1, 32'h0A61_A1C1};
    t[SH_AGC_TARGET] = '{REG_AGC_TARGET, 32'h03FF_FFFF, 32'h0040_0000};
    t[SH_IQ_GAIN_OVR] = '{REG_IQ_GAIN_OVR, 32'h0000_FFFF, 32'h0000_0000};
    t[SH_IQ_PHASE_OVR] = '{REG_IQ_PHASE_OVR, 32'h0000_FFFF, 32'h0000_0000};
    t[SH_FRONT_TRACK] = '{REG_FRONT_TRACK, 32'h0000_FFFF, 32'h0000_FEAC};
    t[SH_TIM_CTRL] = '{REG_TIM_CTRL, 32'h1FF1_FF03, 32'h0A10_2101};
    t[SH_TIM_INC] = '{REG_TIM_INC, 32'hFFFF_FFFF, 32'h7555_5555};
    t[SH_TIM_NARROW_STEPS] = '{REG_TIM_NARROW_STEPS, 32'h0000_000F, 32'h0000_0003};
    t[SH_TIM_NARROW_PERIOD] = '{REG_TIM_NARROW_PERIOD, 32'h0000_FFFF, 32'd3000};
    t[SH_EQ_CTRL] = '{REG_EQ_CTRL, EQ_CTRL_MASK, 32'(NTAPS / 2) << EQ_CTRL_CENTER_LSB};
    t[SH_EQ_FREEZE] = '{REG_EQ_FREEZE, EQ_FREEZE_MASK, 32'h0000_0000};
    t[SH_STEP_WHITEN] = '{REG_STEP_WHITEN, 32'h0000_01FF, 32'h0000_00C1};
    t[SH_STEP_CMA] = '{REG_STEP_CMA, 32'h0000_01FF, 32'h0000_00E1};
    t[SH_STEP_SAG] = '{REG_STEP_SAG, 32'h0000_01FF, 32'h0000_00E1};
    t[SH_STEP_DD] = '{REG_STEP_DD, 32'h0000_01FF, 32'h0000_0101};
    t[SH_STEP_TRACK] = '{REG_STEP_TRACK, 32'h0000_01FF, 32'h0000_0121};
    t[SH_CAR_CTRL] = '{REG_CAR_CTRL, 32'h0000_000F, 32'h0000_0001};
    t[SH_CAR_GAIN] = '{REG_CAR_GAIN, 32'h01FF_01FF, 32'h0071_0001};
    t[SH_CAR_FD] = '{REG_CAR_FD, 32'h01FF_FFFF, 32'h00A1_0840};
    t[SH_CAR_FREQ_INIT] = '{REG_CAR_FREQ_INIT, 32'h00FF_FFFF, 32'h0000_0000};
    t[SH_CAR_TRACK] = '{REG_CAR_TRACK, 32'h01FF_01FF, 32'h00BD_0024};
    t[SH_CAR_KF_LOW] = '{REG_CAR_KF_LOW, 32'h0000_01FF, 32'h0000_0081};
    t[SH_CAR_FE] = '{REG_CAR_FE, 32'hFFFF_000D, 32'h0400_000C};
    t[SH_CAR_FE_STAGES] = '{REG_CAR_FE_STAGES, 32'h7F7F_7F7F, 32'h3947_6573};
    t[SH_ORDER] = '{REG_ORDER, 32'h0000_0007, 32'h0000_0000};
    for (int k = 0; k < LLR_ORDERS; k++) begin
      t[SH_LLR_SCALE+k] = '{REG_LLR_SCALE + 12'(4 * k), 32'h0000_FFFF, 32'h0000_1000};
    end
    t[SH_ACQ_CTRL] = '{REG_ACQ_CTRL, 32'h000F_FFF3, 32'h0003_3A82};
    t[SH_ACQ_T_SETTLE] = '{REG_ACQ_T_SETTLE, 32'h00FF_FFFF, 32'd4096};
    t[SH_ACQ_T_WHITEN] = '{REG_ACQ_T_WHITEN, 32'h00FF_FFFF, 32'd16384};
    t[SH_ACQ_T_CMA] = '{REG_ACQ_T_CMA, 32'h00FF_FFFF, 32'd65536};
    t[SH_ACQ_T_SAG] = '{REG_ACQ_T_SAG, 32'h00FF_FFFF, 32'd65536};
    t[SH_ACQ_T_DD] = '{REG_ACQ_T_DD, 32'h00FF_FFFF, 32'd32768};
    t[SH_ACQ_T_HOLDOFF] = '{REG_ACQ_T_HOLDOFF, 32'h00FF_FFFF, 32'd1024};
    t[SH_ACQ_MSE_LOCK] = '{REG_ACQ_MSE_LOCK, 32'h00FF_FFFF, 32'd41943};
    t[SH_ACQ_MSE_LOSS] = '{REG_ACQ_MSE_LOSS, 32'h00FF_FFFF, 32'd62915};
    t[SH_ACQ_DISP_OPEN] = '{REG_ACQ_DISP_OPEN, 32'h00FF_FFFF, 32'h0010_0000};
    t[SH_ACQ_KURT_FRAC] = '{REG_ACQ_KURT_FRAC, 32'h0000_FFFF, 32'h0000_4000};
    t[SH_ACQ_LINE_FRAC] = '{REG_ACQ_LINE_FRAC, 32'h0000_FFFF, 32'h0000_2000};
    t[SH_ACQ_DET_FRAC] = '{REG_ACQ_DET_FRAC, 32'h0000_FFFF, 32'h0000_8000};
    t[SH_ACQ_CENTER0] = '{REG_ACQ_CENTER0, CENTER_MASK, center_word(0)};
    t[SH_ACQ_CENTER1] = '{REG_ACQ_CENTER1, CENTER_MASK, center_word(CENTER_PER_REG)};
    t[SH_ACQ_MSE_DD] = '{REG_ACQ_MSE_DD, 32'h00FF_FFFF, 32'd83886};
    t[SH_ACQ_SCHED] = '{REG_ACQ_SCHED, 32'h0000_0003, 32'h0000_0000};
    t[SH_ACQ_STEP_GEAR] = '{REG_ACQ_STEP_GEAR0, 32'h01FF_01FF, 32'h00F1_00E1};
    t[SH_ACQ_STEP_GEAR+1] = '{REG_ACQ_STEP_GEAR1, 32'h01FF_01FF, 32'h0111_0101};
    t[SH_ACQ_DISP_GEAR] = '{REG_ACQ_DISP_GEAR0, 32'h00FF_FFFF, 32'h0004_0000};
    t[SH_ACQ_DISP_GEAR+1] = '{REG_ACQ_DISP_GEAR1, 32'h00FF_FFFF, 32'h0002_0000};
    t[SH_ACQ_DISP_GEAR+2] = '{REG_ACQ_DISP_GEAR2, 32'h00FF_FFFF, 32'h0001_0000};
    t[SH_MON_CTRL] = '{REG_MON_CTRL, MON_CTRL_MASK, 32'h0000_000A};
    t[SH_PWR_CTRL] = '{REG_PWR_CTRL, 32'h0000_0F03, 32'h0000_0400};
    t[SH_TRIM_THRESH] = '{REG_TRIM_THRESH, 32'h00FF_FFFF, 32'd32};
    t[SH_RELEASE_MSE] = '{REG_RELEASE_MSE, 32'h00FF_FFFF, 32'd32768};
    t[SH_PROBE_INTERVAL] = '{REG_PROBE_INTERVAL, 32'h00FF_FFFF, 32'd65536};
    t[SH_RESTORE_THRESH] = '{REG_RESTORE_THRESH, 32'h00FF_FFFF, 32'd256};
    t[SH_TRIM_PACE] = '{REG_TRIM_PACE, 32'h0007_0F0F, 32'h0000_0002};
    return t;
  endfunction

  localparam table_t TABLE = register_table();

  // Shadow and committed words
  logic [NSHADOW-1:0][31:0] words;

  hd_regs_shadow #(
      .NREG (NSHADOW),
      .TABLE(TABLE)
  ) u_shadow (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_decide(i_decide),
      .i_addr  (i_addr),
      .i_write (i_write),
      .i_wdata (i_wdata),
      .i_wstrb (i_wstrb),
      .i_apply (i_apply),
      .o_hit   (o_hit),
      .o_rdata (o_rdata),
      .o_words (words)
  );

  // Committed fields by name
  cfg_t cfg;

  always_comb begin
    cfg = '0;

    cfg.front.dc_en = words[SH_FRONT_CTRL][FRONT_CTRL_DC_EN_LSB];
    cfg.front.dc_shift = words[SH_FRONT_CTRL][FRONT_CTRL_DC_SHIFT_LSB+:4];
    cfg.front.iq_en = words[SH_FRONT_CTRL][FRONT_CTRL_IQ_EN_LSB];
    cfg.front.iq_ovr = words[SH_FRONT_CTRL][FRONT_CTRL_IQ_OVR_LSB];
    cfg.front.iq_step = words[SH_FRONT_CTRL][FRONT_CTRL_IQ_STEP_LSB+:4];
    cfg.front.agc_en = words[SH_FRONT_CTRL][FRONT_CTRL_AGC_EN_LSB];
    cfg.front.agc_freeze = words[SH_FRONT_CTRL][FRONT_CTRL_AGC_FREEZE_LSB];
    cfg.front.agc_win = words[SH_FRONT_CTRL][FRONT_CTRL_AGC_WIN_LSB+:4];
    cfg.front.agc_step = words[SH_FRONT_CTRL][FRONT_CTRL_AGC_STEP_LSB+:4];
    cfg.front.agc_target = words[SH_AGC_TARGET][25:0];
    cfg.front.iq_gain_ovr = words[SH_IQ_GAIN_OVR][15:0];
    cfg.front.iq_phase_ovr = words[SH_IQ_PHASE_OVR][15:0];
    cfg.front.agc_step_track = words[SH_FRONT_TRACK][FRONT_TRACK_AGC_STEP_LSB+:4];
    cfg.front.agc_win_track = words[SH_FRONT_TRACK][FRONT_TRACK_AGC_WIN_LSB+:4];
    cfg.front.iq_step_track = words[SH_FRONT_TRACK][FRONT_TRACK_IQ_STEP_LSB+:4];
    cfg.front.dc_shift_track = words[SH_FRONT_TRACK][FRONT_TRACK_DC_SHIFT_LSB+:4];

    // The hold while locked sits in PWR_CTRL but acts only in the front end
    cfg.front.agc_freeze_locked = words[SH_PWR_CTRL][PWR_CTRL_AGC_FREEZE_LOCKED_LSB];

    cfg.timing.loop_en = words[SH_TIM_CTRL][TIM_CTRL_LOOP_EN_LSB];
    cfg.timing.freeze = words[SH_TIM_CTRL][TIM_CTRL_FREEZE_LSB];
    cfg.timing.kp.mant = words[SH_TIM_CTRL][TIM_CTRL_KP_MANT_LSB+:STEP_MANT_W];
    cfg.timing.kp.shift = words[SH_TIM_CTRL][TIM_CTRL_KP_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.timing.ki.mant = words[SH_TIM_CTRL][TIM_CTRL_KI_MANT_LSB+:STEP_MANT_W];
    cfg.timing.ki.shift = words[SH_TIM_CTRL][TIM_CTRL_KI_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.timing.inc = words[SH_TIM_INC];
    cfg.timing.narrow_steps = words[SH_TIM_NARROW_STEPS][3:0];
    cfg.timing.narrow_period = words[SH_TIM_NARROW_PERIOD][15:0];

    cfg.adapt.mode = eq_mode_e'(words[SH_EQ_CTRL][EQ_CTRL_MODE_LSB+:3]);
    cfg.adapt.init_mode = init_mode_e'(words[SH_EQ_CTRL][EQ_CTRL_INIT_MODE_LSB+:2]);
    cfg.adapt.center = words[SH_EQ_CTRL][EQ_CTRL_CENTER_LSB+:TAP_IDX_W];
    cfg.adapt.decim_m1 = words[SH_EQ_CTRL][EQ_CTRL_DECIM_M1_LSB+:6];
    cfg.adapt.leak_shift = words[SH_EQ_CTRL][EQ_CTRL_LEAK_SHIFT_LSB+:4];
    cfg.adapt.cma_y = words[SH_EQ_CTRL][EQ_CTRL_CMA_Y_LSB];
    cfg.adapt.freeze = words[SH_EQ_FREEZE][3:0];
    cfg.adapt.step_whiten.mant = words[SH_STEP_WHITEN][STEP_MANT_LSB+:STEP_MANT_W];
    cfg.adapt.step_whiten.shift = words[SH_STEP_WHITEN][STEP_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.adapt.step_cma.mant = words[SH_STEP_CMA][STEP_MANT_LSB+:STEP_MANT_W];
    cfg.adapt.step_cma.shift = words[SH_STEP_CMA][STEP_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.adapt.step_sag.mant = words[SH_STEP_SAG][STEP_MANT_LSB+:STEP_MANT_W];
    cfg.adapt.step_sag.shift = words[SH_STEP_SAG][STEP_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.adapt.step_dd.mant = words[SH_STEP_DD][STEP_MANT_LSB+:STEP_MANT_W];
    cfg.adapt.step_dd.shift = words[SH_STEP_DD][STEP_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.adapt.step_track.mant = words[SH_STEP_TRACK][STEP_MANT_LSB+:STEP_MANT_W];
    cfg.adapt.step_track.shift = words[SH_STEP_TRACK][STEP_SHIFT_LSB+:STEP_SHIFT_W];

    cfg.carrier.loop_en = words[SH_CAR_CTRL][CAR_CTRL_LOOP_EN_LSB];
    cfg.carrier.freeze = words[SH_CAR_CTRL][CAR_CTRL_FREEZE_LSB];
    cfg.carrier.fd_en = words[SH_CAR_CTRL][CAR_CTRL_FD_EN_LSB];
    cfg.carrier.dd_weight = words[SH_CAR_CTRL][CAR_CTRL_DD_WEIGHT_LSB];
    cfg.carrier.kp.mant = words[SH_CAR_GAIN][CAR_GAIN_KP_MANT_LSB+:STEP_MANT_W];
    cfg.carrier.kp.shift = words[SH_CAR_GAIN][CAR_GAIN_KP_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.carrier.ki.mant = words[SH_CAR_GAIN][CAR_GAIN_KI_MANT_LSB+:STEP_MANT_W];
    cfg.carrier.ki.shift = words[SH_CAR_GAIN][CAR_GAIN_KI_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.carrier.fd_span = words[SH_CAR_FD][CAR_FD_FD_SPAN_LSB+:8];
    cfg.carrier.fd_ring_tol = words[SH_CAR_FD][CAR_FD_FD_RING_TOL_LSB+:8];
    cfg.carrier.kf.mant = words[SH_CAR_FD][CAR_FD_KF_MANT_LSB+:STEP_MANT_W];
    cfg.carrier.kf.shift = words[SH_CAR_FD][CAR_FD_KF_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.carrier.freq_init = words[SH_CAR_FREQ_INIT][23:0];
    cfg.carrier.kp_track.mant = words[SH_CAR_TRACK][CAR_TRACK_KP_MANT_LSB+:STEP_MANT_W];
    cfg.carrier.kp_track.shift = words[SH_CAR_TRACK][CAR_TRACK_KP_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.carrier.ki_track.mant = words[SH_CAR_TRACK][CAR_TRACK_KI_MANT_LSB+:STEP_MANT_W];
    cfg.carrier.ki_track.shift = words[SH_CAR_TRACK][CAR_TRACK_KI_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.carrier.kf_low.mant = words[SH_CAR_KF_LOW][CAR_KF_LOW_KF_MANT_LSB+:STEP_MANT_W];
    cfg.carrier.kf_low.shift = words[SH_CAR_KF_LOW][CAR_KF_LOW_KF_SHIFT_LSB+:STEP_SHIFT_W];
    cfg.carrier.fe_en = words[SH_CAR_FE][CAR_FE_EN_LSB];
    cfg.carrier.fe_last = words[SH_CAR_FE][CAR_FE_LAST_LSB+:2];
    cfg.carrier.fe_start = words[SH_CAR_FE][CAR_FE_START_LSB+:16];
    for (int s = 0; s < CAR_FE_STAGES; s++) begin
      cfg.carrier.fe_stage[s].b =
          words[SH_CAR_FE_STAGES][s*CAR_FE_STAGES_STRIDE+CAR_FE_STAGES_B0_LSB+:CAR_FE_B_W];
      cfg.carrier.fe_stage[s].n =
          words[SH_CAR_FE_STAGES][s*CAR_FE_STAGES_STRIDE+CAR_FE_STAGES_N0_LSB+:CAR_FE_N_W];
    end

    cfg.slicer.order = words[SH_ORDER][ORDER_W-1:0];
    for (int k = 0; k < LLR_ORDERS; k++) begin
      cfg.slicer.llr_scale[k] = words[SH_LLR_SCALE+k][15:0];
    end

    cfg.acq.seq_en = words[SH_ACQ_CTRL][ACQ_CTRL_SEQ_EN_LSB];
    cfg.acq.auto_retry = words[SH_ACQ_CTRL][ACQ_CTRL_AUTO_RETRY_LSB];
    cfg.acq.max_restarts = words[SH_ACQ_CTRL][ACQ_CTRL_MAX_RESTARTS_LSB+:4];
    cfg.acq.metric_win = words[SH_ACQ_CTRL][ACQ_CTRL_METRIC_WIN_LSB+:4];
    cfg.acq.lock_windows = words[SH_ACQ_CTRL][ACQ_CTRL_LOCK_WINDOWS_LSB+:4];
    cfg.acq.loss_windows = words[SH_ACQ_CTRL][ACQ_CTRL_LOSS_WINDOWS_LSB+:4];
    cfg.acq.t_settle = words[SH_ACQ_T_SETTLE][23:0];
    cfg.acq.t_whiten = words[SH_ACQ_T_WHITEN][23:0];
    cfg.acq.t_cma = words[SH_ACQ_T_CMA][23:0];
    cfg.acq.t_sag = words[SH_ACQ_T_SAG][23:0];
    cfg.acq.t_dd = words[SH_ACQ_T_DD][23:0];
    cfg.acq.t_holdoff = words[SH_ACQ_T_HOLDOFF][23:0];
    cfg.acq.mse_lock = words[SH_ACQ_MSE_LOCK][23:0];
    cfg.acq.mse_loss = words[SH_ACQ_MSE_LOSS][23:0];
    cfg.acq.mse_dd = words[SH_ACQ_MSE_DD][23:0];
    cfg.acq.disp_open = words[SH_ACQ_DISP_OPEN][23:0];
    cfg.acq.kurt_frac = words[SH_ACQ_KURT_FRAC][15:0];
    cfg.acq.line_frac = words[SH_ACQ_LINE_FRAC][15:0];
    cfg.acq.det_frac = words[SH_ACQ_DET_FRAC][15:0];
    for (int k = 0; k < CENTER_PER_REG; k++) begin
      cfg.acq.center_list[k] = words[SH_ACQ_CENTER0][k*ACQ_CENTER_ENTRY_STRIDE+:TAP_IDX_W];
      cfg.acq.center_list[CENTER_PER_REG+k] =
          words[SH_ACQ_CENTER1][k*ACQ_CENTER_ENTRY_STRIDE+:TAP_IDX_W];
    end
    cfg.acq.gear_en   = words[SH_ACQ_SCHED][ACQ_SCHED_GEAR_EN_LSB];
    cfg.acq.car_sched = words[SH_ACQ_SCHED][ACQ_SCHED_CAR_SCHED_LSB];
    for (int g = 0; g < ACQ_GEARS; g++) begin
      cfg.acq.step_gear[g].mant = words[SH_ACQ_STEP_GEAR+g/GEARS_PER_REG]
          [(g%GEARS_PER_REG)*ACQ_STEP_GEAR_STRIDE+ACQ_STEP_GEAR_MANT0_LSB+:STEP_MANT_W];
      cfg.acq.step_gear[g].shift = words[SH_ACQ_STEP_GEAR+g/GEARS_PER_REG]
          [(g%GEARS_PER_REG)*ACQ_STEP_GEAR_STRIDE+ACQ_STEP_GEAR_SHIFT0_LSB+:STEP_SHIFT_W];
    end
    for (int g = 0; g < ACQ_GEARS - 1; g++) begin
      cfg.acq.disp_gear[g] = words[SH_ACQ_DISP_GEAR+g][23:0];
    end

    cfg.mon.mer_win = words[SH_MON_CTRL][MON_CTRL_MER_WIN_LSB+:4];
    cfg.mon.cap_pol = words[SH_MON_CTRL][MON_CTRL_CAP_POL_LSB];
    cfg.mon.cap_point = words[SH_MON_CTRL][MON_CTRL_CAP_POINT_LSB+:2];

    cfg.pwr.trim_en = words[SH_PWR_CTRL][PWR_CTRL_TRIM_EN_LSB];
    cfg.pwr.retrim_windows = words[SH_PWR_CTRL][PWR_CTRL_RETRIM_WINDOWS_LSB+:4];
    cfg.pwr.trim_thresh = words[SH_TRIM_THRESH][23:0];
    cfg.pwr.release_mse = words[SH_RELEASE_MSE][23:0];
    cfg.pwr.probe_interval = words[SH_PROBE_INTERVAL][23:0];
    cfg.pwr.restore_thresh = words[SH_RESTORE_THRESH][23:0];
    cfg.pwr.trim_hold = words[SH_TRIM_PACE][TRIM_PACE_HOLD_LSB+:4];
    cfg.pwr.trim_step = words[SH_TRIM_PACE][TRIM_PACE_STEP_LSB+:4];
    cfg.pwr.trim_rise = words[SH_TRIM_PACE][TRIM_PACE_RISE_LSB+:3];
  end

  assign o_cfg = cfg;

  // Bits outside the fields
  logic unused;
  assign unused = ^words;

endmodule
