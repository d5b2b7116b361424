// Acquisition sequencer

module hd_acq
  import hd_pkg::*;
#(
    parameter int TIMER_W = 24
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_test_en,
    input  logic                                           i_en,
    input  cfg_t                                           i_cfg,
    input  logic                                           i_run,
    input  logic                                           i_idle,
    input  logic                                           i_host_restart,
    input  logic                                           i_slot_start,
    input  logic                                           i_slot_valid,
    input  logic       [            1:0]                   i_slot_phase,
    input  symcnt_t                                        i_slot_count,
    input  ctap_t      [      NPATH-1:0][       NTAPS-1:0] i_taps,
    input  logic                                           i_eq_valid,
    input  cplx_t      [       NPOL-1:0]                   i_eq_y,
    input  meta_t                                          i_eq_meta,
    input  logic                                           i_dec_valid,
    input  cplx_t      [       NPOL-1:0]                   i_dec_err,
    input  meta_t                                          i_dec_meta,
    input  logic                                           i_llr_valid,
    input  meta_t                                          i_llr_meta,
    input  logic                                           i_dfe_valid,
    input  symcnt_t                                        i_dfe_count,
    input  logic       [       NPOL-1:0]                   i_guard_loss,
    output eq_mode_e                                       o_eq_mode,
    output logic                                           o_track,
    output logic                                           o_fd_mode,
    output step_t                                          o_step_cma,
    output car_set_e                                       o_car_set,
    output car_fe_ctl_t                                    o_fe_ctl,
    output logic                                           o_restart,
    output logic       [       NPOL-1:0]                   o_restart_keep,
    output logic       [  TAP_IDX_W-1:0]                   o_restart_center,
    output init_mode_e                                     o_restart_init,
    output acq_gain_t  [       NPOL-1:0]                   o_restart_gain,
    output logic       [       NPOL-1:0]                   o_lock,
    output logic       [       NPOL-1:0]                   o_lock_stream,
    output logic       [       NPOL-1:0][ACQ_METRIC_W-1:0] o_mse,
    output logic                                           o_mse_valid,
    output logic       [       NPOL-1:0][ACQ_METRIC_W-1:0] o_disp,
    output acq_state_e                                     o_state,
    output logic       [ACQ_COUNT_W-1:0]                   o_restarts,
    output logic                                           o_fail,
    output logic       [       NPOL-1:0]                   o_sat
);

  localparam int POL_W = $clog2(NPOL + 1);
  localparam int WIDE_W = 32;

  // Form the terms of the equalizer output
  logic term_valid;
  logic [POL_W-1:0] term_pol;
  meta_t term_meta;
  order_t term_order;
  logic [ACQ_TERM_W-1:0] term_pow;
  logic [ACQ_METRIC_W-1:0] term_kurt;
  logic [ACQ_METRIC_W-1:0] term_disp;
  logic signed [ACQ_CORR_W-1:0] term_cr;
  logic signed [ACQ_CORR_W-1:0] term_ci;
  logic term_sat;

  hd_acq_terms u_terms (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_order  (i_cfg.slicer.order),
      .i_valid  (i_eq_valid),
      .i_y      (i_eq_y),
      .i_meta   (i_eq_meta),
      .o_valid  (term_valid),
      .o_pol    (term_pol),
      .o_meta   (term_meta),
      .o_order  (term_order),
      .o_pow    (term_pow),
      .o_kurt   (term_kurt),
      .o_disp   (term_disp),
      .o_cr     (term_cr),
      .o_ci     (term_ci),
      .o_sat    (term_sat)
  );

  // Average the equalizer output terms
  logic avg_done;
  symcnt_t avg_count;
  logic [3:0] avg_k;
  order_t avg_order;
  logic [23:0] avg_disp_open;
  logic [15:0] avg_kurt_frac;
  logic [15:0] avg_line_frac;
  logic [ACQ_GEARS-2:0][23:0] avg_disp_gear;
  logic [NPOL-1:0][ACQ_TERM_W-1:0] avg_pow;
  logic [NPOL-1:0][ACQ_METRIC_W-1:0] avg_kurt;
  logic [NPOL-1:0][ACQ_METRIC_W-1:0] avg_disp;
  logic signed [NPOL-1:0][ACQ_CORR_W-1:0] avg_cr;
  logic signed [NPOL-1:0][ACQ_CORR_W-1:0] avg_ci;

  hd_acq_avg u_avg (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_en  (i_test_en),
      .i_en       (i_en),
      .i_cfg      (i_cfg.acq),
      .i_valid    (term_valid),
      .i_pol      (term_pol),
      .i_meta     (term_meta),
      .i_order    (term_order),
      .i_pow      (term_pow),
      .i_kurt     (term_kurt),
      .i_disp     (term_disp),
      .i_cr       (term_cr),
      .i_ci       (term_ci),
      .o_done     (avg_done),
      .o_count    (avg_count),
      .o_k        (avg_k),
      .o_order    (avg_order),
      .o_disp_open(avg_disp_open),
      .o_kurt_frac(avg_kurt_frac),
      .o_line_frac(avg_line_frac),
      .o_disp_gear(avg_disp_gear),
      .o_pow      (avg_pow),
      .o_kurt     (avg_kurt),
      .o_disp     (avg_disp),
      .o_cr       (avg_cr),
      .o_ci       (avg_ci)
  );

  assign o_disp = avg_disp;

  // Compare the equalizer windows
  logic cmp_valid;
  symcnt_t cmp_count;
  logic [3:0] cmp_k;
  logic [NPOL-1:0] cmp_open;
  logic [NPOL-1:0] cmp_ring;
  logic [NPOL-1:0] cmp_line;
  logic [ACQ_GEARS-2:0][NPOL-1:0] cmp_calm;
  acq_gain_t [NPOL-1:0] cmp_gain;

  hd_acq_cmp u_cmp (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_en  (i_test_en),
      .i_en       (i_en),
      .i_start    (avg_done),
      .i_count    (avg_count),
      .i_k        (avg_k),
      .i_order    (avg_order),
      .i_disp_open(avg_disp_open),
      .i_kurt_frac(avg_kurt_frac),
      .i_line_frac(avg_line_frac),
      .i_disp_gear(avg_disp_gear),
      .i_pow      (avg_pow),
      .i_kurt     (avg_kurt),
      .i_disp     (avg_disp),
      .i_cr       (avg_cr),
      .i_ci       (avg_ci),
      .o_valid    (cmp_valid),
      .o_count    (cmp_count),
      .o_k        (cmp_k),
      .o_open     (cmp_open),
      .o_ring     (cmp_ring),
      .o_line     (cmp_line),
      .o_calm     (cmp_calm),
      .o_gain     (cmp_gain)
  );

  // Average the slicer error
  logic mse_valid;
  symcnt_t mse_count;
  logic [NPOL-1:0] mse_good;
  logic [NPOL-1:0] mse_bad;
  logic [NPOL-1:0] mse_high;
  logic [NPOL-1:0] mse_sat;

  hd_acq_mse u_mse (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_cfg    (i_cfg.acq),
      .i_order  (i_cfg.slicer.order),
      .i_valid  (i_dec_valid),
      .i_err    (i_dec_err),
      .i_meta   (i_dec_meta),
      .o_valid  (mse_valid),
      .o_count  (mse_count),
      .o_mse    (o_mse),
      .o_good   (mse_good),
      .o_bad    (mse_bad),
      .o_high   (mse_high),
      .o_sat    (mse_sat)
  );

  assign o_mse_valid = mse_valid;

  // Keep the guard's loss request of every symbol until the step that takes it
  // The section pulses the request after symbol m in the cycle after m leaves it. The step of slot n
  // takes the request of symbol n - ACQ_DELAY, like the window results.
  localparam int LOSS_DEPTH = 2 * ACQ_DELAY;
  localparam int LOSS_IDX_W = $clog2(LOSS_DEPTH);

  logic [LOSS_DEPTH-1:0][NPOL-1:0] loss_hist_r;
  logic loss_valid_r;
  logic [LOSS_IDX_W-1:0] loss_wr_idx_r;
  logic [LOSS_IDX_W-1:0] loss_rd_idx;
  logic [NPOL-1:0] loss_r;

  assign loss_rd_idx = LOSS_IDX_W'(i_slot_count - symcnt_t'(ACQ_DELAY));

  // The history is addressed by the low bits of the count
  logic unused_count;
  assign unused_count = ^i_dfe_count[CNT_W-1:LOSS_IDX_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_hist_r   <= '0;
      loss_valid_r  <= 1'b0;
      loss_wr_idx_r <= '0;
      loss_r        <= '0;
    end else if (i_en) begin
      loss_valid_r  <= i_dfe_valid;
      loss_wr_idx_r <= LOSS_IDX_W'(i_dfe_count);
      if (loss_valid_r) begin
        loss_hist_r[loss_wr_idx_r] <= i_guard_loss;
      end
      if (i_slot_valid && i_slot_phase == 2'd2) begin
        loss_r <= loss_hist_r[loss_rd_idx];
      end
    end
  end

  // Check the butterfly determinant, large build only
  logic det_valid;
  symcnt_t det_count;
  logic det_singular;
  logic [NPOL-1:0] det_sat;

  if (BUILD_SMALL) begin : g_no_det
    assign det_valid = 1'b0;
    assign det_count = '0;
    assign det_singular = 1'b0;
    assign det_sat = '0;

    logic unused_taps;
    assign unused_taps = ^i_taps;
  end else begin : g_det
    hd_acq_det u_det (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_test_en   (i_test_en),
        .i_en        (i_en),
        .i_cfg       (i_cfg.acq),
        .i_slot_valid(i_slot_valid),
        .i_slot_phase(i_slot_phase),
        .i_slot_count(i_slot_count),
        .i_taps      (i_taps),
        .o_valid     (det_valid),
        .o_count     (det_count),
        .o_singular  (det_singular),
        .o_sat       (det_sat)
    );
  end

  // Merge the saturation events of each polarization
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sat <= '0;
    end else begin
      for (int p = 0; p < NPOL; p++) begin
        o_sat[p] <= (term_valid && term_sat && term_pol == POL_W'(p)) || mse_sat[p] || det_sat[p];
      end
    end
  end

  // Hold the window results until their step
  symcnt_t eq_count_r;
  logic [3:0] eq_k_r;
  logic eq_have_r;
  logic [NPOL-1:0] open_r;
  logic [NPOL-1:0] ring_r;
  logic [NPOL-1:0] line_r;
  logic [ACQ_GEARS-2:0][NPOL-1:0] calm_r;
  acq_gain_t [NPOL-1:0] gain_r;
  symcnt_t mse_count_r;
  logic mse_have_r;
  logic [NPOL-1:0] good_win_r;
  logic [NPOL-1:0] bad_win_r;
  logic [NPOL-1:0] high_win_r;
  symcnt_t det_count_r;
  logic det_have_r;
  logic singular_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_count_r  <= '0;
      eq_k_r      <= '0;
      eq_have_r   <= 1'b0;
      open_r      <= '0;
      ring_r      <= '0;
      line_r      <= '0;
      calm_r      <= '0;
      gain_r      <= {NPOL{ACQ_GAIN_ONE}};
      mse_count_r <= '0;
      mse_have_r  <= 1'b0;
      good_win_r  <= '0;
      bad_win_r   <= '0;
      high_win_r  <= '0;
      det_count_r <= '0;
      det_have_r  <= 1'b0;
      singular_r  <= 1'b0;
    end else begin
      if (cmp_valid) begin
        eq_count_r <= cmp_count;
        eq_k_r     <= cmp_k;
        eq_have_r  <= 1'b1;
        open_r     <= cmp_open;
        ring_r     <= cmp_ring;
        line_r     <= cmp_line;
        calm_r     <= cmp_calm;
        gain_r     <= cmp_gain;
      end
      if (mse_valid) begin
        mse_count_r <= mse_count;
        mse_have_r  <= 1'b1;
        good_win_r  <= mse_good;
        bad_win_r   <= mse_bad;
        high_win_r  <= mse_high;
      end
      if (det_valid) begin
        det_count_r <= det_count;
        det_have_r  <= 1'b1;
        singular_r  <= det_singular;
      end
    end
  end

  // Find the window due at the step, one cycle ahead
  logic due_r;
  logic [WIDE_W-1:0] window_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_r        <= 1'b0;
      window_len_r <= '0;
    end else if (i_slot_valid && i_slot_phase == 2'd2) begin
      due_r        <= eq_have_r && (i_slot_count - eq_count_r) == symcnt_t'(ACQ_DELAY);
      window_len_r <= (WIDE_W'(1) << eq_k_r) + WIDE_W'(ACQ_DELAY);
    end
  end

  // Step the state machine
  logic step;

  assign step = i_en && i_slot_valid && i_slot_phase == 2'd3;

  hd_acq_seq #(
      .TIMER_W(TIMER_W)
  ) u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (i_cfg),
      .i_run           (i_run),
      .i_idle          (i_idle),
      .i_host_restart  (i_host_restart),
      .i_slot_start    (i_slot_start),
      .i_step          (step),
      .i_slot_count    (i_slot_count),
      .i_due           (due_r),
      .i_window_len    (window_len_r),
      .i_open          (open_r),
      .i_ring          (ring_r),
      .i_line          (line_r),
      .i_calm          (calm_r),
      .i_gain          (gain_r),
      .i_good          (good_win_r),
      .i_bad           (bad_win_r),
      .i_high          (high_win_r),
      .i_loss          (loss_r),
      .i_singular      (singular_r),
      .i_llr_valid     (i_llr_valid),
      .i_llr_count     (i_llr_meta.count),
      .o_eq_mode       (o_eq_mode),
      .o_track         (o_track),
      .o_fd_mode       (o_fd_mode),
      .o_step_cma      (o_step_cma),
      .o_car_set       (o_car_set),
      .o_fe_ctl        (o_fe_ctl),
      .o_restart       (o_restart),
      .o_restart_keep  (o_restart_keep),
      .o_restart_center(o_restart_center),
      .o_restart_init  (o_restart_init),
      .o_restart_gain  (o_restart_gain),
      .o_lock          (o_lock),
      .o_lock_stream   (o_lock_stream),
      .o_state         (o_state),
      .o_restarts      (o_restarts),
      .o_fail          (o_fail)
  );

`ifndef SYNTHESIS
  // Assertions
  a_mse_window_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      due_r && step |-> mse_have_r && mse_count_r == eq_count_r);

  // The section pulses a loss request only in the cycle after one of its symbols
  a_loss_after_symbol :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |i_guard_loss |-> loss_valid_r);

  a_det_window_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      due_r && step && !BUILD_SMALL |-> det_have_r && det_count_r == eq_count_r);


  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_en |=> $stable({eq_count_r, eq_k_r, eq_have_r, open_r, ring_r, line_r, calm_r, gain_r,
                         mse_count_r, mse_have_r, good_win_r, bad_win_r, high_win_r, loss_hist_r,
                         loss_valid_r, loss_wr_idx_r, loss_r, det_count_r, det_have_r, singular_r,
                         due_r, window_len_r}))
  else $error("hd_acq: window state changed with the unit enable low");

  a_step_needs_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step |-> i_en);
`endif

endmodule
