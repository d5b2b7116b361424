// Acquisition state machine

module hd_acq_seq
  import hd_pkg::*;
#(
    parameter int TIMER_W = 24
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  cfg_t                         i_cfg,
    input  logic                         i_run,
    input  logic                         i_idle,
    input  logic                         i_host_restart,
    input  logic                         i_slot_start,
    input  logic                         i_step,
    input  symcnt_t                      i_slot_count,
    input  logic                         i_due,
    input  logic       [           31:0] i_window_len,
    input  logic       [       NPOL-1:0] i_open,
    input  logic       [       NPOL-1:0] i_ring,
    input  logic       [       NPOL-1:0] i_line,
    input  logic       [ACQ_GEARS-2:0][NPOL-1:0] i_calm,
    input  acq_gain_t  [       NPOL-1:0] i_gain,
    input  logic       [       NPOL-1:0] i_good,
    input  logic       [       NPOL-1:0] i_bad,
    input  logic       [       NPOL-1:0] i_high,
    input  logic       [       NPOL-1:0] i_loss,
    input  logic                         i_singular,
    input  logic                         i_llr_valid,
    input  symcnt_t                      i_llr_count,
    output eq_mode_e                     o_eq_mode,
    output logic                         o_track,
    output logic                         o_fd_mode,
    output step_t                        o_step_cma,
    output car_set_e                     o_car_set,
    output car_fe_ctl_t                  o_fe_ctl,
    output logic                         o_restart,
    output logic       [       NPOL-1:0] o_restart_keep,
    output logic       [  TAP_IDX_W-1:0] o_restart_center,
    output init_mode_e                   o_restart_init,
    output acq_gain_t  [       NPOL-1:0] o_restart_gain,
    output logic       [       NPOL-1:0] o_lock,
    output logic       [       NPOL-1:0] o_lock_stream,
    output acq_state_e                   o_state,
    output logic       [ACQ_COUNT_W-1:0] o_restarts,
    output logic                         o_fail
);

  localparam int HIST_W = $clog2(ACQ_HIST);
  localparam int WIDE_W = 32;
  localparam logic [TIMER_W-1:0] TIMER_MAX = '1;
  localparam logic [ACQ_COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [ACQ_GEAR_W-1:0] GEAR_LAST = ACQ_GEAR_W'(ACQ_GEARS - 1);
  localparam int FE_GAP_W = $clog2(CAR_FE_GAP + 1);
  localparam int FE_SUM_W = $clog2(CAR_FE_COUNT_W + 1);
  localparam int FE_STAGE_W = $clog2(CAR_FE_STAGES);
  localparam logic [FE_GAP_W-1:0] FE_GAP = FE_GAP_W'(CAR_FE_GAP);

  // Hold the sequencer state
  acq_state_e state_r;
  acq_state_e state_nxt;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic [ACQ_COUNT_W-1:0] restarts_r;
  logic [ACQ_COUNT_W-1:0] restarts_nxt;
  logic [ACQ_LIST_W-1:0] list_r;
  logic [ACQ_LIST_W-1:0] list_nxt;
  logic [NPOL-1:0][ACQ_COUNT_W-1:0] good_r;
  logic [NPOL-1:0][ACQ_COUNT_W-1:0] good_nxt;
  logic [NPOL-1:0][ACQ_COUNT_W-1:0] bad_r;
  logic [NPOL-1:0][ACQ_COUNT_W-1:0] bad_nxt;
  logic [NPOL-1:0] lock_r;
  logic [NPOL-1:0] lock_nxt;
  logic seq_on_r;
  logic restart_pend_r;
  logic restart_nxt;
  logic [TAP_IDX_W-1:0] center_r;
  logic [TAP_IDX_W-1:0] center_nxt;
  init_mode_e init_r;
  init_mode_e init_nxt;
  acq_gain_t [NPOL-1:0] gain_r;
  acq_gain_t [NPOL-1:0] gain_nxt;
  acq_gain_t [NPOL-1:0] restart_gain_r;
  acq_gain_t [NPOL-1:0] restart_gain_nxt;
  logic fail_pend_r;
  logic fail_nxt;
  logic idle_seen_r;
  logic [ACQ_GEAR_W-1:0] gear_r;
  logic [ACQ_GEAR_W-1:0] gear_nxt;
  logic [NPOL-1:0] keep_r;
  logic [NPOL-1:0] keep_nxt;
  logic host_slot_r;

  // Hold the estimator run of the slot
  logic fe_run_r;
  logic fe_run_nxt;
  logic [FE_STAGE_W-1:0] fe_stage_r;
  logic [FE_STAGE_W-1:0] fe_stage_nxt;
  logic [CAR_FE_COUNT_W-1:0] fe_count_r;
  logic [CAR_FE_COUNT_W-1:0] fe_count_nxt;
  logic [FE_GAP_W-1:0] fe_gap_r;
  logic [FE_GAP_W-1:0] fe_gap_nxt;
  logic fe_done_r;
  logic fe_done_nxt;

  logic idle_at_i_step;
  logic window;
  logic timeout;
  logic [TIMER_W-1:0] limit;
  logic [ACQ_COUNT_W-1:0] lock_windows;
  logic [ACQ_COUNT_W-1:0] loss_windows;
  logic [NPOL-1:0][ACQ_COUNT_W-1:0] good_count;
  logic [NPOL-1:0][ACQ_COUNT_W-1:0] bad_count;
  logic all_good;
  logic detect_move;
  logic detect_butterfly;
  logic gear_done;
  logic calm;

  assign idle_at_i_step = idle_seen_r | i_idle;
  assign window = i_due && WIDE_W'(timer_r) >= i_window_len;
  assign lock_windows = (i_cfg.acq.lock_windows == '0) ? ACQ_COUNT_W'(1) : i_cfg.acq.lock_windows;
  assign loss_windows = (i_cfg.acq.loss_windows == '0) ? ACQ_COUNT_W'(1) : i_cfg.acq.loss_windows;
  assign detect_butterfly = window && i_singular;
  assign detect_move = window && (|i_ring || |i_line);
  assign gear_done = !i_cfg.acq.gear_en || gear_r == GEAR_LAST;
  assign calm = &i_calm[(gear_r == GEAR_LAST) ? ACQ_GEAR_W'(ACQ_GEARS - 2) : gear_r];

  // Find the run state of the slot, which a host restart in the slot drops
  logic fe_on;
  logic fe_host;
  logic fe_running;
  logic fe_done;
  logic fe_start;
  logic fe_load;
  logic fe_last;
  logic fe_next;
  logic fe_in_stage;
  logic [FE_STAGE_W-1:0] fe_stage;
  logic [CAR_FE_COUNT_W-1:0] fe_count;
  car_fe_stage_t fe_fields;
  logic [FE_SUM_W-1:0] fe_span;
  logic [CAR_FE_COUNT_W-1:0] fe_block_mask;
  logic [CAR_FE_COUNT_W-1:0] fe_stage_mask;
  logic fe_done_now;

  assign fe_on = seq_on_r && i_cfg.carrier.fe_en;
  assign fe_host = i_host_restart || host_slot_r;
  assign fe_running = fe_run_r && !fe_host;
  assign fe_done = fe_done_r && !fe_host;
  assign fe_start = fe_on && state_r == ACQ_CMA && !fe_running && !fe_done
      && WIDE_W'(timer_r) >= WIDE_W'(i_cfg.carrier.fe_start);
  assign fe_load = fe_on && fe_running && fe_gap_r == FE_GAP;
  assign fe_last = fe_stage_r >= i_cfg.carrier.fe_last;
  assign fe_next = fe_load && !fe_last;
  assign fe_in_stage = fe_start || fe_next || (fe_on && fe_running && fe_gap_r == '0);
  assign fe_stage = fe_start ? '0 : fe_next ? fe_stage_r + 1'b1 : fe_stage_r;
  assign fe_count = (fe_start || fe_next) ? '0 : fe_count_r;
  assign fe_fields = i_cfg.carrier.fe_stage[fe_stage];
  assign fe_span = FE_SUM_W'(fe_fields.b) + FE_SUM_W'(fe_fields.n);
  assign fe_block_mask = ~({CAR_FE_COUNT_W{1'b1}} << fe_fields.b);
  assign fe_stage_mask = ~({CAR_FE_COUNT_W{1'b1}} << fe_span);
  assign fe_done_now = fe_done || (fe_load && fe_last);

  // Form the control word of the slot
  always_comb begin
    o_fe_ctl = '0;
    if (fe_on) begin
      o_fe_ctl.quiet = !fe_done;
      o_fe_ctl.load  = fe_load;
      if (fe_in_stage) begin
        o_fe_ctl.acc         = 1'b1;
        o_fe_ctl.block_end   = (fe_count & fe_block_mask) == fe_block_mask;
        o_fe_ctl.first_block = (fe_count & ~fe_block_mask) == '0;
        o_fe_ctl.stage_end   = fe_count == fe_stage_mask;
        o_fe_ctl.b           = fe_fields.b;
      end
    end
  end

  // Pick the limit of the current state
  always_comb begin
    case (state_r)
      ACQ_SETTLE:  limit = i_cfg.acq.t_settle[TIMER_W-1:0];
      ACQ_WHITEN:  limit = i_cfg.acq.t_whiten[TIMER_W-1:0];
      ACQ_CMA:     limit = i_cfg.acq.t_cma[TIMER_W-1:0];
      ACQ_SAG:     limit = i_cfg.acq.t_sag[TIMER_W-1:0];
      ACQ_DD:      limit = i_cfg.acq.t_dd[TIMER_W-1:0];
      ACQ_HOLDOFF: limit = i_cfg.acq.t_holdoff[TIMER_W-1:0];
      default:     limit = TIMER_MAX;
    endcase
  end

  assign timeout = timer_r >= limit && state_r != ACQ_IDLE && state_r != ACQ_LOCKED;

  // Count the windows with this one
  always_comb begin
    all_good = 1'b1;
    for (int p = 0; p < NPOL; p++) begin
      good_count[p] = i_good[p] ? ((good_r[p] == COUNT_MAX) ? COUNT_MAX : good_r[p] + 1'b1) : '0;
      bad_count[p] = i_bad[p] ? ((bad_r[p] == COUNT_MAX) ? COUNT_MAX : bad_r[p] + 1'b1) : '0;
      all_good = all_good & (good_count[p] >= lock_windows);
    end
  end

  // Decide the next state
  always_comb begin
    logic enter;
    logic counted;
    logic move;
    logic line_fired;

    state_nxt        = state_r;
    timer_nxt        = (timer_r == TIMER_MAX) ? TIMER_MAX : timer_r + 1'b1;
    restarts_nxt     = restarts_r;
    list_nxt         = list_r;
    good_nxt         = good_r;
    bad_nxt          = bad_r;
    lock_nxt         = '0;
    restart_nxt      = 1'b0;
    center_nxt       = center_r;
    init_nxt         = init_r;
    gain_nxt         = gain_r;
    restart_gain_nxt = restart_gain_r;
    keep_nxt         = keep_r;
    fail_nxt         = 1'b0;
    enter            = 1'b0;
    counted          = 1'b0;
    move             = 1'b0;
    line_fired       = 1'b0;

    if (!i_cfg.acq.seq_en || !i_run) begin
      state_nxt = ACQ_IDLE;
      enter     = state_r != ACQ_IDLE;
    end else begin
      case (state_r)
        ACQ_IDLE: begin
          state_nxt    = ACQ_SETTLE;
          restarts_nxt = '0;
          list_nxt     = '0;
          enter        = 1'b1;
        end
        ACQ_SETTLE: begin
          if (timeout) begin
            state_nxt        = ACQ_WHITEN;
            list_nxt         = '0;
            restart_nxt      = 1'b1;
            center_nxt       = i_cfg.acq.center_list[0];
            init_nxt         = INIT_CENTER;
            gain_nxt         = {NPOL{ACQ_GAIN_ONE}};
            restart_gain_nxt = {NPOL{ACQ_GAIN_ONE}};
            keep_nxt         = '0;
            enter            = 1'b1;
          end
        end
        ACQ_WHITEN: begin
          if (timeout) begin
            state_nxt = ACQ_CMA;
            enter     = 1'b1;
          end
        end
        ACQ_CMA, ACQ_SAG, ACQ_DD: begin
          if (detect_butterfly) begin
            counted = 1'b1;
          end else if (detect_move) begin
            counted = 1'b1;
            move    = 1'b1;
            line_fired = |i_line;
          end else if (window && state_r == ACQ_CMA && &i_open && gear_done
              && (!i_cfg.carrier.fe_en || fe_done_now)) begin
            state_nxt = ACQ_SAG;
            enter     = 1'b1;
          end else if (window && state_r == ACQ_SAG && !(|i_high)) begin
            state_nxt = ACQ_DD;
            enter     = 1'b1;
          end else if (window && state_r == ACQ_DD && all_good) begin
            state_nxt = ACQ_LOCKED;
            lock_nxt  = '1;
            enter     = 1'b1;
          end else if (timeout) begin
            counted = 1'b1;
            move    = 1'b1;
          end else if (window && state_r == ACQ_DD) begin
            good_nxt = good_count;
          end
        end
        ACQ_LOCKED: begin
          lock_nxt = lock_r;
          if (idle_at_i_step) begin
            state_nxt = ACQ_DD;
            lock_nxt  = '0;
            enter     = 1'b1;
          end else begin
            if (window) begin
              good_nxt = good_count;
              bad_nxt  = bad_count;
              for (int p = 0; p < NPOL; p++) begin
                if (lock_r[p] && bad_count[p] >= loss_windows) begin
                  lock_nxt[p] = 1'b0;
                end else if (!lock_r[p] && good_count[p] >= lock_windows) begin
                  lock_nxt[p] = 1'b1;
                end
              end
            end

            // Drop the lock of a polarization whose guard asks for it, in any step
            for (int p = 0; p < NPOL; p++) begin
              if (i_loss[p]) begin
                lock_nxt[p] = 1'b0;
                good_nxt[p] = '0;
              end
            end

            if ((window || |i_loss) && lock_nxt == '0) begin
              state_nxt    = ACQ_SETTLE;
              restarts_nxt = '0;
              list_nxt     = '0;
              enter        = 1'b1;
            end
          end
        end
        ACQ_HOLDOFF: begin
          if (timeout && i_cfg.acq.auto_retry) begin
            state_nxt    = ACQ_SETTLE;
            restarts_nxt = '0;
            list_nxt     = '0;
            enter        = 1'b1;
          end
        end
        default: begin
          state_nxt = ACQ_IDLE;
          enter     = 1'b1;
        end
      endcase

      // Count the restart against the bound
      if (counted) begin
        enter = 1'b1;
        if (restarts_r < i_cfg.acq.max_restarts) begin
          restarts_nxt = restarts_r + 1'b1;
          restart_nxt  = 1'b1;
          if (move) begin
            list_nxt = list_r + 1'b1;
            center_nxt = i_cfg.acq.center_list[list_r+1'b1];
            init_nxt = INIT_CENTER;
            restart_gain_nxt = gain_r;
            keep_nxt = line_fired ? '0 : '1;
            state_nxt = ACQ_WHITEN;
          end else begin
            center_nxt = i_cfg.acq.center_list[list_r];
            init_nxt = INIT_AUTO;
            restart_gain_nxt = {NPOL{ACQ_GAIN_ONE}};
            keep_nxt = NPOL'(1);
            state_nxt = ACQ_CMA;
          end
        end else begin
          fail_nxt  = 1'b1;
          state_nxt = ACQ_HOLDOFF;
        end
      end
    end

    // Move to the next CMA gear in a window step that stays in CMA
    gear_nxt = gear_r;
    if (state_nxt != ACQ_CMA || restart_nxt) begin
      gear_nxt = '0;
    end else if (state_r == ACQ_CMA && window && !gear_done && calm) begin
      gear_nxt = gear_r + 1'b1;
    end

    // Measure the centre gain in the first whitening of the attempt
    if (state_r == ACQ_WHITEN && restarts_r == '0 && window) begin
      gain_nxt = i_gain;
    end

    if (enter) begin
      timer_nxt = TIMER_W'(1);
      good_nxt  = '0;
      bad_nxt   = '0;
    end

    // Keep the frequency integrator only with the estimator on
    if (!i_cfg.carrier.fe_en) begin
      keep_nxt = '0;
    end
  end

  // Advance the estimator run
  always_comb begin
    fe_run_nxt   = fe_running;
    fe_stage_nxt = fe_stage_r;
    fe_count_nxt = fe_count_r;
    fe_gap_nxt   = fe_gap_r;
    fe_done_nxt  = fe_done_now;
    if (fe_in_stage) begin
      fe_run_nxt   = 1'b1;
      fe_stage_nxt = fe_stage;
      if (o_fe_ctl.stage_end) begin
        fe_gap_nxt = FE_GAP_W'(1);
      end else begin
        fe_gap_nxt   = '0;
        fe_count_nxt = (fe_start || fe_next) ? CAR_FE_COUNT_W'(1) : fe_count_r + 1'b1;
      end
    end else if (fe_load) begin
      fe_run_nxt = 1'b0;
    end else if (fe_running) begin
      fe_gap_nxt = fe_gap_r + 1'b1;
    end

    // Drop the run and its result on a restart, on IDLE and with the estimator off
    // Idle mode drops the run but keeps the result, so an ended run is not repeated after it.
    if (!i_cfg.acq.seq_en || !i_cfg.carrier.fe_en || restart_nxt
        || (state_nxt == ACQ_IDLE && state_r != ACQ_IDLE)) begin
      fe_run_nxt  = 1'b0;
      fe_done_nxt = 1'b0;
    end else if (idle_at_i_step) begin
      fe_run_nxt = 1'b0;
    end
    if (!fe_run_nxt) begin
      fe_stage_nxt = '0;
      fe_count_nxt = '0;
      fe_gap_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ACQ_IDLE;
      timer_r        <= TIMER_W'(1);
      restarts_r     <= '0;
      list_r         <= '0;
      good_r         <= '0;
      bad_r          <= '0;
      lock_r         <= '0;
      seq_on_r       <= 1'b0;
      center_r       <= '0;
      init_r         <= INIT_CENTER;
      gain_r         <= {NPOL{ACQ_GAIN_ONE}};
      restart_gain_r <= {NPOL{ACQ_GAIN_ONE}};
      gear_r         <= '0;
      keep_r         <= '0;
      fe_run_r       <= 1'b0;
      fe_stage_r     <= '0;
      fe_count_r     <= '0;
      fe_gap_r       <= '0;
      fe_done_r      <= 1'b0;
    end else if (i_step) begin
      state_r        <= state_nxt;
      timer_r        <= timer_nxt;
      restarts_r     <= restarts_nxt;
      list_r         <= list_nxt;
      good_r         <= good_nxt;
      bad_r          <= bad_nxt;
      lock_r         <= lock_nxt;
      seq_on_r       <= i_cfg.acq.seq_en;
      center_r       <= center_nxt;
      init_r         <= init_nxt;
      gain_r         <= gain_nxt;
      restart_gain_r <= restart_gain_nxt;
      gear_r         <= gear_nxt;
      keep_r         <= keep_nxt;
      fe_run_r       <= fe_run_nxt;
      fe_stage_r     <= fe_stage_nxt;
      fe_count_r     <= fe_count_nxt;
      fe_gap_r       <= fe_gap_nxt;
      fe_done_r      <= fe_done_nxt;
    end
  end

  // Issue restarts and failures at the next slot start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_pend_r <= 1'b0;
      fail_pend_r    <= 1'b0;
    end else if (i_step) begin
      restart_pend_r <= restart_nxt;
      fail_pend_r    <= fail_nxt;
    end else if (i_slot_start) begin
      restart_pend_r <= 1'b0;
      fail_pend_r    <= 1'b0;
    end
  end

  // Hold the host restart's centre and mode through its slot, so a commit at that slot start counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_step) begin
      host_slot_r <= 1'b0;
    end else if (i_host_restart) begin
      host_slot_r <= 1'b1;
    end
  end

  // Remember idle mode until the next step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_step) begin
      idle_seen_r <= 1'b0;
    end else if (i_idle) begin
      idle_seen_r <= 1'b1;
    end
  end

  // Drive the outputs of the slot
  always_comb begin
    o_eq_mode = EQ_HOLD;
    o_fd_mode = 1'b0;
    case (state_r)
      ACQ_WHITEN: o_eq_mode = EQ_WHITEN;
      ACQ_CMA:    o_eq_mode = EQ_CMA;
      ACQ_SAG:    o_eq_mode = EQ_SAG;
      ACQ_DD, ACQ_LOCKED: o_eq_mode = EQ_DD;
      default:    o_eq_mode = EQ_HOLD;
    endcase
    case (state_r)
      ACQ_IDLE, ACQ_SETTLE, ACQ_WHITEN, ACQ_CMA, ACQ_HOLDOFF:
      o_fd_mode = i_cfg.carrier.fd_en && !i_cfg.carrier.fe_en;
      default: o_fd_mode = 1'b0;
    endcase
    if (!seq_on_r) begin
      o_eq_mode = i_cfg.adapt.mode;
      o_fd_mode = i_cfg.carrier.fd_en;
    end
  end

  // Pick the CMA step of the gear and the carrier gain set of the state
  always_comb begin
    o_step_cma = i_cfg.adapt.step_cma;
    o_car_set  = CAR_SET_HOST;
    if (seq_on_r && i_cfg.acq.gear_en) begin
      o_step_cma = i_cfg.acq.step_gear[gear_r];
    end
    if (seq_on_r && i_cfg.acq.car_sched) begin
      if (state_r == ACQ_LOCKED) begin
        o_car_set = CAR_SET_TRACK;
      end else if (state_r inside {ACQ_SAG, ACQ_DD}
          || (state_r == ACQ_CMA && gear_r == GEAR_LAST)) begin
        o_car_set = CAR_SET_LOW;
      end else begin
        o_car_set = CAR_SET_PULL;
      end
    end
  end

  assign o_track = seq_on_r && state_r == ACQ_LOCKED;
  assign o_restart = i_host_restart | (restart_pend_r & i_slot_start);
  assign o_restart_keep = (restart_pend_r && i_slot_start && !i_host_restart) ? keep_r : '0;
  assign o_restart_center = (i_host_restart || host_slot_r) ? i_cfg.adapt.center : center_r;
  assign o_restart_init = (i_host_restart || host_slot_r) ? i_cfg.adapt.init_mode : init_r;
  assign o_restart_gain = (i_host_restart || host_slot_r) ? {NPOL{ACQ_GAIN_ONE}} : restart_gain_r;
  assign o_fail = fail_pend_r & i_slot_start;
  assign o_lock = lock_r;
  assign o_state = state_r;
  assign o_restarts = restarts_r;

  // Keep the lock flags of recent slots for the symbols leaving the slicer
  logic [ACQ_HIST-1:0][NPOL-1:0] hist_r;
  symcnt_t latest_r;
  symcnt_t stream_age;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r   <= '0;
      latest_r <= '0;
    end else if (i_step) begin
      hist_r   <= {hist_r[ACQ_HIST-2:0], lock_nxt};
      latest_r <= i_slot_count + 1'b1;
    end
  end

  assign stream_age = latest_r - i_llr_count;
  assign o_lock_stream = hist_r[stream_age[HIST_W-1:0]];

`ifndef SYNTHESIS
  // Assertions
  a_restart_at_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart |-> i_slot_start);

  a_fail_at_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fail |-> i_slot_start);

  a_gear_only_cma :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gear_r != '0 |-> state_r == ACQ_CMA);

  a_lock_only_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|lock_r) |-> state_r == ACQ_LOCKED);

  a_history_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_llr_valid |-> stream_age >= symcnt_t'(1) && stream_age < symcnt_t'(ACQ_HIST));

  // Count the slots since the last stage end of a run that was not dropped
  logic [FE_GAP_W:0] fe_since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fe_since_r <= '0;
    end else if (i_step) begin
      if (o_fe_ctl.stage_end && fe_run_nxt) begin
        fe_since_r <= (FE_GAP_W + 1)'(1);
      end else if (!fe_run_nxt || o_fe_ctl.acc || o_fe_ctl.load) begin
        fe_since_r <= '0;
      end else if (fe_since_r != '0) begin
        fe_since_r <= fe_since_r + 1'b1;
      end
    end
  end

  a_fe_gap_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step && !fe_host && fe_since_r != '0 && fe_since_r < (FE_GAP_W + 1)'(CAR_FE_GAP)
      |-> !o_fe_ctl.acc && !o_fe_ctl.load);

  a_fe_load_after_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step && fe_on && !fe_host && fe_since_r == (FE_GAP_W + 1)'(CAR_FE_GAP) |-> o_fe_ctl.load);

  a_fe_load_only_after_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step && o_fe_ctl.load |-> fe_since_r == (FE_GAP_W + 1)'(CAR_FE_GAP));

  a_fe_acc_not_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fe_ctl.acc |-> !fe_done_now);

  a_fe_quiet_until_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fe_on && !fe_done |-> o_fe_ctl.quiet);

  a_fe_off_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !fe_on |-> o_fe_ctl == '0);

  a_fe_stage_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fe_ctl.stage_end |-> o_fe_ctl.acc && o_fe_ctl.block_end);

  a_fe_sag_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_step && i_cfg.carrier.fe_en && state_r == ACQ_CMA && state_nxt == ACQ_SAG |-> fe_done_now);

  a_fe_no_ring_detector :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fe_on |-> !o_fd_mode);

  a_fe_keep_with_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_restart_keep != '0 |-> o_restart);

  // Count the slots of the attempt from SETTLE entry or from the last change of the registers
  cfg_acq_t cfg_seen_r;
  logic [WIDE_W+8:0] attempt_r;
  logic [WIDE_W+8:0] bound;
  logic attempt_state;

  function automatic logic [TIMER_W-1:0] limit_of(input logic [23:0] value);
    return (value[TIMER_W-1:0] == '0) ? TIMER_W'(1) : value[TIMER_W-1:0];
  endfunction

  assign attempt_state = state_r inside {ACQ_SETTLE, ACQ_WHITEN, ACQ_CMA, ACQ_SAG, ACQ_DD};

  always_comb begin
    logic [WIDE_W+8:0] segment;
    segment = (WIDE_W + 9)'(limit_of(i_cfg.acq.t_whiten)) + (WIDE_W + 9)'(limit_of(i_cfg.acq.t_cma))
        + (WIDE_W + 9)'(limit_of(i_cfg.acq.t_sag)) + (WIDE_W + 9)'(limit_of(i_cfg.acq.t_dd));
    bound = (WIDE_W + 9)'(limit_of(i_cfg.acq.t_settle)) +
        (WIDE_W + 9)'(i_cfg.acq.max_restarts + 5'd1) * segment;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      attempt_r  <= '0;
      cfg_seen_r <= i_cfg.acq;
    end else begin
      cfg_seen_r <= i_cfg.acq;
      if (cfg_seen_r != i_cfg.acq) begin
        attempt_r <= '0;
      end else if (i_step) begin
        if (state_nxt == ACQ_SETTLE && state_r != ACQ_SETTLE) begin
          attempt_r <= (WIDE_W + 9)'(1);
        end else if (state_nxt inside {ACQ_SETTLE, ACQ_WHITEN, ACQ_CMA, ACQ_SAG, ACQ_DD}) begin
          attempt_r <= attempt_r + 1'b1;
        end else begin
          attempt_r <= '0;
        end
      end
    end
  end

  a_verdict_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) attempt_state |-> attempt_r <= bound);

  // The state moves only at a step, and a step needs the unit enable
  a_state_between_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_step |=> $stable({state_r, timer_r, restarts_r, list_r, good_r, bad_r, lock_r, seq_on_r, center_r,
                           init_r, gain_r, restart_gain_r, gear_r, hist_r, latest_r, keep_r,
                           fe_run_r, fe_stage_r, fe_count_r, fe_gap_r, fe_done_r}))
  else $error("hd_acq_seq: state changed between steps");
`endif

endmodule
