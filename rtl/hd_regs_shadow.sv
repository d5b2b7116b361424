// Shadow and committed configuration

module hd_regs_shadow
  import hd_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [APB_ADDR_W-1:0] i_addr,
    input  logic                  i_write,
    input  logic [          31:0] i_wdata,
    input  logic [          31:0] i_wmask,
    input  logic                  i_apply,
    output logic                  o_hit,
    output logic [          31:0] o_rdata,
    output cfg_t                  o_cfg
);

  // Shadow registers
  localparam int SH_FRONT_CTRL = 0;
  localparam int SH_AGC_TARGET = 1;
  localparam int SH_IQ_GAIN_OVR = 2;
  localparam int SH_IQ_PHASE_OVR = 3;
  localparam int SH_TIM_CTRL = 4;
  localparam int SH_TIM_INC = 5;
  localparam int SH_EQ_CTRL = 6;
  localparam int SH_EQ_FREEZE = 7;
  localparam int SH_STEP_WHITEN = 8;
  localparam int SH_STEP_CMA = 9;
  localparam int SH_STEP_SAG = 10;
  localparam int SH_STEP_DD = 11;
  localparam int SH_STEP_TRACK = 12;
  localparam int SH_CAR_CTRL = 13;
  localparam int SH_CAR_GAIN = 14;
  localparam int SH_CAR_FD = 15;
  localparam int SH_CAR_FREQ_INIT = 16;
  localparam int SH_ORDER = 17;
  localparam int SH_LLR_SCALE = 18;
  localparam int SH_ACQ_CTRL = 24;
  localparam int SH_ACQ_T_SETTLE = 25;
  localparam int SH_ACQ_T_WHITEN = 26;
  localparam int SH_ACQ_T_CMA = 27;
  localparam int SH_ACQ_T_SAG = 28;
  localparam int SH_ACQ_T_DD = 29;
  localparam int SH_ACQ_T_HOLDOFF = 30;
  localparam int SH_ACQ_MSE_LOCK = 31;
  localparam int SH_ACQ_MSE_LOSS = 32;
  localparam int SH_ACQ_DISP_OPEN = 33;
  localparam int SH_ACQ_KURT_FRAC = 34;
  localparam int SH_ACQ_LINE_FRAC = 35;
  localparam int SH_ACQ_DET_FRAC = 36;
  localparam int SH_ACQ_CENTER0 = 37;
  localparam int SH_ACQ_CENTER1 = 38;
  localparam int SH_MON_CTRL = 39;
  localparam int SH_PWR_CTRL = 40;
  localparam int SH_TRIM_THRESH = 41;
  localparam int SH_RELEASE_MSE = 42;
  localparam int SH_PROBE_INTERVAL = 43;
  localparam int SH_AGC_TRACK = 44;
  localparam int SH_TIM_NARROW_STEPS = 45;
  localparam int SH_TIM_NARROW_PERIOD = 46;
  localparam int SH_ACQ_MSE_DD = 47;
  localparam int SH_ACQ_SCHED = 48;
  localparam int SH_ACQ_STEP_GEAR = 49;
  localparam int SH_ACQ_DISP_GEAR = 51;
  localparam int SH_CAR_TRACK = 54;
  localparam int SH_CAR_KF_LOW = 55;
  localparam int SH_RESTORE_THRESH = 56;
  localparam int SH_TRIM_PACE = 57;
  localparam int NSHADOW = 58;
  localparam int SH_INDEX_W = $clog2(NSHADOW);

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
  localparam int CAR_TRACK_KP_MANT_LSB = 0;
  localparam int CAR_TRACK_KP_SHIFT_LSB = 4;
  localparam int CAR_TRACK_KI_MANT_LSB = 16;
  localparam int CAR_TRACK_KI_SHIFT_LSB = 20;
  localparam int CAR_KF_LOW_KF_MANT_LSB = 0;
  localparam int CAR_KF_LOW_KF_SHIFT_LSB = 4;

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

  // Reset configuration
  function automatic step_t make_step(input logic [3:0] mant, input logic [4:0] shift);
    step_t step;
    step.mant  = mant;
    step.shift = shift;
    return step;
  endfunction

  function automatic cfg_t reset_config();
    cfg_t c;
    c = '0;

    c.front.dc_en = 1'b1;
    c.front.dc_shift = 4'd12;
    c.front.iq_en = 1'b1;
    c.front.iq_step = 4'd10;
    c.front.agc_en = 1'b1;
    c.front.agc_win = 4'd6;
    c.front.agc_step = 4'd10;
    c.front.agc_target = 26'h040_0000;
    c.front.agc_step_track = 4'd12;

    c.timing.inc = 32'h7555_5555;
    c.timing.loop_en = 1'b1;
    c.timing.kp = make_step(1, 2);
    c.timing.ki = make_step(1, 10);
    c.timing.narrow_steps = 4'd3;
    c.timing.narrow_period = 16'd3000;

    c.adapt.mode = EQ_HOLD;
    c.adapt.center = TAP_IDX_W'(NTAPS / 2);
    c.adapt.init_mode = INIT_CENTER;
    c.adapt.step_whiten = make_step(1, 12);
    c.adapt.step_cma = make_step(1, 14);
    c.adapt.step_sag = make_step(1, 14);
    c.adapt.step_dd = make_step(1, 16);
    c.adapt.step_track = make_step(1, 18);

    c.carrier.loop_en = 1'b1;
    c.carrier.kp = make_step(1, 0);
    c.carrier.ki = make_step(1, 7);
    c.carrier.kf = make_step(1, 10);
    c.carrier.fd_span = 8'd64;
    c.carrier.fd_ring_tol = 8'd8;
    c.carrier.kp_track = make_step(4, 2);
    c.carrier.ki_track = make_step(13, 11);
    c.carrier.kf_low = make_step(1, 8);

    // Put a symbol on its level at an LLR of 6 to 8
    c.slicer.order = ORDER_QPSK;
    for (int order = 0; order < 6; order++) begin
      c.slicer.llr_scale[order] = 16'd4096;
    end

    c.acq.auto_retry = 1'b1;
    c.acq.max_restarts = 4'd8;
    c.acq.metric_win = 4'd10;
    c.acq.lock_windows = 4'd3;
    c.acq.loss_windows = 4'd3;
    c.acq.t_settle = 24'd4096;
    c.acq.t_whiten = 24'd16384;
    c.acq.t_cma = 24'd65536;
    c.acq.t_sag = 24'd65536;
    c.acq.t_dd = 24'd32768;
    c.acq.t_holdoff = 24'd1024;
    c.acq.mse_lock = 24'd41943;
    c.acq.mse_loss = 24'd62915;
    c.acq.mse_dd = 24'd83886;
    for (int g = 0; g < ACQ_GEARS; g++) begin
      c.acq.step_gear[g] = make_step(1, 5'(14 + g));
    end
    c.acq.disp_gear[0] = 24'h04_0000;
    c.acq.disp_gear[1] = 24'h02_0000;
    c.acq.disp_gear[2] = 24'h01_0000;
    c.acq.disp_open = 24'h10_0000;
    c.acq.kurt_frac = 16'h4000;
    c.acq.line_frac = 16'h2000;
    c.acq.det_frac = 16'h8000;

    // Centers alternate around the middle in steps of NTAPS/16
    c.acq.center_list[0] = TAP_IDX_W'(NTAPS / 2);
    c.acq.center_list[1] = TAP_IDX_W'(NTAPS / 2 - NTAPS / 16);
    c.acq.center_list[2] = TAP_IDX_W'(NTAPS / 2 + NTAPS / 16);
    c.acq.center_list[3] = TAP_IDX_W'(NTAPS / 2 - 2 * NTAPS / 16);
    c.acq.center_list[4] = TAP_IDX_W'(NTAPS / 2 + 2 * NTAPS / 16);
    c.acq.center_list[5] = TAP_IDX_W'(NTAPS / 2 - 3 * NTAPS / 16);
    c.acq.center_list[6] = TAP_IDX_W'(NTAPS / 2 + 3 * NTAPS / 16);
    c.acq.center_list[7] = TAP_IDX_W'(NTAPS / 2 - 4 * NTAPS / 16);

    c.mon.mer_win = 4'd10;

    c.pwr.trim_thresh = 24'd32;
    c.pwr.release_mse = 24'd32768;
    c.pwr.probe_interval = 24'd65536;
    c.pwr.retrim_windows = 4'd4;
    c.pwr.restore_thresh = 24'd256;
    c.pwr.trim_hold = 4'd2;
    c.pwr.trim_step = 4'd0;
    c.pwr.trim_rise = 3'd0;
    return c;
  endfunction

  localparam cfg_t CFG_RESET = reset_config();

  // Register word of a shadow
  function automatic logic [31:0] pack_word(input cfg_t c, input logic [SH_INDEX_W-1:0] index);
    logic [31:0] w;
    w = '0;
    case (int'(index))
      SH_FRONT_CTRL: begin
        w[FRONT_CTRL_DC_EN_LSB] = c.front.dc_en;
        w[FRONT_CTRL_DC_SHIFT_LSB+:4] = c.front.dc_shift;
        w[FRONT_CTRL_IQ_EN_LSB] = c.front.iq_en;
        w[FRONT_CTRL_IQ_OVR_LSB] = c.front.iq_ovr;
        w[FRONT_CTRL_IQ_STEP_LSB+:4] = c.front.iq_step;
        w[FRONT_CTRL_AGC_EN_LSB] = c.front.agc_en;
        w[FRONT_CTRL_AGC_FREEZE_LSB] = c.front.agc_freeze;
        w[FRONT_CTRL_AGC_WIN_LSB+:4] = c.front.agc_win;
        w[FRONT_CTRL_AGC_STEP_LSB+:4] = c.front.agc_step;
      end
      SH_AGC_TARGET: w[25:0] = c.front.agc_target;
      SH_IQ_GAIN_OVR: w[15:0] = c.front.iq_gain_ovr;
      SH_IQ_PHASE_OVR: w[15:0] = c.front.iq_phase_ovr;
      SH_TIM_CTRL: begin
        w[TIM_CTRL_KP_MANT_LSB+:STEP_MANT_W] = c.timing.kp.mant;
        w[TIM_CTRL_KP_SHIFT_LSB+:STEP_SHIFT_W] = c.timing.kp.shift;
        w[TIM_CTRL_KI_MANT_LSB+:STEP_MANT_W] = c.timing.ki.mant;
        w[TIM_CTRL_KI_SHIFT_LSB+:STEP_SHIFT_W] = c.timing.ki.shift;
        w[TIM_CTRL_LOOP_EN_LSB] = c.timing.loop_en;
        w[TIM_CTRL_FREEZE_LSB] = c.timing.freeze;
      end
      SH_TIM_INC: w = c.timing.inc;
      SH_EQ_CTRL: begin
        w[EQ_CTRL_MODE_LSB+:3] = c.adapt.mode;
        w[EQ_CTRL_INIT_MODE_LSB+:2] = c.adapt.init_mode;
        w[EQ_CTRL_CENTER_LSB+:TAP_IDX_W] = c.adapt.center;
        w[EQ_CTRL_DECIM_M1_LSB+:6] = c.adapt.decim_m1;
        w[EQ_CTRL_LEAK_SHIFT_LSB+:4] = c.adapt.leak_shift;
        w[EQ_CTRL_CMA_Y_LSB] = c.adapt.cma_y;
      end
      SH_EQ_FREEZE: w[3:0] = c.adapt.freeze;
      SH_STEP_WHITEN: begin
        w[STEP_MANT_LSB+:STEP_MANT_W]   = c.adapt.step_whiten.mant;
        w[STEP_SHIFT_LSB+:STEP_SHIFT_W] = c.adapt.step_whiten.shift;
      end
      SH_STEP_CMA: begin
        w[STEP_MANT_LSB+:STEP_MANT_W]   = c.adapt.step_cma.mant;
        w[STEP_SHIFT_LSB+:STEP_SHIFT_W] = c.adapt.step_cma.shift;
      end
      SH_STEP_SAG: begin
        w[STEP_MANT_LSB+:STEP_MANT_W]   = c.adapt.step_sag.mant;
        w[STEP_SHIFT_LSB+:STEP_SHIFT_W] = c.adapt.step_sag.shift;
      end
      SH_STEP_DD: begin
        w[STEP_MANT_LSB+:STEP_MANT_W]   = c.adapt.step_dd.mant;
        w[STEP_SHIFT_LSB+:STEP_SHIFT_W] = c.adapt.step_dd.shift;
      end
      SH_STEP_TRACK: begin
        w[STEP_MANT_LSB+:STEP_MANT_W]   = c.adapt.step_track.mant;
        w[STEP_SHIFT_LSB+:STEP_SHIFT_W] = c.adapt.step_track.shift;
      end
      SH_CAR_CTRL: begin
        w[CAR_CTRL_LOOP_EN_LSB] = c.carrier.loop_en;
        w[CAR_CTRL_FREEZE_LSB]  = c.carrier.freeze;
        w[CAR_CTRL_FD_EN_LSB]   = c.carrier.fd_en;
        w[CAR_CTRL_DD_WEIGHT_LSB] = c.carrier.dd_weight;
      end
      SH_CAR_GAIN: begin
        w[CAR_GAIN_KP_MANT_LSB+:STEP_MANT_W]   = c.carrier.kp.mant;
        w[CAR_GAIN_KP_SHIFT_LSB+:STEP_SHIFT_W] = c.carrier.kp.shift;
        w[CAR_GAIN_KI_MANT_LSB+:STEP_MANT_W]   = c.carrier.ki.mant;
        w[CAR_GAIN_KI_SHIFT_LSB+:STEP_SHIFT_W] = c.carrier.ki.shift;
      end
      SH_CAR_FD: begin
        w[CAR_FD_KF_MANT_LSB+:STEP_MANT_W] = c.carrier.kf.mant;
        w[CAR_FD_KF_SHIFT_LSB+:STEP_SHIFT_W] = c.carrier.kf.shift;
        w[CAR_FD_FD_SPAN_LSB+:8] = c.carrier.fd_span;
        w[CAR_FD_FD_RING_TOL_LSB+:8] = c.carrier.fd_ring_tol;
      end
      SH_CAR_FREQ_INIT: w[23:0] = c.carrier.freq_init;
      SH_ORDER: w[ORDER_W-1:0] = c.slicer.order;
      SH_LLR_SCALE + 0: w[15:0] = c.slicer.llr_scale[0];
      SH_LLR_SCALE + 1: w[15:0] = c.slicer.llr_scale[1];
      SH_LLR_SCALE + 2: w[15:0] = c.slicer.llr_scale[2];
      SH_LLR_SCALE + 3: w[15:0] = c.slicer.llr_scale[3];
      SH_LLR_SCALE + 4: w[15:0] = c.slicer.llr_scale[4];
      SH_LLR_SCALE + 5: w[15:0] = c.slicer.llr_scale[5];
      SH_ACQ_CTRL: begin
        w[ACQ_CTRL_SEQ_EN_LSB] = c.acq.seq_en;
        w[ACQ_CTRL_AUTO_RETRY_LSB] = c.acq.auto_retry;
        w[ACQ_CTRL_MAX_RESTARTS_LSB+:4] = c.acq.max_restarts;
        w[ACQ_CTRL_METRIC_WIN_LSB+:4] = c.acq.metric_win;
        w[ACQ_CTRL_LOCK_WINDOWS_LSB+:4] = c.acq.lock_windows;
        w[ACQ_CTRL_LOSS_WINDOWS_LSB+:4] = c.acq.loss_windows;
      end
      SH_ACQ_T_SETTLE: w[23:0] = c.acq.t_settle;
      SH_ACQ_T_WHITEN: w[23:0] = c.acq.t_whiten;
      SH_ACQ_T_CMA: w[23:0] = c.acq.t_cma;
      SH_ACQ_T_SAG: w[23:0] = c.acq.t_sag;
      SH_ACQ_T_DD: w[23:0] = c.acq.t_dd;
      SH_ACQ_T_HOLDOFF: w[23:0] = c.acq.t_holdoff;
      SH_ACQ_MSE_LOCK: w[23:0] = c.acq.mse_lock;
      SH_ACQ_MSE_LOSS: w[23:0] = c.acq.mse_loss;
      SH_ACQ_MSE_DD: w[23:0] = c.acq.mse_dd;
      SH_ACQ_SCHED: begin
        w[ACQ_SCHED_GEAR_EN_LSB]   = c.acq.gear_en;
        w[ACQ_SCHED_CAR_SCHED_LSB] = c.acq.car_sched;
      end
      SH_ACQ_STEP_GEAR, SH_ACQ_STEP_GEAR + 1: begin
        for (int k = 0; k < 2; k++) begin
          w[k*ACQ_STEP_GEAR_STRIDE+ACQ_STEP_GEAR_MANT0_LSB+:STEP_MANT_W] =
              c.acq.step_gear[2*(int'(index)-SH_ACQ_STEP_GEAR)+k].mant;
          w[k*ACQ_STEP_GEAR_STRIDE+ACQ_STEP_GEAR_SHIFT0_LSB+:STEP_SHIFT_W] =
              c.acq.step_gear[2*(int'(index)-SH_ACQ_STEP_GEAR)+k].shift;
        end
      end
      SH_ACQ_DISP_GEAR, SH_ACQ_DISP_GEAR + 1, SH_ACQ_DISP_GEAR + 2:
      w[23:0] = c.acq.disp_gear[int'(index)-SH_ACQ_DISP_GEAR];
      SH_CAR_TRACK: begin
        w[CAR_TRACK_KP_MANT_LSB+:STEP_MANT_W]   = c.carrier.kp_track.mant;
        w[CAR_TRACK_KP_SHIFT_LSB+:STEP_SHIFT_W] = c.carrier.kp_track.shift;
        w[CAR_TRACK_KI_MANT_LSB+:STEP_MANT_W]   = c.carrier.ki_track.mant;
        w[CAR_TRACK_KI_SHIFT_LSB+:STEP_SHIFT_W] = c.carrier.ki_track.shift;
      end
      SH_CAR_KF_LOW: begin
        w[CAR_KF_LOW_KF_MANT_LSB+:STEP_MANT_W]   = c.carrier.kf_low.mant;
        w[CAR_KF_LOW_KF_SHIFT_LSB+:STEP_SHIFT_W] = c.carrier.kf_low.shift;
      end
      SH_ACQ_DISP_OPEN: w[23:0] = c.acq.disp_open;
      SH_ACQ_KURT_FRAC: w[15:0] = c.acq.kurt_frac;
      SH_ACQ_LINE_FRAC: w[15:0] = c.acq.line_frac;
      SH_ACQ_DET_FRAC: w[15:0] = c.acq.det_frac;
      SH_ACQ_CENTER0: begin
        for (int k = 0; k < CENTER_PER_REG; k++) begin
          w[k*ACQ_CENTER_ENTRY_STRIDE+:TAP_IDX_W] = c.acq.center_list[k];
        end
      end
      SH_ACQ_CENTER1: begin
        for (int k = 0; k < CENTER_PER_REG; k++) begin
          w[k*ACQ_CENTER_ENTRY_STRIDE+:TAP_IDX_W] = c.acq.center_list[CENTER_PER_REG+k];
        end
      end
      SH_MON_CTRL: begin
        w[MON_CTRL_MER_WIN_LSB+:4] = c.mon.mer_win;
        w[MON_CTRL_CAP_POL_LSB] = c.mon.cap_pol;
        w[MON_CTRL_CAP_POINT_LSB+:2] = c.mon.cap_point;
      end
      SH_PWR_CTRL: begin
        w[PWR_CTRL_TRIM_EN_LSB] = c.pwr.trim_en;
        w[PWR_CTRL_AGC_FREEZE_LOCKED_LSB] = c.pwr.agc_freeze_locked;
        w[PWR_CTRL_RETRIM_WINDOWS_LSB+:4] = c.pwr.retrim_windows;
      end
      SH_TRIM_THRESH: w[23:0] = c.pwr.trim_thresh;
      SH_RELEASE_MSE: w[23:0] = c.pwr.release_mse;
      SH_PROBE_INTERVAL: w[23:0] = c.pwr.probe_interval;
      SH_RESTORE_THRESH: w[23:0] = c.pwr.restore_thresh;
      SH_TRIM_PACE: begin
        w[TRIM_PACE_HOLD_LSB+:4] = c.pwr.trim_hold;
        w[TRIM_PACE_STEP_LSB+:4] = c.pwr.trim_step;
        w[TRIM_PACE_RISE_LSB+:3] = c.pwr.trim_rise;
      end
      SH_AGC_TRACK: w[3:0] = c.front.agc_step_track;
      SH_TIM_NARROW_STEPS: w[3:0] = c.timing.narrow_steps;
      SH_TIM_NARROW_PERIOD: w[15:0] = c.timing.narrow_period;
      default: w = '0;
    endcase
    return w;
  endfunction

  // Shadow updated from a register word
  function automatic cfg_t unpack_word(input cfg_t c_in, input logic [SH_INDEX_W-1:0] index,
                                       input logic [31:0] w);
    cfg_t c;
    c = c_in;
    case (int'(index))
      SH_FRONT_CTRL: begin
        c.front.dc_en = w[FRONT_CTRL_DC_EN_LSB];
        c.front.dc_shift = w[FRONT_CTRL_DC_SHIFT_LSB+:4];
        c.front.iq_en = w[FRONT_CTRL_IQ_EN_LSB];
        c.front.iq_ovr = w[FRONT_CTRL_IQ_OVR_LSB];
        c.front.iq_step = w[FRONT_CTRL_IQ_STEP_LSB+:4];
        c.front.agc_en = w[FRONT_CTRL_AGC_EN_LSB];
        c.front.agc_freeze = w[FRONT_CTRL_AGC_FREEZE_LSB];
        c.front.agc_win = w[FRONT_CTRL_AGC_WIN_LSB+:4];
        c.front.agc_step = w[FRONT_CTRL_AGC_STEP_LSB+:4];
      end
      SH_AGC_TARGET: c.front.agc_target = w[25:0];
      SH_IQ_GAIN_OVR: c.front.iq_gain_ovr = w[15:0];
      SH_IQ_PHASE_OVR: c.front.iq_phase_ovr = w[15:0];
      SH_TIM_CTRL: begin
        c.timing.loop_en  = w[TIM_CTRL_LOOP_EN_LSB];
        c.timing.freeze   = w[TIM_CTRL_FREEZE_LSB];
        c.timing.kp.mant  = w[TIM_CTRL_KP_MANT_LSB+:STEP_MANT_W];
        c.timing.kp.shift = w[TIM_CTRL_KP_SHIFT_LSB+:STEP_SHIFT_W];
        c.timing.ki.mant  = w[TIM_CTRL_KI_MANT_LSB+:STEP_MANT_W];
        c.timing.ki.shift = w[TIM_CTRL_KI_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_TIM_INC: c.timing.inc = w;
      SH_EQ_CTRL: begin
        c.adapt.mode = eq_mode_e'(w[EQ_CTRL_MODE_LSB+:3]);
        c.adapt.init_mode = init_mode_e'(w[EQ_CTRL_INIT_MODE_LSB+:2]);
        c.adapt.center = w[EQ_CTRL_CENTER_LSB+:TAP_IDX_W];
        c.adapt.decim_m1 = w[EQ_CTRL_DECIM_M1_LSB+:6];
        c.adapt.leak_shift = w[EQ_CTRL_LEAK_SHIFT_LSB+:4];
        c.adapt.cma_y = w[EQ_CTRL_CMA_Y_LSB];
      end
      SH_EQ_FREEZE: c.adapt.freeze = w[3:0] & 4'((1 << NPATH) - 1);
      SH_STEP_WHITEN: begin
        c.adapt.step_whiten.mant  = w[STEP_MANT_LSB+:STEP_MANT_W];
        c.adapt.step_whiten.shift = w[STEP_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_STEP_CMA: begin
        c.adapt.step_cma.mant  = w[STEP_MANT_LSB+:STEP_MANT_W];
        c.adapt.step_cma.shift = w[STEP_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_STEP_SAG: begin
        c.adapt.step_sag.mant  = w[STEP_MANT_LSB+:STEP_MANT_W];
        c.adapt.step_sag.shift = w[STEP_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_STEP_DD: begin
        c.adapt.step_dd.mant  = w[STEP_MANT_LSB+:STEP_MANT_W];
        c.adapt.step_dd.shift = w[STEP_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_STEP_TRACK: begin
        c.adapt.step_track.mant  = w[STEP_MANT_LSB+:STEP_MANT_W];
        c.adapt.step_track.shift = w[STEP_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_CAR_CTRL: begin
        c.carrier.loop_en = w[CAR_CTRL_LOOP_EN_LSB];
        c.carrier.freeze  = w[CAR_CTRL_FREEZE_LSB];
        c.carrier.fd_en   = w[CAR_CTRL_FD_EN_LSB];
        c.carrier.dd_weight = w[CAR_CTRL_DD_WEIGHT_LSB];
      end
      SH_CAR_GAIN: begin
        c.carrier.kp.mant  = w[CAR_GAIN_KP_MANT_LSB+:STEP_MANT_W];
        c.carrier.kp.shift = w[CAR_GAIN_KP_SHIFT_LSB+:STEP_SHIFT_W];
        c.carrier.ki.mant  = w[CAR_GAIN_KI_MANT_LSB+:STEP_MANT_W];
        c.carrier.ki.shift = w[CAR_GAIN_KI_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_CAR_FD: begin
        c.carrier.fd_span = w[CAR_FD_FD_SPAN_LSB+:8];
        c.carrier.fd_ring_tol = w[CAR_FD_FD_RING_TOL_LSB+:8];
        c.carrier.kf.mant = w[CAR_FD_KF_MANT_LSB+:STEP_MANT_W];
        c.carrier.kf.shift = w[CAR_FD_KF_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_CAR_FREQ_INIT: c.carrier.freq_init = w[23:0];
      SH_ORDER: c.slicer.order = w[ORDER_W-1:0];
      SH_LLR_SCALE + 0: c.slicer.llr_scale[0] = w[15:0];
      SH_LLR_SCALE + 1: c.slicer.llr_scale[1] = w[15:0];
      SH_LLR_SCALE + 2: c.slicer.llr_scale[2] = w[15:0];
      SH_LLR_SCALE + 3: c.slicer.llr_scale[3] = w[15:0];
      SH_LLR_SCALE + 4: c.slicer.llr_scale[4] = w[15:0];
      SH_LLR_SCALE + 5: c.slicer.llr_scale[5] = w[15:0];
      SH_ACQ_CTRL: begin
        c.acq.seq_en = w[ACQ_CTRL_SEQ_EN_LSB];
        c.acq.auto_retry = w[ACQ_CTRL_AUTO_RETRY_LSB];
        c.acq.max_restarts = w[ACQ_CTRL_MAX_RESTARTS_LSB+:4];
        c.acq.metric_win = w[ACQ_CTRL_METRIC_WIN_LSB+:4];
        c.acq.lock_windows = w[ACQ_CTRL_LOCK_WINDOWS_LSB+:4];
        c.acq.loss_windows = w[ACQ_CTRL_LOSS_WINDOWS_LSB+:4];
      end
      SH_ACQ_T_SETTLE: c.acq.t_settle = w[23:0];
      SH_ACQ_T_WHITEN: c.acq.t_whiten = w[23:0];
      SH_ACQ_T_CMA: c.acq.t_cma = w[23:0];
      SH_ACQ_T_SAG: c.acq.t_sag = w[23:0];
      SH_ACQ_T_DD: c.acq.t_dd = w[23:0];
      SH_ACQ_T_HOLDOFF: c.acq.t_holdoff = w[23:0];
      SH_ACQ_MSE_LOCK: c.acq.mse_lock = w[23:0];
      SH_ACQ_MSE_LOSS: c.acq.mse_loss = w[23:0];
      SH_ACQ_MSE_DD: c.acq.mse_dd = w[23:0];
      SH_ACQ_SCHED: begin
        c.acq.gear_en   = w[ACQ_SCHED_GEAR_EN_LSB];
        c.acq.car_sched = w[ACQ_SCHED_CAR_SCHED_LSB];
      end
      SH_ACQ_STEP_GEAR, SH_ACQ_STEP_GEAR + 1: begin
        for (int k = 0; k < 2; k++) begin
          c.acq.step_gear[2*(int'(index)-SH_ACQ_STEP_GEAR)+k].mant =
              w[k*ACQ_STEP_GEAR_STRIDE+ACQ_STEP_GEAR_MANT0_LSB+:STEP_MANT_W];
          c.acq.step_gear[2*(int'(index)-SH_ACQ_STEP_GEAR)+k].shift =
              w[k*ACQ_STEP_GEAR_STRIDE+ACQ_STEP_GEAR_SHIFT0_LSB+:STEP_SHIFT_W];
        end
      end
      SH_ACQ_DISP_GEAR, SH_ACQ_DISP_GEAR + 1, SH_ACQ_DISP_GEAR + 2:
      c.acq.disp_gear[int'(index)-SH_ACQ_DISP_GEAR] = w[23:0];
      SH_CAR_TRACK: begin
        c.carrier.kp_track.mant  = w[CAR_TRACK_KP_MANT_LSB+:STEP_MANT_W];
        c.carrier.kp_track.shift = w[CAR_TRACK_KP_SHIFT_LSB+:STEP_SHIFT_W];
        c.carrier.ki_track.mant  = w[CAR_TRACK_KI_MANT_LSB+:STEP_MANT_W];
        c.carrier.ki_track.shift = w[CAR_TRACK_KI_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_CAR_KF_LOW: begin
        c.carrier.kf_low.mant  = w[CAR_KF_LOW_KF_MANT_LSB+:STEP_MANT_W];
        c.carrier.kf_low.shift = w[CAR_KF_LOW_KF_SHIFT_LSB+:STEP_SHIFT_W];
      end
      SH_ACQ_DISP_OPEN: c.acq.disp_open = w[23:0];
      SH_ACQ_KURT_FRAC: c.acq.kurt_frac = w[15:0];
      SH_ACQ_LINE_FRAC: c.acq.line_frac = w[15:0];
      SH_ACQ_DET_FRAC: c.acq.det_frac = w[15:0];
      SH_ACQ_CENTER0: begin
        for (int k = 0; k < CENTER_PER_REG; k++) begin
          c.acq.center_list[k] = w[k*ACQ_CENTER_ENTRY_STRIDE+:TAP_IDX_W];
        end
      end
      SH_ACQ_CENTER1: begin
        for (int k = 0; k < CENTER_PER_REG; k++) begin
          c.acq.center_list[CENTER_PER_REG+k] = w[k*ACQ_CENTER_ENTRY_STRIDE+:TAP_IDX_W];
        end
      end
      SH_MON_CTRL: begin
        c.mon.mer_win   = w[MON_CTRL_MER_WIN_LSB+:4];
        c.mon.cap_pol   = (NPOL > 1) ? w[MON_CTRL_CAP_POL_LSB] : 1'b0;
        c.mon.cap_point = w[MON_CTRL_CAP_POINT_LSB+:2];
      end
      SH_PWR_CTRL: begin
        c.pwr.trim_en = w[PWR_CTRL_TRIM_EN_LSB];
        c.pwr.agc_freeze_locked = w[PWR_CTRL_AGC_FREEZE_LOCKED_LSB];
        c.pwr.retrim_windows = w[PWR_CTRL_RETRIM_WINDOWS_LSB+:4];
      end
      SH_TRIM_THRESH: c.pwr.trim_thresh = w[23:0];
      SH_RELEASE_MSE: c.pwr.release_mse = w[23:0];
      SH_PROBE_INTERVAL: c.pwr.probe_interval = w[23:0];
      SH_RESTORE_THRESH: c.pwr.restore_thresh = w[23:0];
      SH_TRIM_PACE: begin
        c.pwr.trim_hold = w[TRIM_PACE_HOLD_LSB+:4];
        c.pwr.trim_step = w[TRIM_PACE_STEP_LSB+:4];
        c.pwr.trim_rise = w[TRIM_PACE_RISE_LSB+:3];
      end
      SH_AGC_TRACK: c.front.agc_step_track = w[3:0];
      SH_TIM_NARROW_STEPS: c.timing.narrow_steps = w[3:0];
      SH_TIM_NARROW_PERIOD: c.timing.narrow_period = w[15:0];
      default: c = c_in;
    endcase
    return c;
  endfunction

  // Address decode
  logic [APB_ADDR_W-1:0] offset;
  logic [SH_INDEX_W-1:0] index;

  assign offset = i_addr;

  always_comb begin
    o_hit = 1'b1;
    index = '0;
    case (offset)
      REG_FRONT_CTRL: index = SH_INDEX_W'(SH_FRONT_CTRL);
      REG_AGC_TARGET: index = SH_INDEX_W'(SH_AGC_TARGET);
      REG_IQ_GAIN_OVR: index = SH_INDEX_W'(SH_IQ_GAIN_OVR);
      REG_IQ_PHASE_OVR: index = SH_INDEX_W'(SH_IQ_PHASE_OVR);
      REG_TIM_CTRL: index = SH_INDEX_W'(SH_TIM_CTRL);
      REG_TIM_INC: index = SH_INDEX_W'(SH_TIM_INC);
      REG_EQ_CTRL: index = SH_INDEX_W'(SH_EQ_CTRL);
      REG_EQ_FREEZE: index = SH_INDEX_W'(SH_EQ_FREEZE);
      REG_STEP_WHITEN: index = SH_INDEX_W'(SH_STEP_WHITEN);
      REG_STEP_CMA: index = SH_INDEX_W'(SH_STEP_CMA);
      REG_STEP_SAG: index = SH_INDEX_W'(SH_STEP_SAG);
      REG_STEP_DD: index = SH_INDEX_W'(SH_STEP_DD);
      REG_STEP_TRACK: index = SH_INDEX_W'(SH_STEP_TRACK);
      REG_CAR_CTRL: index = SH_INDEX_W'(SH_CAR_CTRL);
      REG_CAR_GAIN: index = SH_INDEX_W'(SH_CAR_GAIN);
      REG_CAR_FD: index = SH_INDEX_W'(SH_CAR_FD);
      REG_CAR_FREQ_INIT: index = SH_INDEX_W'(SH_CAR_FREQ_INIT);
      REG_ORDER: index = SH_INDEX_W'(SH_ORDER);
      REG_LLR_SCALE + 12'h000: index = SH_INDEX_W'(SH_LLR_SCALE + 0);
      REG_LLR_SCALE + 12'h004: index = SH_INDEX_W'(SH_LLR_SCALE + 1);
      REG_LLR_SCALE + 12'h008: index = SH_INDEX_W'(SH_LLR_SCALE + 2);
      REG_LLR_SCALE + 12'h00C: index = SH_INDEX_W'(SH_LLR_SCALE + 3);
      REG_LLR_SCALE + 12'h010: index = SH_INDEX_W'(SH_LLR_SCALE + 4);
      REG_LLR_SCALE + 12'h014: index = SH_INDEX_W'(SH_LLR_SCALE + 5);
      REG_ACQ_CTRL: index = SH_INDEX_W'(SH_ACQ_CTRL);
      REG_ACQ_T_SETTLE: index = SH_INDEX_W'(SH_ACQ_T_SETTLE);
      REG_ACQ_T_WHITEN: index = SH_INDEX_W'(SH_ACQ_T_WHITEN);
      REG_ACQ_T_CMA: index = SH_INDEX_W'(SH_ACQ_T_CMA);
      REG_ACQ_T_SAG: index = SH_INDEX_W'(SH_ACQ_T_SAG);
      REG_ACQ_T_DD: index = SH_INDEX_W'(SH_ACQ_T_DD);
      REG_ACQ_T_HOLDOFF: index = SH_INDEX_W'(SH_ACQ_T_HOLDOFF);
      REG_ACQ_MSE_LOCK: index = SH_INDEX_W'(SH_ACQ_MSE_LOCK);
      REG_ACQ_MSE_LOSS: index = SH_INDEX_W'(SH_ACQ_MSE_LOSS);
      REG_ACQ_MSE_DD: index = SH_INDEX_W'(SH_ACQ_MSE_DD);
      REG_ACQ_SCHED: index = SH_INDEX_W'(SH_ACQ_SCHED);
      REG_ACQ_STEP_GEAR0: index = SH_INDEX_W'(SH_ACQ_STEP_GEAR);
      REG_ACQ_STEP_GEAR1: index = SH_INDEX_W'(SH_ACQ_STEP_GEAR + 1);
      REG_ACQ_DISP_GEAR0: index = SH_INDEX_W'(SH_ACQ_DISP_GEAR);
      REG_ACQ_DISP_GEAR1: index = SH_INDEX_W'(SH_ACQ_DISP_GEAR + 1);
      REG_ACQ_DISP_GEAR2: index = SH_INDEX_W'(SH_ACQ_DISP_GEAR + 2);
      REG_CAR_TRACK: index = SH_INDEX_W'(SH_CAR_TRACK);
      REG_CAR_KF_LOW: index = SH_INDEX_W'(SH_CAR_KF_LOW);
      REG_ACQ_DISP_OPEN: index = SH_INDEX_W'(SH_ACQ_DISP_OPEN);
      REG_ACQ_KURT_FRAC: index = SH_INDEX_W'(SH_ACQ_KURT_FRAC);
      REG_ACQ_LINE_FRAC: index = SH_INDEX_W'(SH_ACQ_LINE_FRAC);
      REG_ACQ_DET_FRAC: index = SH_INDEX_W'(SH_ACQ_DET_FRAC);
      REG_ACQ_CENTER0: index = SH_INDEX_W'(SH_ACQ_CENTER0);
      REG_ACQ_CENTER1: index = SH_INDEX_W'(SH_ACQ_CENTER1);
      REG_MON_CTRL: index = SH_INDEX_W'(SH_MON_CTRL);
      REG_PWR_CTRL: index = SH_INDEX_W'(SH_PWR_CTRL);
      REG_TRIM_THRESH: index = SH_INDEX_W'(SH_TRIM_THRESH);
      REG_RELEASE_MSE: index = SH_INDEX_W'(SH_RELEASE_MSE);
      REG_PROBE_INTERVAL: index = SH_INDEX_W'(SH_PROBE_INTERVAL);
      REG_RESTORE_THRESH: index = SH_INDEX_W'(SH_RESTORE_THRESH);
      REG_TRIM_PACE: index = SH_INDEX_W'(SH_TRIM_PACE);
      REG_AGC_TRACK: index = SH_INDEX_W'(SH_AGC_TRACK);
      REG_TIM_NARROW_STEPS: index = SH_INDEX_W'(SH_TIM_NARROW_STEPS);
      REG_TIM_NARROW_PERIOD: index = SH_INDEX_W'(SH_TIM_NARROW_PERIOD);
      default: o_hit = 1'b0;
    endcase
  end

  // Shadow read and byte-merged write
  cfg_t shadow_r;
  cfg_t shadow_nxt;
  cfg_t committed_r;
  logic [31:0] shadow_word;

  assign shadow_word = pack_word(shadow_r, index);
  assign o_rdata = o_hit ? shadow_word : '0;

  always_comb begin
    shadow_nxt = shadow_r;
    if (i_write && o_hit) begin
      shadow_nxt = unpack_word(shadow_r, index, (shadow_word & ~i_wmask) | (i_wdata & i_wmask));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_RESET;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // Committed set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= CFG_RESET;
    end else if (i_apply) begin
      committed_r <= shadow_r;
    end
  end

  assign o_cfg = committed_r;

`ifndef SYNTHESIS
  // Reset, write and small-build state
  a_write_only_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      shadow_r
  ));

  a_committed_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply |=> $stable(committed_r));

  a_reset_state :
  assert property (@(posedge i_clk) !i_rst_n |=> (shadow_r == CFG_RESET && committed_r == CFG_RESET));

  if (NPATH == 1) begin : g_small_checks
    a_small_freeze :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) committed_r.adapt.freeze[3:1] == '0);
  end
`endif

endmodule
