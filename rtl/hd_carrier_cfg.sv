// Carrier active configuration and gains of each symbol

module hd_carrier_cfg
  import hd_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_test_en,
    input  logic                i_en,
    input  logic                i_clk_take,
    input  cfg_carrier_t        i_cfg,
    input  order_t              i_order,
    input  logic                i_cma_y,
    input  logic                i_valid,
    input  logic                i_tag,
    input  car_set_e            i_set,
    output logic                o_reload,
    output logic                o_loop_on,
    output step_t               o_kp,
    output step_t               o_ki,
    output step_t               o_kf,
    output logic                o_dd_weight,
    output order_t              o_order,
    output logic         [ 7:0] o_fd_span,
    output logic         [ 7:0] o_fd_ring_tol,
    output logic                o_cma_y,
    output logic signed  [23:0] o_freq_init
);

  // Active configuration
  logic load_cfg;
  logic reload;
  logic loop_en_r;
  logic freeze_r;
  step_t kp_r;
  step_t ki_r;
  step_t kf_r;
  logic [7:0] fd_span_r;
  logic [7:0] fd_ring_tol_r;
  logic dd_weight_r;
  step_t kp_track_r;
  step_t ki_track_r;
  step_t kf_low_r;
  order_t order_r;
  logic signed [23:0] freq_init_r;
  logic loop_on_sel;
  step_t kp_sel;
  step_t ki_sel;
  step_t kf_sel;
  logic [7:0] fd_span_sel;
  logic [7:0] fd_ring_tol_sel;
  logic dd_weight_sel;
  step_t kp_track_sel;
  step_t ki_track_sel;
  step_t kf_low_sel;
  order_t order_sel;
  logic cma_y_r;
  logic cma_y_sel;
  logic clk_cfg;
  logic unused_inputs;

  // The detector choice comes from i_fd_mode, which carries fd_en when the sequencer is off
  assign unused_inputs = ^{i_cfg.fd_en, i_cfg.fe_en, i_cfg.fe_last, i_cfg.fe_start, i_cfg.fe_stage};

  assign load_cfg = i_valid & i_tag;

  // Reload the integrator only for a new start frequency, so other commits keep the tracked value
  assign reload = load_cfg & (i_cfg.freq_init != freq_init_r);
  assign loop_on_sel = load_cfg ? (i_cfg.loop_en & ~i_cfg.freeze) : (loop_en_r & ~freeze_r);
  assign kp_sel = load_cfg ? i_cfg.kp : kp_r;
  assign ki_sel = load_cfg ? i_cfg.ki : ki_r;
  assign kf_sel = load_cfg ? i_cfg.kf : kf_r;
  assign fd_span_sel = load_cfg ? i_cfg.fd_span : fd_span_r;
  assign fd_ring_tol_sel = load_cfg ? i_cfg.fd_ring_tol : fd_ring_tol_r;
  assign dd_weight_sel = load_cfg ? i_cfg.dd_weight : dd_weight_r;
  assign kp_track_sel = load_cfg ? i_cfg.kp_track : kp_track_r;
  assign ki_track_sel = load_cfg ? i_cfg.ki_track : ki_track_r;
  assign kf_low_sel = load_cfg ? i_cfg.kf_low : kf_low_r;
  assign order_sel = load_cfg ? i_order : order_r;
  assign cma_y_sel = load_cfg ? i_cma_y : cma_y_r;

  hd_clock_gate u_gate_cfg (
      .i_clk    (i_clk),
      .i_en     ((i_en & load_cfg) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cfg)
  );

  always_ff @(posedge clk_cfg) begin
    if (!i_rst_n || load_cfg) begin
      loop_en_r <= i_cfg.loop_en;
      freeze_r <= i_cfg.freeze;
      kp_r <= i_cfg.kp;
      ki_r <= i_cfg.ki;
      kf_r <= i_cfg.kf;
      fd_span_r <= i_cfg.fd_span;
      fd_ring_tol_r <= i_cfg.fd_ring_tol;
      dd_weight_r <= i_cfg.dd_weight;
      kp_track_r <= i_cfg.kp_track;
      ki_track_r <= i_cfg.ki_track;
      kf_low_r <= i_cfg.kf_low;
      order_r <= i_order;
      cma_y_r <= i_cma_y;
      freq_init_r <= i_cfg.freq_init;
    end
  end

  // Take the gains of the symbol's set
  step_t kp_eff;
  step_t ki_eff;
  step_t kf_eff;
  logic  dd_weight_eff;

  always_comb begin
    kp_eff = kp_sel;
    ki_eff = ki_sel;
    kf_eff = kf_sel;
    dd_weight_eff = dd_weight_sel;
    if (i_set != CAR_SET_HOST) begin
      dd_weight_eff = i_set != CAR_SET_TRACK;
    end
    if (i_set == CAR_SET_LOW || i_set == CAR_SET_TRACK) begin
      kf_eff = kf_low_sel;
    end
    if (i_set == CAR_SET_TRACK) begin
      kp_eff = kp_track_sel;
      ki_eff = ki_track_sel;
    end
  end

  // Register the gains in stage 0, which keeps the lookup of the set off the input path
  always_ff @(posedge i_clk_take) begin
    o_kp <= kp_eff;
    o_ki <= ki_eff;
    o_kf <= kf_eff;
  end

  assign o_reload = reload;
  assign o_loop_on = loop_on_sel;
  assign o_dd_weight = dd_weight_eff;
  assign o_order = order_sel;
  assign o_fd_span = fd_span_sel;
  assign o_fd_ring_tol = fd_ring_tol_sel;
  assign o_cma_y = cma_y_sel;
  assign o_freq_init = freq_init_r;

`ifndef SYNTHESIS
  // The active copy changes only with a tagged symbol
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !load_cfg |=> ($stable(
      kp_r
  ) && $stable(
      ki_r
  ) && $stable(
      kf_r
  ) && $stable(
      freq_init_r
  )))
  else $error("hd_carrier_cfg: active configuration changed without a tagged symbol");

  // A symbol of the tracking set takes the tracking gains in stage 1
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_valid && i_set == CAR_SET_TRACK) |=> (o_kp == $past(
      kp_track_sel
  ) && o_ki == $past(
      ki_track_sel
  )))
  else $error("hd_carrier_cfg: tracking gains not taken");
`endif

endmodule
