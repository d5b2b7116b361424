// Tap store and adaptation

module hd_adapt
  import hd_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_test_en,
    input  logic                                   i_en,
    input  logic       [     NPATH-1:0][NBANK-1:0] i_bank_en,
    input  cfg_adapt_t                             i_cfg,
    input  logic                                   i_slot_start,
    input  logic                                   i_slot_valid,
    input  logic       [           1:0]            i_slot_phase,
    input  cplx_t      [      NPOL-1:0][NBANK-1:0] i_reg_x,
    input  logic                                   i_err_valid,
    input  cplx_t      [      NPOL-1:0]            i_err,
    input  meta_t                                  i_err_meta,
    input  logic                                   i_restart,
    input  logic                                   i_tap_we,
    input  logic       [PATH_IDX_W-1:0]            i_tap_path,
    input  logic       [ TAP_IDX_W-1:0]            i_tap_idx,
    input  ctap_t                                  i_tap_wdata,
    output ctap_t                                  o_tap_rdata,
    output ctap_t      [     NPATH-1:0][NTAPS-1:0] o_taps,
    output logic       [     NPATH-1:0]            o_sat
);

  localparam int EXTRA_W = TAP_ACC_W - TAP_W;
  localparam int PATH_HH = 0;
  localparam int PATH_HV = 1;
  localparam int PATH_VH = 2;
  localparam int PATH_VV = 3;
  localparam tap_t TAP_ONE = tap_t'(2 ** TAP_FRAC);

  typedef logic signed [TAP_ACC_W-1:0] tap_acc_t;

  // Inputs of the adaptation modes, not read by the tap store itself
  // verilator lint_off UNUSEDSIGNAL
  logic [2:0] unused_adapt_inputs;
  assign unused_adapt_inputs[0] = ^i_reg_x;
  assign unused_adapt_inputs[1] = ^{i_bank_en, i_err_valid, i_err, i_err_meta, i_slot_start};
  assign unused_adapt_inputs[2] = ^{i_cfg.mode, i_cfg.decim_m1, i_cfg.leak_shift, i_cfg.step_whiten,
                                    i_cfg.step_cma, i_cfg.step_sag, i_cfg.step_dd, i_cfg.step_track};
  // verilator lint_on UNUSEDSIGNAL

  // Filter view of the tap store
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;

  // Restart
  logic restart_r;
  init_mode_e mode_r;
  logic [TAP_IDX_W-1:0] center_r;
  logic init_fire;
  logic keep_v;
  logic cross_larger;
  logic [NPATH-1:0] row_we;
  logic [NPATH-1:0] host_we;
  ctap_t [NPATH-1:0][NTAPS-1:0] init_row;
  logic [NPATH-1:0] init_clip;
  logic [NPATH-1:0] sat_r;

  assign o_taps = taps;

  // Track a restart until the last cycle of its slot
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_r <= 1'b0;
    end else if (i_restart) begin
      restart_r <= 1'b1;
    end else if (init_fire) begin
      restart_r <= 1'b0;
    end
  end

  // Copy mode and centre once a commit at the slot start has been applied
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= INIT_CENTER;
      center_r <= '0;
    end else if (restart_r && i_slot_valid && i_slot_phase == 2'd1) begin
      mode_r   <= i_cfg.init_mode;
      center_r <= i_cfg.center;
    end
  end

  assign init_fire = i_rst_n & restart_r & i_slot_valid & (i_slot_phase == 2'd3);

  // Rows written by the restart
  if (BUILD_SMALL) begin : g_small_init
    logic unused_small;
    assign unused_small = ^{i_en, mode_r, cross_larger, keep_v};
    assign cross_larger = 1'b0;
    assign keep_v = 1'b0;
    assign row_we = {NPATH{init_fire}};
    assign init_clip = '0;

    always_comb begin
      init_row = '0;
      init_row[PATH_HH][center_r].re = TAP_ONE;
    end
  end else begin : g_large_init
    ctap_t [NTAPS-1:0] direct_source;
    ctap_t [NTAPS-1:0] cross_source;
    ctap_t [NTAPS-1:0] direct_row;
    ctap_t [NTAPS-1:0] cross_row;
    logic direct_clip;
    logic cross_clip;
    logic center_mode;

    // Energy comparison of the H row, kept up to date while INIT_AUTO is committed
    hd_adapt_energy u_energy (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_test_en     (i_test_en),
        .i_en          (i_en),
        .i_run         (i_slot_valid & (i_cfg.init_mode == INIT_AUTO)),
        .i_phase       (i_slot_phase),
        .i_direct      (taps[PATH_HH]),
        .i_cross       (taps[PATH_HV]),
        .o_cross_larger(cross_larger)
    );

    assign center_mode = mode_r == INIT_CENTER;
    assign keep_v = (mode_r == INIT_KEEP_V) | ((mode_r == INIT_AUTO) & cross_larger);

    // Reflect the kept row, with zero operands outside a restart so the shifters stay quiet
    always_comb begin
      direct_source = '0;
      cross_source  = '0;
      if (restart_r) begin
        direct_source = keep_v ? taps[PATH_VV] : taps[PATH_HH];
        cross_source  = keep_v ? taps[PATH_VH] : taps[PATH_HV];
      end
    end

    hd_adapt_reflect #(
        .CROSS(1'b0)
    ) u_reflect_direct (
        .i_row   (direct_source),
        .i_center(center_r),
        .o_row   (direct_row),
        .o_sat   (direct_clip)
    );

    hd_adapt_reflect #(
        .CROSS(1'b1)
    ) u_reflect_cross (
        .i_row   (cross_source),
        .i_center(center_r),
        .o_row   (cross_row),
        .o_sat   (cross_clip)
    );

    // Select rows and values per mode
    always_comb begin
      if (center_mode) begin
        row_we = {NPATH{init_fire}};
      end else if (keep_v) begin
        row_we = {2'b00, {2{init_fire}}};
      end else begin
        row_we = {{2{init_fire}}, 2'b00};
      end
    end

    always_comb begin
      if (center_mode) begin
        for (int path = 0; path < NPATH; path++) begin
          for (int k = 0; k < NTAPS; k++) begin
            init_row[path][k].re = (k == int'(center_r) && (path == PATH_HH || path == PATH_VV)) ?
                TAP_ONE : tap_t'(0);
            init_row[path][k].im = '0;
          end
        end
        init_clip = '0;
      end else begin
        init_row[PATH_HH] = direct_row;
        init_row[PATH_VV] = direct_row;
        init_row[PATH_HV] = cross_row;
        init_row[PATH_VH] = cross_row;
        init_clip = {direct_clip, cross_clip, cross_clip, direct_clip};
      end
    end
  end

  // Host write decode
  always_comb begin
    for (int path = 0; path < NPATH; path++) begin
      host_we[path] = i_rst_n & i_tap_we & (int'(i_tap_path) == path);
    end
  end

  // Tap registers, one clock gate per path
  // Writes open the gate without i_en because a host write or restart must never be lost.
  for (genvar path = 0; path < NPATH; path++) begin : g_store
    tap_acc_t [NTAPS-1:0] re_r;
    tap_acc_t [NTAPS-1:0] im_r;
    logic clk_path;

    hd_clock_gate u_gate (
        .i_clk    (i_clk),
        .i_en     (row_we[path] | host_we[path] | ~i_rst_n),
        .i_test_en(i_test_en),
        .o_clk    (clk_path)
    );

    always_ff @(posedge clk_path) begin
      for (int k = 0; k < NTAPS; k++) begin
        if (row_we[path]) begin
          re_r[k] <= signed'({init_row[path][k].re, EXTRA_W'(0)});
          im_r[k] <= signed'({init_row[path][k].im, EXTRA_W'(0)});
        end else if (host_we[path] && int'(i_tap_idx) == k) begin
          re_r[k] <= signed'({i_tap_wdata.re, EXTRA_W'(0)});
          im_r[k] <= signed'({i_tap_wdata.im, EXTRA_W'(0)});
        end
      end
    end

    // Present the filter view
    always_comb begin
      for (int k = 0; k < NTAPS; k++) begin
        taps[path][k].re = re_r[k][TAP_ACC_W-1:EXTRA_W];
        taps[path][k].im = im_r[k][TAP_ACC_W-1:EXTRA_W];
      end
    end

`ifndef SYNTHESIS
    // Assertions, with last-cycle copies because the checks compare across an edge
    tap_acc_t [NTAPS-1:0] re_seen_r;
    tap_acc_t [NTAPS-1:0] im_seen_r;
    logic check_r;
    logic write_seen_r;

    always_ff @(posedge i_clk) begin
      re_seen_r    <= re_r;
      im_seen_r    <= im_r;
      check_r      <= i_rst_n & i_cfg.freeze[path];
      write_seen_r <= row_we[path] | host_we[path];
    end

    a_frozen_path_static :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        check_r && (re_r != re_seen_r || im_r != im_seen_r) |-> write_seen_r);
`endif
  end

  // Saturation of a negated tap, one cycle after the write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_r <= '0;
    end else begin
      sat_r <= row_we & init_clip;
    end
  end

  assign o_sat = sat_r;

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
`endif

endmodule
