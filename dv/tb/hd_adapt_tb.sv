// Tap store and adaptation testbench

module hd_adapt_tb;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam string TB = "hd_adapt_tb";
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int EXTRA_W = ADAPT_LANE_ACC_W - TAP_W;
  localparam int Y_LAT = BUILD_SMALL ? 12 : 14;
  localparam int ERR_LAT = Y_LAT + 18;
  localparam int ENERGY_LAT = 6;
  localparam int QUEUE_DEPTH = 64;

  logic clk = 1'b0;
  logic rst_n;
  logic en;
  cfg_adapt_t cfg;
  order_t order;
  eq_mode_e mode;
  logic track;
  logic [NPATH-1:0][NBANK-1:0] trim;
  logic snap_hold;
  logic slot_start;
  logic slot_valid;
  logic [1:0] slot_phase;
  symcnt_t slot_count;
  cplx_t [NPOL-1:0][NBANK-1:0] reg_x;
  logic y_valid;
  cplx_t [NPOL-1:0] y;
  meta_t y_meta;
  logic err_valid;
  cplx_t [NPOL-1:0] err;
  meta_t err_meta;
  logic restart;
  init_mode_e restart_init;
  int restart_init_override = -1;
  logic tap_we;
  logic [PATH_IDX_W-1:0] tap_path;
  logic [TAP_IDX_W-1:0] tap_idx;
  ctap_t tap_wdata;
  ctap_t tap_rdata;
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;
  ctap_t [NPATH-1:0][NTAPS-1:0] taps_prev;
  logic [NPATH-1:0][NBANK-1:0][ENERGY_W-1:0] bank_energy;
  logic [NPATH-1:0] sat;
  logic [NPOL-1:0] sat_err;
  logic [NPATH-1:0][NTAPS-1:0][EXTRA_W-1:0] extra_re;
  logic [NPATH-1:0][NTAPS-1:0][EXTRA_W-1:0] extra_im;

  int unsigned cycle = 0;
  int unsigned slots = 0;
  int gap_max = 0;
  int gap_left = 0;
  logic halted = 1'b0;
  logic restart_req = 1'b0;
  logic prev_valid;
  logic [1:0] prev_phase;
  int stim_fd;
  int dump_fd;

  // Settings that take effect with the next slot
  eq_mode_e next_mode;
  logic next_track;
  order_t next_order;
  logic [NPATH-1:0][NBANK-1:0] next_trim;
  logic next_snap_hold;
  cfg_adapt_t next_cfg;
  logic cfg_pending = 1'b0;
  int x_amp = 0;
  int y_amp = 0;
  int e_amp = 0;
  logic dump_energy = 1'b0;
  logic restart_seen = 1'b0;

  // Bank energy samples due, by cycle
  int unsigned energy_due[8];
  symcnt_t energy_cnt[8];
  int energy_wr = 0;
  int energy_rd = 0;

  // Outputs and errors in flight, by cycle
  int unsigned y_due[QUEUE_DEPTH];
  symcnt_t y_cnt[QUEUE_DEPTH];
  cplx_t [NPOL-1:0] y_val[QUEUE_DEPTH];
  cplx_t [NPOL-1:0] e_val[QUEUE_DEPTH];
  int y_wr = 0;
  int y_rd = 0;
  int e_rd = 0;

  // Select the tap of each bank for the phase, as the filter does
  ctap_t [NPATH-1:0][NBANK-1:0] phase_taps;

  always_comb begin
    for (int path = 0; path < NPATH; path++) begin
      for (int bank = 0; bank < NBANK; bank++) begin
        phase_taps[path][bank] = taps[path][FOLD*bank+int'(slot_phase)];
      end
    end
  end

  hd_adapt u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_test_en       (1'b0),
      .i_en            (en),
      .i_bank_en       ('1),
      .i_cfg           (cfg),
      .i_order         (order),
      .i_mode          (mode),
      .i_track         (track),
      .i_trim          (trim),
      .i_phase_taps    (phase_taps),
      .i_snap_hold     (snap_hold),
      .i_slot_start    (slot_start),
      .i_slot_valid    (slot_valid),
      .i_slot_phase    (slot_phase),
      .i_slot_count    (slot_count),
      .i_reg_x         (reg_x),
      .i_y_valid       (y_valid),
      .i_y             (y),
      .i_y_meta        (y_meta),
      .i_err_valid     (err_valid),
      .i_err           (err),
      .i_err_meta      (err_meta),
      .i_restart       (restart),
      .i_restart_center(cfg.center),
      .i_restart_init  (restart_init),
      .i_restart_gain  ({NPOL{ACQ_GAIN_ONE}}),
      .i_tap_we        (tap_we),
      .i_tap_path      (tap_path),
      .i_tap_idx       (tap_idx),
      .i_tap_wdata     (tap_wdata),
      .o_tap_rdata     (tap_rdata),
      .o_taps          (taps),
      .o_bank_energy   (bank_energy),
      .o_sat           (sat),
      .o_sat_err       (sat_err)
  );

  // Extra fraction bits, seen through the hierarchy
  for (genvar path = 0; path < NPATH; path++) begin : g_extra
    for (genvar k = 0; k < NTAPS; k++) begin : g_tap
      assign extra_re[path][k] = u_dut.g_path[path].g_bank[k/FOLD].u_lane.re_r[k%FOLD][EXTRA_W-1:0];
      assign extra_im[path][k] = u_dut.g_path[path].g_bank[k/FOLD].u_lane.im_r[k%FOLD][EXTRA_W-1:0];
    end
  end

  always #1 clk = ~clk;

  // A restart asks for the committed mode unless a stimulus record overrides it
  function automatic init_mode_e restart_mode();
    return (restart_init_override < 0) ? cfg.init_mode : init_mode_e'(restart_init_override);
  endfunction

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  function automatic smp_t draw(int amplitude);
    if (amplitude == 0) begin
      return '0;
    end
    return smp_t'($signed($urandom_range(2 * amplitude)) - amplitude);
  endfunction

  // Draw the regressor of one phase and record it
  task automatic draw_regressor(int phase);
    smp_t re;
    smp_t im;
    for (int p = 0; p < NPOL; p++) begin
      for (int b = 0; b < NBANK; b++) begin
        re = draw(x_amp);
        im = draw(x_amp);
        reg_x[p][b].re = re;
        reg_x[p][b].im = im;
        write_ints(dump_fd, "X", {
                   longint'(slot_count),
                   longint'(p),
                   longint'(FOLD * b + phase),
                   longint'(re),
                   longint'(im)
                   });
      end
    end
  endtask

  // Draw output and error of a new symbol and schedule them
  task automatic schedule_symbol();
    y_due[y_wr%QUEUE_DEPTH] = cycle + Y_LAT;
    y_cnt[y_wr%QUEUE_DEPTH] = slot_count;
    for (int p = 0; p < NPOL; p++) begin
      smp_t y_re;
      smp_t y_im;
      smp_t e_re;
      smp_t e_im;
      y_re = draw(y_amp);
      y_im = draw(y_amp);
      e_re = draw(e_amp);
      e_im = draw(e_amp);
      y_val[y_wr%QUEUE_DEPTH][p] = '{re: y_re, im: y_im};
      e_val[y_wr%QUEUE_DEPTH][p] = '{re: e_re, im: e_im};
      write_ints(dump_fd, "Y", {
                 longint'(slot_count),
                 longint'(p),
                 longint'(y_re),
                 longint'(y_im),
                 longint'(e_re),
                 longint'(e_im)
                 });
    end
    y_wr++;
  endtask

  // Record the settings of a slot as sampled in its phase 1
  task automatic dump_slot();
    $fdisplay(dump_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %h", slot_count,
              cycle - 1, mode, track, order, cfg.leak_shift, cfg.decim_m1, cfg.freeze, snap_hold,
              restart_seen, cfg.center, cfg.init_mode, restart_init, en, trim);
    write_ints(dump_fd, "P", {
               longint'(slot_count),
               longint'(cfg.step_whiten.shift),
               longint'(cfg.step_whiten.mant),
               longint'(cfg.step_cma.shift),
               longint'(cfg.step_cma.mant),
               longint'(cfg.step_sag.shift),
               longint'(cfg.step_sag.mant),
               longint'(cfg.step_dd.shift),
               longint'(cfg.step_dd.mant),
               longint'(cfg.step_track.shift),
               longint'(cfg.step_track.mant)
               });
  endtask

  // Generate slots of four cycles with random gaps, restart at a slot start on request
  always @(negedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_start <= 1'b0;
      slot_phase <= 2'd0;
      restart    <= 1'b0;
      gap_left   <= 0;
      slots      <= 0;
      slot_count = '0;
      y_rd = y_wr;
      e_rd = y_wr;
      energy_rd = energy_wr;
    end else if (slot_valid && slot_phase != 2'd3) begin
      slot_phase <= slot_phase + 2'd1;
      slot_start <= 1'b0;
      restart    <= 1'b0;
      draw_regressor(int'(slot_phase) + 1);

      // Apply committed settings after phase 0, like a commit at the slot start
      if (slot_phase == 2'd0) begin
        if (cfg_pending) begin
          cfg = next_cfg;
          cfg_pending = 1'b0;
        end
        dump_slot();
        energy_due[energy_wr%8] = cycle - 1 + ENERGY_LAT;
        energy_cnt[energy_wr%8] = slot_count;
        energy_wr++;
      end
    end else if (slot_valid && (gap_max > 0 || halted)) begin
      slot_valid <= 1'b0;
      slot_start <= 1'b0;
      restart    <= 1'b0;
      gap_left   <= halted ? 0 : $urandom_range(gap_max);
    end else if (gap_left > 0 || halted) begin
      if (gap_left > 0) begin
        gap_left <= gap_left - 1;
      end
    end else begin
      slot_count = symcnt_t'(slots);
      slot_valid <= 1'b1;
      slot_start <= 1'b1;
      slot_phase <= 2'd0;
      restart    <= restart_req;
      restart_seen = restart_req;
      restart_req <= 1'b0;
      slots       <= slots + 1;
      mode      = next_mode;
      track     = next_track;
      order     = next_order;
      trim      = next_trim;
      snap_hold = next_snap_hold;
      draw_regressor(0);
      schedule_symbol();
    end
  end

  // Deliver outputs and errors at their latency
  always @(negedge clk) begin
    y_valid = 1'b0;
    err_valid = 1'b0;
    y = '0;
    err = '0;
    y_meta = '0;
    err_meta = '0;
    if (rst_n && y_rd < y_wr && y_due[y_rd%QUEUE_DEPTH] == cycle) begin
      y_valid = 1'b1;
      y = y_val[y_rd%QUEUE_DEPTH];
      y_meta.count = y_cnt[y_rd%QUEUE_DEPTH];
      y_rd++;
    end
    if (rst_n && e_rd < y_wr && y_due[e_rd%QUEUE_DEPTH] + ERR_LAT - Y_LAT == cycle) begin
      err_valid = 1'b1;
      err = e_val[e_rd%QUEUE_DEPTH];
      err_meta.count = y_cnt[e_rd%QUEUE_DEPTH];
      e_rd++;
    end
  end

  // Dump tap changes, restarts, saturation and bank energy in the cycle ending at this edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (restart) begin
        write_ints(dump_fd, "I", {longint'(cycle)});
      end
      if (taps != taps_prev) begin
        write_ints(dump_fd, "U", {longint'(cycle), longint'(prev_valid), longint'(prev_phase)});
      end
      if (sat != '0) begin
        $fdisplay(dump_fd, "O %0d %b", cycle, sat);
      end
      if (sat_err != '0) begin
        $fdisplay(dump_fd, "F %0d %b", cycle, sat_err);
      end
      if (tap_we) begin
        write_ints(dump_fd, "H", {
                   longint'(cycle),
                   longint'(tap_path),
                   longint'(tap_idx),
                   longint'(tap_wdata.re),
                   longint'(tap_wdata.im)
                   });
      end
      if (energy_rd < energy_wr && energy_due[energy_rd%8] == cycle) begin
        if (dump_energy) begin
          for (int q = 0; q < NPATH; q++) begin
            for (int b = 0; b < NBANK; b++) begin
              write_ints(dump_fd, "B", {
                         longint'(energy_cnt[energy_rd%8]),
                         longint'(q),
                         longint'(b),
                         longint'(bank_energy[q][b])
                         });
            end
          end
        end
        energy_rd++;
      end
    end
    taps_prev  <= taps;
    prev_valid <= slot_valid;
    prev_phase <= slot_phase;
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_slots(int count);
    int unsigned target;
    target = slots + count;
    while (slots < target) @(negedge clk);
  endtask

  task automatic host_write(int path, int index, int re, int im);
    tap_we       = 1'b1;
    tap_path     = PATH_IDX_W'(path);
    tap_idx      = TAP_IDX_W'(index);
    tap_wdata.re = tap_t'(re);
    tap_wdata.im = tap_t'(im);
    @(negedge clk);
    tap_we = 1'b0;
  endtask

  // Write a tap in a given cycle of the next slot
  task automatic host_write_at(int path, int index, int re, int im, int offset);
    @(negedge clk);
    while (!(slot_start && slot_valid)) @(negedge clk);
    repeat (offset) @(negedge clk);
    host_write(path, index, re, im);
  endtask

  // Write and read the same tap, sampling the read register one and two cycles after the write
  task automatic host_write_read(int path, int index, int re, int im);
    logic [2*TAP_W-1:0] word;
    host_write(path, index, re, im);
    word = tap_rdata;
    $fdisplay(dump_fd, "D %0d %0d %h", path, index, word);
    @(negedge clk);
    word = tap_rdata;
    $fdisplay(dump_fd, "D %0d %0d %h", path, index, word);
  endtask

  task automatic host_read(int path, int index);
    logic [2*TAP_W-1:0] word;
    tap_path = PATH_IDX_W'(path);
    tap_idx  = TAP_IDX_W'(index);
    @(negedge clk);
    word = tap_rdata;
    $fdisplay(dump_fd, "D %0d %0d %h", path, index, word);
  endtask

  // Request a restart and wait until its slot has ended
  task automatic do_restart();
    restart_req = 1'b1;
    while (restart_req) @(negedge clk);
    idle(6);
  endtask

  task automatic dump_taps();
    logic [  2*TAP_W-1:0] word;
    logic [2*EXTRA_W-1:0] extra;
    write_ints(dump_fd, "Z", {longint'(cycle)});
    for (int path = 0; path < NPATH; path++) begin
      for (int k = 0; k < NTAPS; k++) begin
        word  = taps[path][k];
        extra = {extra_re[path][k], extra_im[path][k]};
        $fdisplay(dump_fd, "T %0d %0d %h %h", path, k, word, extra);
      end
    end
  endtask

  // Read one step register setting
  task automatic set_step(int which, int shift, int mant);
    step_t step;
    step.shift = 5'(shift);
    step.mant  = 4'(mant);
    case (which)
      0: next_cfg.step_whiten = step;
      1: next_cfg.step_cma = step;
      2: next_cfg.step_sag = step;
      3: next_cfg.step_dd = step;
      default: next_cfg.step_track = step;
    endcase
    cfg_pending = 1'b1;
  endtask

  // Read the stimulus file and play it
  task automatic play();
    string code;
    longint f[];
    while ($fscanf(
        stim_fd, "%s", code
    ) == 1) begin
      case (code)
        "C": begin
          need_ints(TB, stim_fd, 3, f);
          cfg.init_mode = init_mode_e'(f[0]);
          cfg.center    = TAP_IDX_W'(f[1]);
          cfg.freeze    = 4'(f[2]);
          next_cfg.init_mode = cfg.init_mode;
          next_cfg.center = cfg.center;
          next_cfg.freeze = cfg.freeze;
          restart_init = restart_mode();
        end
        "O": begin
          need_ints(TB, stim_fd, 1, f);
          restart_init_override = int'(f[0]);
          restart_init = restart_mode();
        end
        "P": begin
          need_ints(TB, stim_fd, 1, f);
          gap_max = int'(f[0]);
        end
        "E": begin
          need_ints(TB, stim_fd, 1, f);
          en = f[0][0];
        end
        "W": begin
          need_ints(TB, stim_fd, 4, f);
          host_write(int'(f[0]), int'(f[1]), int'(f[2]), int'(f[3]));
        end
        "J": begin
          need_ints(TB, stim_fd, 5, f);
          host_write_at(int'(f[0]), int'(f[1]), int'(f[2]), int'(f[3]), int'(f[4]));
        end
        "K": begin
          need_ints(TB, stim_fd, 4, f);
          host_write_read(int'(f[0]), int'(f[1]), int'(f[2]), int'(f[3]));
        end
        "R": begin
          need_ints(TB, stim_fd, 2, f);
          host_read(int'(f[0]), int'(f[1]));
        end
        "I": begin
          write_ints(dump_fd, "M", {longint'(restart_init), longint'(cfg.center)});
          do_restart();
        end
        "Q": begin
          need_ints(TB, stim_fd, 1, f);
          wait_slots(int'(f[0]));
        end
        "G": begin
          need_ints(TB, stim_fd, 1, f);
          idle(int'(f[0]));
        end
        "Z": begin
          dump_taps();
        end
        "X": begin
          need_ints(TB, stim_fd, 1, f);
          rst_n = 1'b0;
          idle(int'(f[0]));
          rst_n = 1'b1;
        end
        "A": begin
          need_ints(TB, stim_fd, 3, f);
          next_mode  = eq_mode_e'(f[0]);
          next_track = f[1][0];
          next_order = order_t'(f[2]);
        end
        "L": begin
          need_ints(TB, stim_fd, 3, f);
          next_cfg.leak_shift = 4'(f[0]);
          next_cfg.decim_m1 = 6'(f[1]);
          next_cfg.freeze = 4'(f[2]);
          cfg_pending = 1'b1;
        end
        "S": begin
          need_ints(TB, stim_fd, 3, f);
          set_step(int'(f[0]), int'(f[1]), int'(f[2]));
        end
        "T": begin
          need_ints(TB, stim_fd, 3, f);
          next_trim[f[0]][f[1]] = f[2][0];
        end
        "N": begin
          need_ints(TB, stim_fd, 1, f);
          next_snap_hold = f[0][0];
        end
        "V": begin
          need_ints(TB, stim_fd, 3, f);
          x_amp = int'(f[0]);
          y_amp = int'(f[1]);
          e_amp = int'(f[2]);
        end
        "B": begin
          need_ints(TB, stim_fd, 1, f);
          dump_energy = f[0][0];
        end
        "H": begin
          need_ints(TB, stim_fd, 1, f);
          halted = f[0][0];
        end
        default: begin
          $display("FAIL unknown stimulus record %s", code);
          $fatal(1, "stimulus");
        end
      endcase
    end
  endtask

  initial begin
    stim_fd = open_arg(TB, "stim", "r");
    dump_fd = open_arg(TB, "dump", "w");

    // Reset
    cfg = '0;
    next_cfg = '0;
    restart_init = INIT_CENTER;
    order = ORDER_QPSK;
    mode = EQ_HOLD;
    track = 1'b0;
    trim = '0;
    snap_hold = 1'b0;
    next_mode = EQ_HOLD;
    next_track = 1'b0;
    next_order = ORDER_QPSK;
    next_trim = '0;
    next_snap_hold = 1'b0;
    reg_x = '0;
    en = 1'b1;
    rst_n = 1'b0;
    tap_we = 1'b0;
    tap_path = '0;
    tap_idx = '0;
    tap_wdata = '0;
    idle(6);
    rst_n = 1'b1;
    idle(3);

    play();
    idle(60);
    $fclose(dump_fd);
    $display("PASS end of stimulus at cycle %0d", cycle);
    $finish;
  end

endmodule
