// Error-propagation guard

module hd_dfe_guard
  import hd_pkg::*;
(
    input  logic           i_clk,
    input  logic           i_rst_n,
    input  logic           i_test_en,
    input  logic           i_en,
    input  logic           i_valid,
    input  cfg_dfe_t       i_cfg,
    input  logic           i_sched_hard,
    input  logic           i_clamp,
    input  logic           i_track,
    input  logic           i_clear,
    output logic           o_fallback,
    output logic     [3:0] o_trips,
    output logic           o_trip,
    output logic           o_loss
);

  localparam int WIN_MIN = 4;
  localparam int POS_W = 16;
  localparam int DWELL_W = 24;
  localparam int RUN_W = 4;
  localparam logic [RUN_W-1:0] RUN_MAX = '1;

  typedef enum logic {
    GUARD_ARMED    = 1'b0,
    GUARD_FALLBACK = 1'b1
  } guard_state_e;

  guard_state_e state_r;
  guard_state_e state_nxt;
  logic [POS_W-1:0] position_r;
  logic [POS_W-1:0] position_nxt;
  logic [POS_W-1:0] count_r;
  logic [POS_W-1:0] count_nxt;
  logic [DWELL_W-1:0] dwell_r;
  logic [DWELL_W-1:0] dwell_nxt;
  logic [RUN_W-1:0] run_r;
  logic [RUN_W-1:0] run_nxt;
  logic trip_r;
  logic trip_nxt;
  logic loss_r;
  logic loss_nxt;
  logic clk_guard;

  // Window length, at least 2^4 symbols
  logic [POS_W:0] window;
  logic [DWELL_W-1:0] dwell_limit;

  assign window = (POS_W + 1)'(1) << ((i_cfg.guard_win < 4'(WIN_MIN)) ? 4'(WIN_MIN) : i_cfg.guard_win);
  assign dwell_limit = (i_cfg.guard_dwell == '0) ? DWELL_W'(1) : i_cfg.guard_dwell;

  // Advance with one symbol
  always_comb begin
    logic [  POS_W:0] position_inc;
    logic [DWELL_W:0] dwell_inc;
    state_nxt = state_r;
    position_nxt = position_r;
    count_nxt = count_r;
    dwell_nxt = dwell_r;
    run_nxt = run_r;
    trip_nxt = 1'b0;
    position_inc = (POS_W + 1)'(position_r) + (POS_W + 1)'(1);
    dwell_inc = (DWELL_W + 1)'(dwell_r) + (DWELL_W + 1)'(1);
    if (!i_cfg.guard_en) begin
      state_nxt = GUARD_ARMED;
      position_nxt = '0;
      count_nxt = '0;
      dwell_nxt = '0;
      run_nxt = '0;
    end else if (i_sched_hard && state_r == GUARD_ARMED) begin
      position_nxt = position_inc[POS_W-1:0];
      count_nxt = count_r + POS_W'(i_clamp);
      if (position_inc >= window) begin
        if (count_nxt > i_cfg.guard_trip) begin
          trip_nxt  = 1'b1;
          state_nxt = GUARD_FALLBACK;
          dwell_nxt = '0;
          run_nxt   = (run_r == RUN_MAX) ? RUN_MAX : run_r + RUN_W'(1);
        end else begin
          run_nxt = '0;
        end
        position_nxt = '0;
        count_nxt = '0;
      end
    end else if (i_sched_hard) begin
      dwell_nxt = dwell_inc[DWELL_W-1:0];
      if (dwell_inc >= (DWELL_W + 1)'(dwell_limit)) begin
        state_nxt = GUARD_ARMED;
        position_nxt = '0;
        count_nxt = '0;
      end
    end
    loss_nxt = i_cfg.guard_en && i_track && i_cfg.guard_loss != '0 && run_nxt >= i_cfg.guard_loss;

    // A restart keeps the trip of its symbol and clears the rest
    if (i_clear) begin
      state_nxt = GUARD_ARMED;
      position_nxt = '0;
      count_nxt = '0;
      dwell_nxt = '0;
      run_nxt = '0;
      loss_nxt = 1'b0;
    end
  end

  hd_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | trip_r | loss_r | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_guard)
  );

  always_ff @(posedge clk_guard) begin
    if (!i_rst_n) begin
      state_r <= GUARD_ARMED;
      position_r <= '0;
      count_r <= '0;
      dwell_r <= '0;
      run_r <= '0;
      trip_r <= 1'b0;
      loss_r <= 1'b0;
    end else if (i_valid) begin
      state_r <= state_nxt;
      position_r <= position_nxt;
      count_r <= count_nxt;
      dwell_r <= dwell_nxt;
      run_r <= run_nxt;
      trip_r <= trip_nxt;
      loss_r <= loss_nxt;
    end else begin
      trip_r <= 1'b0;
      loss_r <= 1'b0;
    end
  end

  assign o_fallback = state_r == GUARD_FALLBACK;

  // Collect unused bits
  logic unused_bits;

  assign unused_bits = ^{i_cfg.mode_hold, i_cfg.mode_cma, i_cfg.mode_sag, i_cfg.mode_dd, i_cfg.mode_track,
                         i_cfg.fallback, i_cfg.freeze, i_cfg.step_soft, i_cfg.step_hard, i_cfg.step_track};
  assign o_trips = run_r;
  assign o_trip = trip_r;
  assign o_loss = loss_r;

`ifndef SYNTHESIS
  // Pulses last one cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trip |=> !o_trip)
  else $error("hd_dfe_guard: trip pulse longer than a cycle");

  // A trip always enters FALLBACK
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trip && !$past(i_clear) |-> o_fallback)
  else $error("hd_dfe_guard: trip without fallback");

  // A window never counts more clamps than symbols
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= position_r)
  else $error("hd_dfe_guard: clamp count above the window position");

  // A disabled guard neither falls back nor requests a loss
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_valid && !i_cfg.guard_en
  ) |-> !o_fallback && !o_loss && !o_trip)
  else $error("hd_dfe_guard: disabled guard active");
`endif

endmodule
