// Sequencer verdict bound proof

module hd_acq_bound_wrap
  import hd_pkg::*;
#(
    parameter int TIMER_W   = 3,
    parameter int RESTART_W = 4,
    parameter bit CFG_FIXED = 1'b0
) (
    input logic clk,
    input logic any_run,
    input logic any_idle,
    input logic any_host_restart,
    input logic any_gap,
    input logic any_due,
    input logic [3:0] any_window_len,
    input logic [NPOL-1:0] any_open,
    input logic [NPOL-1:0] any_ring,
    input logic [NPOL-1:0] any_line,
    input logic [ACQ_GEARS-2:0][NPOL-1:0] any_calm,
    input logic any_gear_en,
    input acq_gain_t [NPOL-1:0] any_gain,
    input logic [NPOL-1:0] any_good,
    input logic [NPOL-1:0] any_bad,
    input logic [NPOL-1:0] any_high,
    input logic [NPOL-1:0] any_loss,
    input logic any_singular,
    input logic any_seq_en,
    input logic any_auto_retry,
    input logic [3:0] any_max_restarts,
    input logic [1:0] any_lock_windows,
    input logic [1:0] any_loss_windows,
    input logic [5:0][TIMER_W-1:0] any_limit,
    input logic any_fe_en,
    input logic [1:0] any_fe_last,
    input logic [TIMER_W-1:0] any_fe_start,
    input car_fe_stage_t [CAR_FE_STAGES-1:0] any_fe_stage,
    input logic any_cfg_load
);

  localparam int COUNT_W = TIMER_W + 8;

  // Register the free inputs like a synchronous driver
  logic rst_n = 1'b0;
  logic [1:0] phase_r;
  logic slot_valid_r;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (!rst_n) begin
      phase_r      <= '0;
      slot_valid_r <= 1'b0;
    end else if (slot_valid_r) begin
      phase_r      <= phase_r + 2'd1;
      slot_valid_r <= phase_r != 2'd3;
    end else begin
      slot_valid_r <= !any_gap;
      phase_r      <= '0;
    end
  end

  // Change the committed set only between slots, or never when it is fixed
  logic seq_en_r;
  logic auto_retry_r;
  logic [RESTART_W-1:0] max_restarts_r;
  logic [1:0] lock_windows_r;
  logic [1:0] loss_windows_r;
  logic [5:0][TIMER_W-1:0] limit_r;
  logic gear_en_r;
  logic fe_en_r;
  logic [1:0] fe_last_r;
  logic [TIMER_W-1:0] fe_start_r;
  car_fe_stage_t [CAR_FE_STAGES-1:0] fe_stage_r;
  logic cfg_load;
  cfg_t cfg;

  assign cfg_load = !rst_n || (!CFG_FIXED && any_cfg_load && !slot_valid_r);

  always_ff @(posedge clk) begin
    if (cfg_load) begin
      seq_en_r       <= any_seq_en;
      auto_retry_r   <= any_auto_retry;
      max_restarts_r <= any_max_restarts[RESTART_W-1:0];
      lock_windows_r <= any_lock_windows;
      loss_windows_r <= any_loss_windows;
      limit_r        <= any_limit;
      gear_en_r      <= any_gear_en;
      fe_en_r        <= any_fe_en;
      fe_last_r      <= any_fe_last;
      fe_start_r     <= any_fe_start;
      fe_stage_r     <= any_fe_stage;
    end
  end

  always_comb begin
    cfg                  = '0;
    cfg.acq.seq_en       = seq_en_r;
    cfg.acq.auto_retry   = auto_retry_r;
    cfg.acq.max_restarts = 4'(max_restarts_r);
    cfg.acq.lock_windows = 4'(lock_windows_r);
    cfg.acq.loss_windows = 4'(loss_windows_r);
    cfg.acq.t_settle     = 24'(limit_r[0]);
    cfg.acq.t_whiten     = 24'(limit_r[1]);
    cfg.acq.t_cma        = 24'(limit_r[2]);
    cfg.acq.t_sag        = 24'(limit_r[3]);
    cfg.acq.t_dd         = 24'(limit_r[4]);
    cfg.acq.t_holdoff    = 24'(limit_r[5]);
    cfg.acq.gear_en      = gear_en_r;
    cfg.carrier.fe_en    = fe_en_r;
    cfg.carrier.fe_last  = fe_last_r;
    cfg.carrier.fe_start = 16'(fe_start_r);
    cfg.carrier.fe_stage = fe_stage_r;
  end

  logic step;
  logic slot_start;
  logic in_slot;

  assign step = slot_valid_r && phase_r == 2'd3;
  assign slot_start = slot_valid_r && phase_r == 2'd0;
  assign in_slot = slot_valid_r && phase_r != 2'd0;

  eq_mode_e eq_mode;
  logic track;
  logic fd_mode;
  step_t step_cma;
  car_set_e car_set;
  car_fe_ctl_t fe_ctl;
  logic restart;
  logic [NPOL-1:0] restart_keep;
  logic [TAP_IDX_W-1:0] restart_center;
  init_mode_e restart_init;
  acq_gain_t [NPOL-1:0] restart_gain;
  logic [NPOL-1:0] lock;
  logic [NPOL-1:0] lock_stream;
  acq_state_e state;
  logic [ACQ_COUNT_W-1:0] restarts;
  logic fail;

  hd_acq_seq #(
      .TIMER_W(TIMER_W)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_run           (any_run),
      .i_idle          (any_idle),
      .i_host_restart  (any_host_restart && slot_start),
      .i_slot_start    (slot_start),
      .i_step          (step),
      .i_slot_count    ('0),
      .i_due           (any_due),
      .i_window_len    (32'(any_window_len)),
      .i_open          (any_open),
      .i_ring          (any_ring),
      .i_line          (any_line),
      .i_calm          (any_calm),
      .i_gain          (any_gain),
      .i_good          (any_good),
      .i_bad           (any_bad),
      .i_high          (any_high),
      .i_loss          (any_loss),
      .i_singular      (any_singular),
      .i_llr_valid     (1'b0),
      .i_llr_count     ('0),
      .o_eq_mode       (eq_mode),
      .o_track         (track),
      .o_fd_mode       (fd_mode),
      .o_step_cma      (step_cma),
      .o_car_set       (car_set),
      .o_fe_ctl        (fe_ctl),
      .o_restart       (restart),
      .o_restart_keep  (restart_keep),
      .o_restart_center(restart_center),
      .o_restart_init  (restart_init),
      .o_restart_gain  (restart_gain),
      .o_lock          (lock),
      .o_lock_stream   (lock_stream),
      .o_state         (state),
      .o_restarts      (restarts),
      .o_fail          (fail)
  );

  // Take a limit of 0 as 1
  function automatic logic [COUNT_W-1:0] limit(input logic [23:0] value);
    return (value[TIMER_W-1:0] == '0) ? COUNT_W'(1) : COUNT_W'(value[TIMER_W-1:0]);
  endfunction

  // Compute the bound of the committed set
  logic [COUNT_W-1:0] segment;
  logic [COUNT_W-1:0] bound;
  logic [16:0][COUNT_W-1:0] segments;

  assign segment = limit(
      cfg.acq.t_whiten
  ) + limit(
      cfg.acq.t_cma
  ) + limit(
      cfg.acq.t_sag
  ) + limit(
      cfg.acq.t_dd
  );

  // Build the multiples of a segment by repeated addition, so the induction needs no multiplier
  always_comb begin
    segments[0] = '0;
    for (int k = 1; k <= 16; k++) begin
      segments[k] = segments[k-1] + segment;
    end
  end

  assign bound = limit(cfg.acq.t_settle) + segments[cfg.acq.max_restarts+5'd1];

  // Count the slots of an attempt from its first SETTLE slot or from the first slot after a change
  acq_state_e state_seen_r;
  logic [COUNT_W-1:0] attempt_r;
  logic [COUNT_W-1:0] attempt_nxt;
  logic [COUNT_W-1:0] bound_r;
  logic attempt_seen_r;
  logic in_attempt;
  logic cfg_changed_r;

  assign in_attempt = state inside {ACQ_SETTLE, ACQ_WHITEN, ACQ_CMA, ACQ_SAG, ACQ_DD};

  always_comb begin
    if (!in_attempt) begin
      attempt_nxt = '0;
    end else if (cfg_changed_r || (state == ACQ_SETTLE && state_seen_r != ACQ_SETTLE)) begin
      attempt_nxt = COUNT_W'(1);
    end else begin
      attempt_nxt = attempt_r + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_seen_r   <= ACQ_IDLE;
      attempt_r      <= '0;
      bound_r        <= '0;
      attempt_seen_r <= 1'b0;
      cfg_changed_r  <= 1'b0;
    end else begin
      if (cfg_load) begin
        cfg_changed_r <= 1'b1;
      end
      if (slot_start) begin
        state_seen_r   <= state;
        bound_r        <= bound;
        attempt_seen_r <= in_attempt;
        attempt_r      <= attempt_nxt;
        cfg_changed_r  <= 1'b0;
      end
    end
  end

  p_verdict_bound :
  assert property (@(posedge clk) !rst_n || !attempt_seen_r || attempt_r <= bound_r);

  p_restart_at_slot_start :
  assert property (@(posedge clk) !rst_n || !restart || slot_start);

  // Bound the slots left in the attempt from the state, its timer and the restarts used
  logic [COUNT_W-1:0] state_limit;
  logic [COUNT_W-1:0] timer;
  logic [COUNT_W-1:0] state_left;
  logic [COUNT_W-1:0] segment_left;
  logic [COUNT_W-1:0] restarts_left;
  logic [COUNT_W-1:0] attempt_left;
  logic [COUNT_W-1:0] attempt_now;

  assign timer = COUNT_W'(u_dut.timer_r);

  always_comb begin
    case (state)
      ACQ_SETTLE: begin
        state_limit  = limit(cfg.acq.t_settle);
        segment_left = segment;
      end
      ACQ_WHITEN: begin
        state_limit  = limit(cfg.acq.t_whiten);
        segment_left = limit(cfg.acq.t_cma) + limit(cfg.acq.t_sag) + limit(cfg.acq.t_dd);
      end
      ACQ_CMA: begin
        state_limit  = limit(cfg.acq.t_cma);
        segment_left = limit(cfg.acq.t_sag) + limit(cfg.acq.t_dd);
      end
      ACQ_SAG: begin
        state_limit  = limit(cfg.acq.t_sag);
        segment_left = limit(cfg.acq.t_dd);
      end
      default: begin
        state_limit  = limit(cfg.acq.t_dd);
        segment_left = '0;
      end
    endcase
  end

  assign state_left = (timer >= state_limit) ? COUNT_W'(1) : state_limit - timer + 1'b1;
  assign restarts_left = (restarts >= cfg.acq.max_restarts) ? '0 :
      COUNT_W'(cfg.acq.max_restarts - restarts);
  assign attempt_left = state_left + segment_left + segments[restarts_left[4:0]];

  // Take the count of the coming slot start, or of the current slot inside a slot
  assign attempt_now = in_slot ? attempt_r : attempt_nxt;

  // Invariants for induction
  p_timer_nonzero :
  assert property (@(posedge clk) !rst_n || u_dut.timer_r != '0);

  p_state_seen :
  assert property (@(posedge clk) !rst_n || !in_slot || state_seen_r == state);

  p_bound_seen :
  assert property (@(posedge clk) !rst_n || !in_slot || bound_r == bound);

  p_attempt_seen :
  assert property (@(posedge clk) !rst_n || !in_slot || attempt_seen_r == in_attempt);

  p_attempt_clear :
  assert property (@(posedge clk) !rst_n || attempt_seen_r || attempt_r == '0);

  p_attempt_left :
  assert property (@(posedge clk) !rst_n || !in_attempt ||
      (COUNT_W + 1)'(attempt_now) + (COUNT_W + 1)'(attempt_left) <= (COUNT_W + 1)'(bound) + 1'b1);

  // Reach a verdict of each kind
  c_locked :
  cover property (@(posedge clk) rst_n && state == ACQ_LOCKED);

  c_fail :
  cover property (@(posedge clk) rst_n && fail);

  c_restart_fail :
  cover property (@(posedge clk) rst_n && fail && max_restarts_r != '0);

endmodule
