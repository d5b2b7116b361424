// Restart initialization of the tap store

module hd_adapt_init
  import hd_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_slot_valid,
    input  logic       [          1:0]            i_slot_phase,
    input  logic                                  i_restart,
    input  logic       [TAP_IDX_W-1:0]            i_restart_center,
    input  init_mode_e                            i_restart_init,
    input  acq_gain_t  [     NPOL-1:0]            i_restart_gain,
    input  ctap_t      [    NPATH-1:0][NTAPS-1:0] i_taps,
    input  logic                                  i_energy_keep_v,
    output logic                                  o_pending,
    output logic       [TAP_IDX_W-1:0]            o_center,
    output logic       [    NPATH-1:0]            o_row_we,
    output ctap_t      [    NPATH-1:0][NTAPS-1:0] o_rows,
    output logic       [    NPATH-1:0]            o_clip
);

  localparam int PATH_HH = 0;
  localparam int PATH_HV = 1;
  localparam int PATH_VH = 2;
  localparam int PATH_VV = 3;
  localparam tap_t TAP_ONE = tap_t'(2 ** TAP_FRAC);

  // Centre value of a restart: 1.0, 2.0 or 3.0, with a gain of 0 taken as 1.0
  function automatic tap_t centre_value(input acq_gain_t gain);
    case (gain)
      2'd2: return tap_t'(2 * 2 ** TAP_FRAC);
      2'd3: return tap_t'(3 * 2 ** TAP_FRAC);
      default: return TAP_ONE;
    endcase
  endfunction

  logic restart_r;
  init_mode_e mode_r;
  logic [TAP_IDX_W-1:0] center_r;
  acq_gain_t [NPOL-1:0] gain_r;
  logic init_fire;
  logic keep_v;
  logic [NPATH-1:0] row_we;
  ctap_t [NPATH-1:0][NTAPS-1:0] init_row;
  logic [NPATH-1:0] init_clip;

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

  // Copy mode and centre of the restart in phase 1, the centre is also the whitening reference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mode_r   <= INIT_CENTER;
      center_r <= TAP_IDX_W'(NTAPS / 2);
      gain_r   <= {NPOL{ACQ_GAIN_ONE}};
    end else if (restart_r && i_slot_valid && i_slot_phase == 2'd1) begin
      mode_r   <= i_restart_init;
      center_r <= i_restart_center;
      gain_r   <= i_restart_gain;
    end
  end

  assign init_fire = i_rst_n & restart_r & i_slot_valid & (i_slot_phase == 2'd3);

  // Rows written by the restart
  if (BUILD_SMALL) begin : g_small_init
    logic unused_small;
    assign unused_small = ^{mode_r, i_energy_keep_v, keep_v, i_taps};
    assign keep_v = 1'b0;
    assign row_we = {NPATH{init_fire}};
    assign init_clip = '0;

    always_comb begin
      init_row = '0;
      init_row[PATH_HH][center_r].re = centre_value(gain_r[0]);
    end
  end else begin : g_large_init
    ctap_t [NTAPS-1:0] direct_source;
    ctap_t [NTAPS-1:0] cross_source;
    ctap_t [NTAPS-1:0] direct_row;
    ctap_t [NTAPS-1:0] cross_row;
    logic direct_clip;
    logic cross_clip;
    logic center_mode;

    assign center_mode = mode_r == INIT_CENTER;
    assign keep_v = (mode_r == INIT_KEEP_V) | ((mode_r == INIT_AUTO) & i_energy_keep_v);

    // Reflect the kept row, with zero operands outside a restart so the shifters stay quiet
    always_comb begin
      direct_source = '0;
      cross_source  = '0;
      if (restart_r) begin
        direct_source = keep_v ? i_taps[PATH_VV] : i_taps[PATH_HH];
        cross_source  = keep_v ? i_taps[PATH_VH] : i_taps[PATH_HV];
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
            init_row[path][k].re = tap_t'(0);
            if (k == int'(center_r) && path == PATH_HH)
              init_row[path][k].re = centre_value(gain_r[0]);
            if (k == int'(center_r) && path == PATH_VV)
              init_row[path][k].re = centre_value(gain_r[NPOL-1]);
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

  assign o_pending = restart_r;
  assign o_center  = center_r;
  assign o_row_we  = row_we;
  assign o_rows    = init_row;
  assign o_clip    = init_clip;

endmodule
