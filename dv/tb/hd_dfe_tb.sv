// Decision-feedback unit testbench

`timescale 1ns / 1ps

module hd_dfe_tb;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam int FIELDS = 44;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_dfe_t cfg;
  order_t order;
  logic [3:0] leak_shift;
  logic [5:0] decim_m1;
  logic slot_start;
  logic slot_valid = 1'b0;
  logic [1:0] slot_phase;
  symcnt_t slot_count;
  eq_mode_e mode;
  logic track;
  logic restart;
  logic snap_hold;
  logic in_valid = 1'b0;
  cplx_t [NPOL-1:0] in_r;
  meta_t in_meta;
  logic out_valid;
  cplx_t [NPOL-1:0] out_z;
  meta_t out_meta;
  logic tap_we = 1'b0;
  logic tap_pol;
  logic [DFE_IDX_W-1:0] tap_idx;
  ctap_t tap_wdata;
  ctap_t tap_rdata;
  ctap_t [NPOL-1:0][DFE_TAPS-1:0] taps;
  dfe_mode_e [NPOL-1:0] out_mode;
  logic [NPOL-1:0] fallback;
  logic [NPOL-1:0][3:0] trips;
  logic [NPOL-1:0] guard_trip;
  logic [NPOL-1:0] guard_loss;
  logic [NPOL-1:0] sat;
  logic [NPOL-1:0] sat_tap;

  int stim_fd;
  int dump_fd;
  int cycle;
  int num_in;
  int num_out;

  always #1 clk = ~clk;

  hd_dfe u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_test_en   (1'b0),
      .i_en        (1'b1),
      .i_cfg       (cfg),
      .i_order     (order),
      .i_leak_shift(leak_shift),
      .i_decim_m1  (decim_m1),
      .i_slot_start(slot_start),
      .i_slot_valid(slot_valid),
      .i_slot_phase(slot_phase),
      .i_slot_count(slot_count),
      .i_mode      (mode),
      .i_track     (track),
      .i_restart   (restart),
      .i_snap_hold (snap_hold),
      .i_valid     (in_valid),
      .i_r         (in_r),
      .i_meta      (in_meta),
      .o_valid     (out_valid),
      .o_z         (out_z),
      .o_meta      (out_meta),
      .i_tap_we    (tap_we),
      .i_tap_pol   (tap_pol),
      .i_tap_idx   (tap_idx),
      .i_tap_wdata (tap_wdata),
      .o_tap_rdata (tap_rdata),
      .o_taps      (taps),
      .o_mode      (out_mode),
      .o_fallback  (fallback),
      .o_trips     (trips),
      .o_guard_trip(guard_trip),
      .o_guard_loss(guard_loss),
      .o_sat       (sat),
      .o_sat_tap   (sat_tap)
  );

  // Apply the inputs of one cycle
  task automatic drive(input longint f[]);
    rst_n = f[0][0];
    slot_start = f[1][0];
    slot_valid = f[2][0];
    slot_phase = 2'(f[3]);
    slot_count = symcnt_t'(f[4]);
    mode = eq_mode_e'(f[5]);
    track = f[6][0];
    restart = f[7][0];
    snap_hold = f[8][0];
    in_valid = f[9][0];
    in_meta.tag = f[10][0];
    in_meta.count = symcnt_t'(f[11]);
    for (int p = 0; p < NPOL; p++) begin
      in_r[p].re = smp_t'(f[12+2*p]);
      in_r[p].im = smp_t'(f[13+2*p]);
    end
    order = order_t'(f[16]);
    leak_shift = 4'(f[17]);
    decim_m1 = 6'(f[18]);
    cfg.mode_hold = 2'(f[19]);
    cfg.mode_cma = 2'(f[20]);
    cfg.mode_sag = 2'(f[21]);
    cfg.mode_dd = 2'(f[22]);
    cfg.mode_track = 2'(f[23]);
    cfg.fallback = 2'(f[24]);
    cfg.freeze = 2'(f[25]);
    cfg.step_soft = '{mant: 4'(f[26]), shift: 5'(f[27])};
    cfg.step_hard = '{mant: 4'(f[28]), shift: 5'(f[29])};
    cfg.step_track = '{mant: 4'(f[30]), shift: 5'(f[31])};
    cfg.guard_en = f[32][0];
    cfg.guard_win = 4'(f[33]);
    cfg.guard_loss = 4'(f[34]);
    cfg.guard_trip = 16'(f[35]);
    cfg.guard_dwell = 24'(f[36]);
    tap_we = f[37][0];
    tap_pol = f[38][0];
    tap_idx = DFE_IDX_W'(f[39]);
    tap_wdata.re = tap_t'(f[40]);
    tap_wdata.im = tap_t'(f[41]);
  endtask

  // Record outputs, tagged with the cycle
  logic read_pending;

  task automatic record(input longint f[]);
    for (int p = 0; p < NPOL; p++) begin
      if (out_valid) begin
        write_ints(dump_fd, "V", {
                   cycle,
                   longint'(out_meta.count),
                   p,
                   int'(out_z[p].re),
                   int'(out_z[p].im),
                   int'(sat[p]),
                   int'(out_mode[p])
                   });
      end
      if (rst_n) begin
        write_ints(dump_fd, "Q", {cycle, p, int'(fallback[p]), int'(trips[p])});
      end
      if (guard_trip[p] || guard_loss[p] || sat_tap[p]) begin
        write_ints(dump_fd, "P", {
                   cycle, p, int'(guard_trip[p]), int'(guard_loss[p]), int'(sat_tap[p])});
      end
      if (f[42] != 0) begin
        longint values[];
        values = new[2 + 2 * DFE_TAPS];
        values[0] = cycle;
        values[1] = p;
        for (int k = 0; k < DFE_TAPS; k++) begin
          values[2+2*k] = int'(taps[p][k].re);
          values[3+2*k] = int'(taps[p][k].im);
        end
        write_ints(dump_fd, "T", values);
      end
    end
    if (read_pending) begin
      write_ints(dump_fd, "R", {cycle, int'(tap_rdata.re), int'(tap_rdata.im)});
    end
    read_pending = f[43] != 0;
    if (out_valid) num_out++;
    if (in_valid) num_in++;
  endtask

  initial begin
    longint fields[];
    cycle = 0;
    num_in = 0;
    num_out = 0;
    read_pending = 1'b0;
    stim_fd = open_arg("hd_dfe_tb", "stim", "r");
    dump_fd = open_arg("hd_dfe_tb", "dump", "w");

    // One stimulus line per cycle, applied at the falling edge
    while (read_ints(
        stim_fd, FIELDS, fields
    )) begin
      @(negedge clk);
      drive(fields);
      #0;
      record(fields);
      cycle++;
      if (cycle % 20000 == 0) $display("hd_dfe_tb: cycle %0d, %0d symbols in", cycle, num_in);
    end

    @(negedge clk);
    $display("hd_dfe_tb: %0d cycles, %0d symbols in, %0d out", cycle, num_in, num_out);
    $fclose(dump_fd);
    $finish;
  end

endmodule
