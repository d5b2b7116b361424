// Top-level cover points

module hd_cover
  import hd_pkg::*;
(
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_srst,
    input logic                           i_slot_start,
    input logic [NPOL-1:0]                i_tvalid,
    input logic [NPOL-1:0]                i_tready,
    input logic [NPOL-1:0][M_TUSER_W-1:0] i_tuser,
    input logic [NPOL-1:0]                i_overflow,
    input logic                           i_accept_h,
    input logic                           i_accept_v,
    input logic [NPOL-1:0][ OUT_ADDR_W:0] i_level,
    input real                            i_baud,
    input real                            i_ppm,
    input int                             i_ready_permille_h,
    input int                             i_ready_permille_v,
    input int                             i_stall_permille_h,
    input int                             i_stall_permille_v,
    input bit                             i_hold_low_h,
    input bit                             i_hold_low_v
);

  localparam int RATE_BEATS = 1000;
  localparam int TRAFFIC_CYCLES = 64;
  localparam int LOW_RATE_CYCLES = 16;

  typedef enum int {
    SINK_FULL,
    SINK_RANDOM,
    SINK_BURSTY,
    SINK_HELD
  } sink_mode_e;

  typedef enum int {
    SRST_BETWEEN_SLOTS,
    SRST_OFFERED_BEAT,
    SRST_MID_TRAFFIC
  } srst_kind_e;

  int build_order;
  int baud_mhz;
  int ppm;
  sink_mode_e sink_mode;
  sink_mode_e drop_mode;
  srst_kind_e srst_kind;
  bit hard_mid_traffic;

  covergroup cg_order;
    cp_order: coverpoint build_order {
      bins large_build[] = {[0 : 5]}; bins small_build[] = {[8 : 12]};
    }
  endgroup

  covergroup cg_rate;
    cp_rate: coverpoint baud_mhz {bins rate_6 = {6}; bins rate_28 = {28}; bins rate_110 = {110};}
    cp_ppm: coverpoint ppm {bins minus_200 = {-200}; bins plus_200 = {200};}
  endgroup

  covergroup cg_ready;
    cp_mode: coverpoint sink_mode {bins random = {SINK_RANDOM}; bins bursty = {SINK_BURSTY};}
  endgroup

  covergroup cg_gap;
    cp_drop_mode: coverpoint drop_mode {
      bins random = {SINK_RANDOM}; bins bursty = {SINK_BURSTY}; bins held = {SINK_HELD};
    }
  endgroup

  covergroup cg_srst;
    cp_kind: coverpoint srst_kind {
      bins between_slots = {SRST_BETWEEN_SLOTS};
      bins offered_beat = {SRST_OFFERED_BEAT};
      bins mid_traffic = {SRST_MID_TRAFFIC};
    }
  endgroup

  covergroup cg_hard_reset;
    cp_traffic: coverpoint hard_mid_traffic {bins mid_traffic = {1'b1};}
  endgroup

  cg_order u_order = new();
  cg_rate u_rate = new();
  cg_ready u_ready = new();
  cg_gap u_gap = new();
  cg_srst u_srst = new();
  cg_hard_reset u_hard_reset = new();

  function automatic logic accepted(input int pol);
    return (pol == 0) ? i_accept_h : i_accept_v;
  endfunction

  function automatic sink_mode_e mode_of(input int pol);
    if (pol == 0 ? i_hold_low_h : i_hold_low_v) return SINK_HELD;
    if ((pol == 0 ? i_stall_permille_h : i_stall_permille_v) > 0) return SINK_BURSTY;
    if ((pol == 0 ? i_ready_permille_h : i_ready_permille_v) < 1000) return SINK_RANDOM;
    return SINK_FULL;
  endfunction

  int last_order[NPOL];
  sink_mode_e last_mode[NPOL];
  sink_mode_e run_mode[NPOL][$];
  bit drop_run[NPOL];
  longint cycle = 0;
  longint last_beat = -(TRAFFIC_CYCLES + 1);
  longint last_slot = 0;
  longint slot_gap = 0;
  longint rate_beats = 0;
  logic srst_prev = 1'b0;
  logic rst_n_prev = 1'b0;

  initial begin
    for (int p = 0; p < NPOL; p++) begin
      last_order[p] = -1;
      last_mode[p]  = SINK_FULL;
      drop_run[p]   = 1'b0;
    end
  end

  always @(posedge i_clk) begin
    cycle++;

    // Note the sink pattern at the first drop of each run
    //
    // Take the pattern from the first drop, because drops go on for a few cycles after a pattern
    // change while the buffer is still full. A run ends at the next accepted symbol, the gap beat.
    for (int p = 0; p < NPOL; p++) begin
      if (!i_rst_n || i_srst) begin
        run_mode[p].delete();
        drop_run[p] = 1'b0;
      end else if (i_overflow[p] && !drop_run[p]) begin
        run_mode[p].push_back(mode_of(p));
        drop_run[p] = 1'b1;
      end else if (accepted(p)) begin
        drop_run[p] = 1'b0;
      end
    end

    // Sample the beats of every polarization
    for (int p = 0; p < NPOL; p++) begin
      if (i_rst_n && i_tvalid[p] && i_tready[p]) begin
        last_beat   = cycle;
        build_order = int'(i_tuser[p][TUSER_ORDER_LSB+:ORDER_W]) + (BUILD_SMALL ? 8 : 0);
        if (build_order != last_order[p]) u_order.sample();
        last_order[p] = build_order;
        sink_mode = mode_of(p);
        if (sink_mode != last_mode[p]) u_ready.sample();
        last_mode[p] = sink_mode;
        if (i_tuser[p][TUSER_GAP_BIT] && run_mode[p].size() > 0) begin
          drop_mode = run_mode[p].pop_front();
          if (drop_mode != SINK_FULL) u_gap.sample();
        end
        if (p == 0) rate_beats++;
        if (p == 0 && rate_beats == RATE_BEATS) begin
          baud_mhz = int'(i_baud / 1.0e6);
          ppm = int'(i_ppm);
          u_rate.sample();
        end
      end
    end

    // Software reset at its first cycle
    if (i_rst_n && i_srst && !srst_prev) begin
      if (slot_gap >= LOW_RATE_CYCLES && cycle - last_slot >= 2) begin
        srst_kind = SRST_BETWEEN_SLOTS;
        u_srst.sample();
      end
      for (int p = 0; p < NPOL; p++) begin
        if (i_tvalid[p] && !i_tready[p] && i_level[p] > 1) begin
          srst_kind = SRST_OFFERED_BEAT;
          u_srst.sample();
          break;
        end
      end
      if (cycle - last_beat <= TRAFFIC_CYCLES) begin
        srst_kind = SRST_MID_TRAFFIC;
        u_srst.sample();
      end
    end

    // Hard reset in mid-traffic
    if (!i_rst_n && rst_n_prev) begin
      hard_mid_traffic = (cycle - last_beat <= TRAFFIC_CYCLES);
      u_hard_reset.sample();
    end

    // Slot spacing, for a reset between two slots
    if (i_rst_n && i_slot_start) begin
      slot_gap  = cycle - last_slot;
      last_slot = cycle;
    end
    srst_prev  = i_srst;
    rst_n_prev = i_rst_n;
  end

endmodule

// Turn implicit nets off, so that a wrong name in the bind fails the build
`default_nettype none

bind hd_tb hd_cover u_cover (
    .i_clk             (clk),
    .i_rst_n           (rst_n),
    .i_srst            (u_top.srst),
    .i_slot_start      (u_top.slot_start),
    .i_tvalid          (m_tvalid),
    .i_tready          (m_tready),
    .i_tuser           (m_tuser),
    .i_overflow        (u_top.overflow),
    .i_accept_h        (u_top.g_out[0].u_out.wr_pend_r),
    .i_accept_v        (u_top.g_out[NPOL-1].u_out.wr_pend_r),
    .i_level           (u_top.out_level),
    .i_baud            (u_chan.baud),
    .i_ppm             (u_chan.ppm),
    .i_ready_permille_h(g_sink[0].u_sink.ready_permille),
    .i_ready_permille_v(g_sink[NPOL-1].u_sink.ready_permille),
    .i_stall_permille_h(g_sink[0].u_sink.stall_permille),
    .i_stall_permille_v(g_sink[NPOL-1].u_sink.stall_permille),
    .i_hold_low_h      (g_sink[0].u_sink.hold_low),
    .i_hold_low_v      (g_sink[NPOL-1].u_sink.hold_low)
);

`default_nettype wire
