// Sequencer verdict bound proof

module hd_acq_bound_wrap
  import hd_pkg::*;
#(
    parameter int TIMER_W   = 3,
    parameter int RESTART_W = 2,
    parameter bit CFG_FIXED = 1'b1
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
    input logic [NPOL-1:0] any_good,
    input logic [NPOL-1:0] any_bad,
    input logic any_singular,
    input logic any_seq_en,
    input logic any_auto_retry,
    input logic [3:0] any_max_restarts,
    input logic [1:0] any_lock_windows,
    input logic [1:0] any_loss_windows,
    input logic [5:0][TIMER_W-1:0] any_limit,
    input logic any_cfg_load
);

  localparam int COUNT_W = 12;

  // Register the free inputs like a synchronous driver
  logic rst_n = 1'b0;
  logic started = 1'b0;
  logic [1:0] phase_r;
  logic slot_valid_r;

  always_ff @(posedge clk) begin
    rst_n   <= 1'b1;
    started <= rst_n;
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
  end

  logic step;
  logic slot_start;

  assign step = slot_valid_r && phase_r == 2'd3;
  assign slot_start = slot_valid_r && phase_r == 2'd0;

  eq_mode_e eq_mode;
  logic track;
  logic fd_mode;
  logic restart;
  logic [TAP_IDX_W-1:0] restart_center;
  init_mode_e restart_init;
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
      .i_good          (any_good),
      .i_bad           (any_bad),
      .i_singular      (any_singular),
      .i_llr_valid     (1'b0),
      .i_llr_count     ('0),
      .o_eq_mode       (eq_mode),
      .o_track         (track),
      .o_fd_mode       (fd_mode),
      .o_restart       (restart),
      .o_restart_center(restart_center),
      .o_restart_init  (restart_init),
      .o_lock          (lock),
      .o_lock_stream   (lock_stream),
      .o_state         (state),
      .o_restarts      (restarts),
      .o_fail          (fail)
  );

  // Compute the bound, with a limit of 0 taken as 1
  function automatic logic [COUNT_W-1:0] limit(input logic [23:0] value);
    return (value[TIMER_W-1:0] == '0) ? COUNT_W'(1) : COUNT_W'(value[TIMER_W-1:0]);
  endfunction

  logic [COUNT_W-1:0] segment;
  logic [COUNT_W-1:0] bound;

  assign segment = limit(
      cfg.acq.t_whiten
  ) + limit(
      cfg.acq.t_cma
  ) + limit(
      cfg.acq.t_sag
  ) + limit(
      cfg.acq.t_dd
  );
  assign bound = limit(cfg.acq.t_settle) + COUNT_W'(cfg.acq.max_restarts + 5'd1) * segment;

  // Count the slots of an attempt from its first SETTLE slot or from the last change of the set
  acq_state_e state_seen_r;
  logic [COUNT_W-1:0] attempt_r;
  logic [COUNT_W-1:0] bound_r;
  logic attempt_seen_r;
  logic in_attempt;
  logic cfg_changed_r;

  assign in_attempt = state inside {ACQ_SETTLE, ACQ_WHITEN, ACQ_CMA, ACQ_SAG, ACQ_DD};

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
        cfg_changed_r  <= 1'b0;
        if (cfg_changed_r || !in_attempt) begin
          attempt_r <= '0;
        end else if (state == ACQ_SETTLE && state_seen_r != ACQ_SETTLE) begin
          attempt_r <= COUNT_W'(1);
        end else begin
          attempt_r <= attempt_r + 1'b1;
        end
      end
    end
  end

  p_verdict_bound :
  assert property (@(posedge clk) !started || !attempt_seen_r || attempt_r <= bound_r);

  // Reach a verdict of each kind
  c_locked :
  cover property (@(posedge clk) started && state == ACQ_LOCKED);

  c_fail :
  cover property (@(posedge clk) started && fail);

  p_restart_at_slot_start :
  assert property (@(posedge clk) !started || !restart || slot_start);

endmodule
