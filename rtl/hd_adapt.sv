// Tap store and adaptation

module hd_adapt
  import hd_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_test_en,
    input  logic                                                 i_en,
    input  logic       [     NPATH-1:0][NBANK-1:0]               i_bank_en,
    input  cfg_adapt_t                                           i_cfg,
    input  order_t                                               i_order,
    input  eq_mode_e                                             i_mode,
    input  logic                                                 i_track,
    input  logic       [     NPATH-1:0][NBANK-1:0]               i_trim,
    input  ctap_t      [     NPATH-1:0][NBANK-1:0]               i_phase_taps,
    input  logic                                                 i_snap_hold,
    input  logic                                                 i_slot_start,
    input  logic                                                 i_slot_valid,
    input  logic       [           1:0]                          i_slot_phase,
    input  symcnt_t                                              i_slot_count,
    input  cplx_t      [      NPOL-1:0][NBANK-1:0]               i_reg_x,
    input  logic                                                 i_y_valid,
    input  cplx_t      [      NPOL-1:0]                          i_y,
    input  meta_t                                                i_y_meta,
    input  logic                                                 i_err_valid,
    input  cplx_t      [      NPOL-1:0]                          i_err,
    input  meta_t                                                i_err_meta,
    input  logic                                                 i_restart,
    input  logic       [ TAP_IDX_W-1:0]                          i_restart_center,
    input  init_mode_e                                           i_restart_init,
    input  acq_gain_t  [      NPOL-1:0]                          i_restart_gain,
    input  logic                                                 i_tap_we,
    input  logic       [PATH_IDX_W-1:0]                          i_tap_path,
    input  logic       [ TAP_IDX_W-1:0]                          i_tap_idx,
    input  ctap_t                                                i_tap_wdata,
    output ctap_t                                                o_tap_rdata,
    output ctap_t      [     NPATH-1:0][NTAPS-1:0]               o_taps,
    output logic       [     NPATH-1:0][NBANK-1:0][ENERGY_W-1:0] o_bank_energy,
    output logic       [     NPATH-1:0]                          o_sat,
    output logic       [      NPOL-1:0]                          o_sat_err
);

  localparam int PATH_HH = 0;
  localparam int PATH_VV = 3;
  localparam int BLANK_W = $clog2(D_ADAPT + 1);

  // Settings of a slot, sampled in phase 1
  typedef struct packed {
    logic [NPATH-1:0] freeze;
    logic [NPATH-1:0][NBANK-1:0] trim;
    logic snap_hold;
    logic [3:0] leak_shift;
  } slot_set_t;

  // Filter view of the tap store
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;

  // Restart
  logic restart_r;
  logic [TAP_IDX_W-1:0] center_r;
  logic energy_keep_v;
  logic [NPATH-1:0] row_we;
  logic [NPATH-1:0] host_we;
  ctap_t [NPATH-1:0][NTAPS-1:0] init_row;
  logic [NPATH-1:0] init_clip;
  logic [NPATH-1:0] init_sat_r;

  // Slot control
  logic phase0;
  logic phase1;
  logic [BLANK_W-1:0] blank_r;
  logic blanked;
  logic blank_slot_r;
  logic [5:0] decim_r;
  symcnt_t read_count;
  logic read_valid;
  logic read_update;
  logic read_whiten;
  lane_eps_t [NPOL-1:0] read_eps;
  logic update_now;
  logic update_r;
  logic whiten_r;
  eps_digits_t [NPOL-1:0] eps_digits;
  eps_digits_t [NPOL-1:0] eps_digits_r;
  slot_set_t set_now;
  slot_set_t set_r;

  // Update lane pipeline
  lane_x_t [NPOL-1:0][NBANK-1:0] x_r;
  logic signed [NPOL-1:0][NBANK-1:0][ADAPT_LANE_X_W:0] x_diff_r;
  logic s1_vld_r;
  logic [1:0] s1_phase_r;
  logic s2_vld_r;
  logic [1:0] s2_phase_r;
  logic [3:0] s2_leak_r;
  logic s3_vld_r;
  logic [1:0] s3_phase_r;
  logic [3:0] s3_leak_r;
  logic s2_whiten_r;
  logic s3_whiten_r;
  logic s4_vld_r;
  logic [1:0] s4_phase_r;
  slot_set_t set_c1;
  lane_op_e [NPATH-1:0][NBANK-1:0] lane_op;
  logic [NPATH-1:0][NBANK-1:0] lane_sat;
  logic [NPATH-1:0][NBANK-1:0] lane_written;
  logic [NPATH-1:0] sat_slot_r;
  logic [NPATH-1:0] upd_sat_r;

  logic clk_x;
  logic clk_slot;
  logic clk_set;

  // Trimming comes from i_trim with slot timing, mode, centre and initialization from their own ports
  logic unused_inputs;
  assign unused_inputs = ^{i_bank_en, i_cfg.mode, i_cfg.center, i_cfg.init_mode, i_cfg.cma_y,
                           read_count[CNT_W-1:ADAPT_TAG_W],
                           i_y_meta.tag,
                           i_y_meta.count[CNT_W-1:ADAPT_TAG_W], i_err_meta.tag,
                           i_err_meta.count[CNT_W-1:ADAPT_TAG_W]};

  assign o_taps = taps;
  assign phase0 = i_slot_valid & (i_slot_phase == 2'd0);
  assign phase1 = i_slot_valid & (i_slot_phase == 2'd1);

  // Error and step per output
  hd_adapt_err u_err (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_en         (i_en),
      .i_step_whiten(i_cfg.step_whiten),
      .i_step_cma   (i_cfg.step_cma),
      .i_step_sag   (i_cfg.step_sag),
      .i_step_dd    (i_cfg.step_dd),
      .i_step_track (i_cfg.step_track),
      .i_order      (i_order),
      .i_mode       (i_mode),
      .i_track      (i_track),
      .i_slot_valid (i_slot_valid),
      .i_slot_phase (i_slot_phase),
      .i_slot_index (i_slot_count[ADAPT_CTRL_IDX_W-1:0]),
      .i_y_valid    (i_y_valid),
      .i_y          (i_y),
      .i_y_count    (i_y_meta.count[ADAPT_TAG_W-1:0]),
      .i_err_valid  (i_err_valid),
      .i_err        (i_err),
      .i_err_count  (i_err_meta.count[ADAPT_TAG_W-1:0]),
      .i_read_count (read_count[ADAPT_TAG_W-1:0]),
      .o_read_valid (read_valid),
      .o_read_update(read_update),
      .o_read_whiten(read_whiten),
      .o_read_eps   (read_eps),
      .o_sat        (o_sat_err)
  );

  // Read the error of the next slot in phase 3, decide the update slot in phase 0
  assign read_count = i_slot_count - symcnt_t'(D_ADAPT - 1);
  assign blanked = (blank_r != '0) | i_restart;
  assign update_now = ~blanked & (decim_r == '0) & read_valid & read_update;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blank_r      <= BLANK_W'(D_ADAPT);
      blank_slot_r <= 1'b1;
      update_r     <= 1'b0;
      decim_r      <= '0;
    end else if (i_en) begin
      if (phase0) begin
        blank_r      <= i_restart ? BLANK_W'(D_ADAPT) : (blank_r - BLANK_W'(blank_r != '0));
        blank_slot_r <= blanked;
        update_r     <= update_now;
      end
      if (phase1) begin
        if (blank_slot_r || decim_r >= i_cfg.decim_m1) begin
          decim_r <= '0;
        end else begin
          decim_r <= decim_r + 6'd1;
        end
      end
    end
  end

  // Hold the digits of the scaled error for the four phases of an update slot
  hd_clock_gate u_gate_slot (
      .i_clk    (i_clk),
      .i_en     ((i_en & phase0 & update_now) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_slot)
  );

  // Recode the three eps factors of each output for the lanes
  for (genvar p = 0; p < NPOL; p++) begin : g_digits
    logic signed [ADAPT_FACTOR_W-1:0] eps_re;
    logic signed [ADAPT_FACTOR_W-1:0] eps_im;

    assign eps_re = ADAPT_FACTOR_W'(read_eps[p].re);
    assign eps_im = ADAPT_FACTOR_W'(read_eps[p].im);

    hd_booth u_booth_shared (
        .i_factor(eps_re),
        .i_valid (1'b1),
        .o_digits(eps_digits[p].shared)
    );

    hd_booth u_booth_re (
        .i_factor(eps_re + eps_im),
        .i_valid (1'b1),
        .o_digits(eps_digits[p].re_term)
    );

    hd_booth u_booth_im (
        .i_factor(eps_im - eps_re),
        .i_valid (1'b1),
        .o_digits(eps_digits[p].im_term)
    );
  end

  always_ff @(posedge clk_slot) begin
    eps_digits_r <= eps_digits;
    whiten_r     <= read_whiten;
  end

  // Sample the slot settings in phase 1, after a commit at the slot start
  always_comb begin
    set_now.freeze     = NPATH'(i_cfg.freeze);
    set_now.trim       = i_trim;
    set_now.snap_hold  = i_snap_hold;
    set_now.leak_shift = i_cfg.leak_shift;
  end

  hd_clock_gate u_gate_set (
      .i_clk    (i_clk),
      .i_en     ((i_en & phase1) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_set)
  );

  always_ff @(posedge clk_set) begin
    set_r <= set_now;
  end

  // Register the regressor of each phase of an update slot
  hd_clock_gate u_gate_x (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_slot_valid & (phase0 ? update_now : update_r)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_x)
  );

  // Collect the regressor bits below the lane width
  logic unused_x;

  always_comb begin
    unused_x = 1'b0;
    for (int p = 0; p < NPOL; p++) begin
      for (int bank = 0; bank < NBANK; bank++) begin
        unused_x ^= ^{i_reg_x[p][bank].re[SMP_W-ADAPT_LANE_X_W-1:0],
                      i_reg_x[p][bank].im[SMP_W-ADAPT_LANE_X_W-1:0]};
      end
    end
  end

  // Keep the top bits of each regressor part, which rounds it toward minus infinity
  always_ff @(posedge clk_x) begin
    for (int p = 0; p < NPOL; p++) begin
      for (int bank = 0; bank < NBANK; bank++) begin
        lane_x_t x;
        x.re = i_reg_x[p][bank].re[SMP_W-1-:ADAPT_LANE_X_W];
        x.im = i_reg_x[p][bank].im[SMP_W-1-:ADAPT_LANE_X_W];
        x_diff_r[p][bank] <= (ADAPT_LANE_X_W + 1)'(x.re) - (ADAPT_LANE_X_W + 1)'(x.im);
        x_r[p][bank] <= x;
      end
    end
  end

  // Lane pipeline control, one phase per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_vld_r <= 1'b0;
      s2_vld_r <= 1'b0;
      s3_vld_r <= 1'b0;
      s4_vld_r <= 1'b0;
    end else if (i_en) begin
      s1_vld_r <= i_slot_valid & (phase0 ? update_now : update_r);
      s2_vld_r <= s1_vld_r;
      s3_vld_r <= s2_vld_r;
      s4_vld_r <= s3_vld_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      s1_phase_r  <= i_slot_phase;
      s2_phase_r  <= s1_phase_r;
      s2_leak_r   <= set_c1.leak_shift;
      s2_whiten_r <= whiten_r;
      s3_phase_r  <= s2_phase_r;
      s3_leak_r   <= s2_leak_r;
      s3_whiten_r <= s2_whiten_r;
      s4_phase_r  <= s3_phase_r;
    end
  end

  // Phase 0 of a slot meets its settings in the sampling cycle itself
  assign set_c1 = (s1_phase_r == 2'd0) ? set_now : set_r;

  // Operation of each lane on tap 4b+f
  always_comb begin
    for (int path = 0; path < NPATH; path++) begin
      for (int bank = 0; bank < NBANK; bank++) begin
        int   k;
        logic direct;
        k = FOLD * bank + int'(s1_phase_r);
        direct = (path == PATH_HH) || (path == PATH_VV);
        if (!s1_vld_r || set_c1.snap_hold || set_c1.freeze[path]) begin
          lane_op[path][bank] = LANE_NONE;
        end else if (whiten_r && direct && k == int'(center_r)) begin
          lane_op[path][bank] = LANE_NONE;
        end else if (set_c1.trim[path][bank] || (whiten_r && (s1_phase_r[0] ^ center_r[0]))) begin
          lane_op[path][bank] = LANE_ZERO;
        end else begin
          lane_op[path][bank] = LANE_UPDATE;
        end
      end
    end
  end

  hd_adapt_energy u_energy (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_test_en    (i_test_en),
      .i_en         (i_en),
      .i_slot_valid (i_slot_valid),
      .i_slot_phase (i_slot_phase),
      .i_walk       (i_slot_count[ENERGY_WALK_W-1:0]),
      .i_phase_taps (i_phase_taps),
      .o_bank_energy(o_bank_energy),
      .o_keep_v     (energy_keep_v)
  );

  // Restart initialization
  hd_adapt_init u_init (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot_valid    (i_slot_valid),
      .i_slot_phase    (i_slot_phase),
      .i_restart       (i_restart),
      .i_restart_center(i_restart_center),
      .i_restart_init  (i_restart_init),
      .i_restart_gain  (i_restart_gain),
      .i_taps          (taps),
      .i_energy_keep_v (energy_keep_v),
      .o_pending       (restart_r),
      .o_center        (center_r),
      .o_row_we        (row_we),
      .o_rows          (init_row),
      .o_clip          (init_clip)
  );

  // Host write decode
  always_comb begin
    for (int path = 0; path < NPATH; path++) begin
      host_we[path] = i_rst_n & i_tap_we & (int'(i_tap_path) == path);
    end
  end

  // Tap banks with their update lanes
  for (genvar path = 0; path < NPATH; path++) begin : g_path
    localparam int POL_IN = path % 2;
    localparam int POL_OUT = path / 2;

    for (genvar bank = 0; bank < NBANK; bank++) begin : g_bank
      ctap_t [FOLD-1:0] bank_taps;

      hd_adapt_lane u_lane (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_test_en   (i_test_en),
          .i_en        (i_en),
          .i_op        (lane_op[path][bank]),
          .i_phase     (s1_phase_r),
          .i_x         (x_r[POL_IN][bank]),
          .i_x_diff    (x_diff_r[POL_IN][bank]),
          .i_eps_digits(eps_digits_r[POL_OUT]),
          .i_leak_shift(s3_leak_r),
          .i_init_we   (row_we[path]),
          .i_init_taps (init_row[path][FOLD*bank+:FOLD]),
          .i_host_we   (host_we[path] & (int'(i_tap_idx) / FOLD == bank)),
          .i_host_idx  (i_tap_idx[1:0]),
          .i_host_data (i_tap_wdata),
          .o_taps      (bank_taps),
          .o_written   (lane_written[path][bank]),
          .o_sat       (lane_sat[path][bank])
      );

      assign taps[path][FOLD*bank+:FOLD] = bank_taps;
    end
  end

  // Collect update clamps over a slot and pulse once after its last write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_slot_r <= '0;
      upd_sat_r  <= '0;
    end else if (i_en) begin
      for (int path = 0; path < NPATH; path++) begin
        if (s4_vld_r && s4_phase_r == 2'd3) begin
          upd_sat_r[path]  <= sat_slot_r[path] | (|lane_sat[path]);
          sat_slot_r[path] <= 1'b0;
        end else begin
          upd_sat_r[path]  <= 1'b0;
          sat_slot_r[path] <= sat_slot_r[path] | (s4_vld_r & (|lane_sat[path]));
        end
      end
    end
  end

  // Saturation of a negated tap, one cycle after the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_sat_r <= '0;
    end else begin
      init_sat_r <= row_we & init_clip;
    end
  end

  assign o_sat = init_sat_r | upd_sat_r;

  // Host read
  always_ff @(posedge i_clk) begin
    if (int'(i_tap_path) < NPATH) begin
      o_tap_rdata <= taps[int'(i_tap_path)][i_tap_idx];
    end else begin
      o_tap_rdata <= '0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_restart_at_slot_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_restart |-> i_slot_start && !restart_r);

  a_init_last_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |row_we |-> i_slot_valid && i_slot_phase == 2'd3);

  a_slot_start_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_start |-> phase0);

  // Every unblanked slot finds the error of its symbol in time
  a_error_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && phase0 && !blanked |-> read_valid);

  // No update write meets a restart write
  a_update_not_in_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |row_we |-> !(|lane_written));

  // The reference taps keep their value in every cycle that writes a whitening update
  ctap_t [1:0] reference_seen_r;
  ctap_t [1:0] reference_now;
  logic whiten_write_r;
  logic reference_host_r;

  always_comb begin
    reference_now[0] = taps[PATH_HH][center_r];
    reference_now[1] = taps[NPATH-1][center_r];
  end

  always_ff @(posedge i_clk) begin
    reference_seen_r <= reference_now;
    whiten_write_r   <= s3_vld_r & s3_whiten_r;
    reference_host_r <= (|row_we) | (i_tap_we & (i_tap_idx == center_r));
  end

  a_whiten_reference_fixed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      whiten_write_r && !reference_host_r |-> reference_now == reference_seen_r);

  // A path frozen in two slots in a row sees no update writes
  logic [NPATH-1:0] frozen_seen_r;

  always_ff @(posedge i_clk) begin
    if (phase1) begin
      frozen_seen_r <= set_r.freeze;
    end
  end

  for (genvar path = 0; path < NPATH; path++) begin : g_freeze_check
    a_frozen_path_static :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        set_r.freeze[path] && frozen_seen_r[path] |-> !(|lane_written[path]));
  end

  // Update slots are a multiple of the decimation apart while the setting holds
  int slots_since;
  logic decim_same;
  logic [5:0] decim_seen;
  logic update_seen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_since <= 0;
      decim_same  <= 1'b0;
      update_seen <= 1'b0;
    end else if (i_en && phase1) begin
      decim_seen <= i_cfg.decim_m1;
      if (blank_slot_r) begin
        update_seen <= 1'b0;
      end else if (update_r) begin
        slots_since <= 1;
        update_seen <= 1'b1;
        decim_same  <= 1'b1;
      end else begin
        slots_since <= slots_since + 1;
        decim_same  <= decim_same & (i_cfg.decim_m1 == decim_seen);
      end
    end
  end

  a_update_decimated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && phase1 && update_r && update_seen && decim_same && i_cfg.decim_m1 == decim_seen
      |-> slots_since % (int'(decim_seen) + 1) == 0);

  // The source of a symbol reaches the engine before phase 1 of a later slot replaces its controls
  logic [ADAPT_CTRL_DEPTH-1:0][7:0] ctrl_count_r;

  always_ff @(posedge i_clk) begin
    if (i_en && phase1) begin
      ctrl_count_r[i_slot_count[ADAPT_CTRL_IDX_W-1:0]] <= i_slot_count[7:0];
    end
  end

  a_source_in_its_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_en && i_y_valid |-> ctrl_count_r[i_y_meta.count[ADAPT_CTRL_IDX_W-1:0]] == i_y_meta.count[7:0]);
`endif

endmodule
