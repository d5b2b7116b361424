// Front end unit testbench

`timescale 1ns / 1ps

module hd_front_tb;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int LAT = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_front_t cfg;
  logic in_en;
  logic in_valid;
  logic track;
  logic [IN_W-1:0] in_re;
  logic [IN_W-1:0] in_im;
  logic out_valid;
  cplx_t out_data;
  logic [15:0] agc_gain;
  logic [15:0] iq_gain;
  logic [15:0] iq_phase;
  logic [25:0] power;
  logic sat_dc;
  logic sat_iq;
  logic sat_agc;
  logic in_gap;

  int stim_fd;
  int dump_fd;
  int num_in;
  int num_out;
  int cycle;
  int max_cycles;
  int with_en;
  int reset_en;
  int track_on;
  int track_off;
  int change_fd;
  longint change[];
  bit change_pending;

  always #1 clk = ~clk;

  hd_front u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_test_en (1'b0),
      .i_en      (in_en),
      .i_cfg     (cfg),
      .i_track   (track),
      .i_valid   (in_valid),
      .i_re      (in_re),
      .i_im      (in_im),
      .o_valid   (out_valid),
      .o_data    (out_data),
      .o_agc_gain(agc_gain),
      .o_iq_gain (iq_gain),
      .o_iq_phase(iq_phase),
      .o_power   (power),
      .o_sat_dc  (sat_dc),
      .o_sat_iq  (sat_iq),
      .o_sat_agc (sat_agc),
      .o_in_gap  (in_gap)
  );

  // Load the configuration
  task automatic load_cfg();
    cfg = '0;
    cfg.dc_en = 1'(arg_int("dc_en", 1));
    cfg.dc_shift = 4'(arg_int("dc_shift", 8));
    cfg.iq_en = 1'(arg_int("iq_en", 1));
    cfg.iq_ovr = 1'(arg_int("iq_ovr", 0));
    cfg.iq_step = 4'(arg_int("iq_step", 6));
    cfg.iq_gain_ovr = 16'(arg_int("iq_gain_ovr", 0));
    cfg.iq_phase_ovr = 16'(arg_int("iq_phase_ovr", 0));
    cfg.agc_en = 1'(arg_int("agc_en", 1));
    cfg.agc_freeze = 1'(arg_int("agc_freeze", 0));
    cfg.agc_win = 4'(arg_int("agc_win", 4));
    cfg.agc_step = 4'(arg_int("agc_step", 8));
    cfg.agc_target = 26'(arg_int("agc_target", 1 << 22));
    cfg.agc_step_track = 4'(arg_int("agc_step_track", 12));
    cfg.agc_win_track = 4'(arg_int("agc_win_track", int'(cfg.agc_win)));
    cfg.iq_step_track = 4'(arg_int("iq_step_track", int'(cfg.iq_step)));
    cfg.dc_shift_track = 4'(arg_int("dc_shift_track", int'(cfg.dc_shift)));
    $display(
        "[tb] cfg dc_en=%0d dc_shift=%0d iq_en=%0d iq_ovr=%0d iq_step=%0d agc_en=%0d win=%0d step=%0d",
        cfg.dc_en, cfg.dc_shift, cfg.iq_en, cfg.iq_ovr, cfg.iq_step, cfg.agc_en, cfg.agc_win,
        cfg.agc_step);
  endtask

  // Read the next configuration change: its cycle and the twelve fields in declaration order
  localparam int CHANGE_COLUMNS = 13;

  task automatic next_change();
    change_pending = 1'b0;
    if (change_fd != 0 && read_ints(change_fd, CHANGE_COLUMNS, change)) change_pending = 1'b1;
  endtask

  // Present the changes due in this cycle
  task automatic apply_changes();
    while (change_pending && change[0] == longint'(cycle)) begin
      cfg.dc_en        <= 1'(change[1]);
      cfg.dc_shift     <= 4'(change[2]);
      cfg.iq_en        <= 1'(change[3]);
      cfg.iq_ovr       <= 1'(change[4]);
      cfg.iq_step      <= 4'(change[5]);
      cfg.iq_gain_ovr  <= 16'(change[6]);
      cfg.iq_phase_ovr <= 16'(change[7]);
      cfg.agc_en       <= 1'(change[8]);
      cfg.agc_freeze   <= 1'(change[9]);
      cfg.agc_win      <= 4'(change[10]);
      cfg.agc_step     <= 4'(change[11]);
      cfg.agc_target   <= 26'(change[12]);
      $display("[tb] configuration change at cycle %0d", cycle);
      next_change();
    end
  endtask

  // Drive the next stimulus line, or a gap cycle once the file is exhausted
  // A fourth column, when present, is the unit enable of that cycle.
  task automatic drive_next(output bit exhausted);
    longint fields[];
    exhausted = 1'b1;
    in_en    <= 1'b1;
    in_valid <= 1'b0;
    in_re    <= '0;
    in_im    <= '0;
    if (read_ints(stim_fd, with_en ? 4 : 3, fields)) begin
      exhausted = 1'b0;
      in_valid <= 1'(fields[0]);
      in_re    <= IN_W'(fields[1]);
      in_im    <= IN_W'(fields[2]);
      if (with_en != 0) in_en <= 1'(fields[3]);
      num_in++;
    end
  endtask

  // Drive a gap cycle without consuming stimulus
  task automatic drive_gap();
    in_en    <= 1'(reset_en);
    in_valid <= 1'b0;
    in_re    <= '0;
    in_im    <= '0;
  endtask

  // Record the outputs of one cycle
  task automatic dump_cycle();
    write_ints(dump_fd, "", {
               cycle,
               int'(out_valid),
               int'($signed(out_data.re)),
               int'($signed(out_data.im)),
               int'(sat_dc),
               int'(sat_iq),
               int'(sat_agc),
               int'(in_gap),
               int'($signed(agc_gain)),
               int'($signed(iq_gain)),
               int'($signed(iq_phase)),
               int'(power),
               int'(in_en)
               });
  endtask

  initial begin
    int total;
    int reset_at;
    int reset_len;
    int drain;
    bit exhausted;
    total = arg_int("nsamp", 0);
    if (total <= 0) $fatal(1, "[tb] missing +nsamp=<samples>");
    reset_at   = arg_int("reset_at", -1);
    reset_len  = arg_int("reset_len", 8);
    with_en    = arg_int("with_en", 0);
    reset_en   = arg_int("reset_en", 1);
    track_on   = arg_int("track_on", -1);
    track_off  = arg_int("track_off", -1);
    max_cycles = arg_int("max_cycles", total + reset_len + 200);
    load_cfg();
    stim_fd   = open_arg("hd_front_tb", "stim", "r");
    dump_fd   = open_arg("hd_front_tb", "dump", "w");
    change_fd = 0;
    if ($test$plusargs("changes=")) change_fd = open_arg("hd_front_tb", "changes", "r");
    next_change();
    num_in = 0;
    num_out = 0;
    cycle = 0;
    drain = -1;
    in_en = 1'b1;
    in_valid = 1'b0;
    in_re = '0;
    in_im = '0;
    track = 1'b0;

    // Hold reset
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n <= 1'b1;

    // Drive on the falling edge and record the outputs seen by the next rising edge
    forever begin
      if (cycle == reset_at) begin
        rst_n <= 1'b0;
        $display("[tb] reset at cycle %0d for %0d cycles", cycle, reset_len);
      end
      if (cycle == reset_at + reset_len) rst_n <= 1'b1;
      apply_changes();
      track <= track_on >= 0 && cycle >= track_on && !(track_off >= 0 && cycle >= track_off);
      if (reset_at >= 0 && cycle >= reset_at && cycle < reset_at + reset_len) begin
        drive_gap();
      end else begin
        drive_next(exhausted);
        if (exhausted && drain < 0) drain = LAT - 1;
      end
      #0.5;
      dump_cycle();
      if (out_valid) num_out++;
      if (drain == 0) break;
      @(negedge clk);
      cycle++;
      if (drain > 0) drain--;
      if (cycle % 20000 == 0) $display("[tb] cycle %0d, %0d samples out", cycle, num_out);
    end

    $fclose(dump_fd);
    if (change_pending)
      $fatal(1, "[tb] configuration change at cycle %0d never applied", change[0]);
    $display("[tb] done: %0d samples in, %0d out, %0d cycles", num_in, num_out, cycle);
    $finish;
  end

  // Stop a run that hangs
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fatal(1, "[tb] watchdog: no end after %0d cycles", cycle);
    end
  end

endmodule
