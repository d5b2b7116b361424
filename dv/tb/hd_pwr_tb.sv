// Power control testbench

module hd_pwr_tb;
  import hd_pkg::*;

  localparam int SCHED = 64;
  localparam int EQ_DELAY = 14;
  localparam int ROT_DELAY = 24;
  localparam int DEC_DELAY = 29;
  localparam int ERR_DELAY = 32;
  localparam int LLR_DELAY = 34;
  localparam int MSE_DELAY = 40;
  localparam int ENERGY_LOW = 300;
  localparam int ENERGY_HIGH = 50000;
  localparam int ENERGY_GROW = 40000;

  // Generate the clock
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Run settings
  int strobe_gap = 1;
  int fd;

  // Unit inputs, driven on the falling edge
  logic rst_n = 1'b0;
  cfg_pwr_t cfg;
  logic idle = 1'b0;
  logic hs_strobe = 1'b0;
  logic hs_last = 1'b0;
  logic slot_valid = 1'b0;
  logic [1:0] slot_phase = '0;
  symcnt_t slot_count = '0;
  logic eq_valid = 1'b0;
  logic rot_valid = 1'b0;
  logic dec_valid = 1'b0;
  logic err_valid = 1'b0;
  logic llr_valid = 1'b0;
  logic track = 1'b0;
  logic [NPOL-1:0][PWR_METRIC_W-1:0] mse = '0;
  logic mse_valid = 1'b0;
  logic restart = 1'b0;
  logic [TAP_IDX_W-1:0] restart_center = TAP_IDX_W'(NTAPS / 2);
  logic [NPATH-1:0][NBANK-1:0][PWR_METRIC_W-1:0] bank_energy;

  // Unit outputs
  logic src_open;
  logic en_front;
  logic en_timing;
  logic en_feq;
  logic en_adapt;
  logic en_carrier;
  logic en_dfe;
  logic en_slicer;
  logic en_acq;
  logic en_mon;
  logic en_out;
  logic [NPATH-1:0][NBANK-1:0] bank_en;
  logic [NPATH-1:0][NBANK-1:0] trim;

  hd_pwr u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_idle          (idle),
      .i_hs_strobe     (hs_strobe),
      .i_hs_last       (hs_last),
      .o_src_open      (src_open),
      .i_slot_valid    (slot_valid),
      .i_slot_phase    (slot_phase),
      .i_slot_count_lsb(slot_count[TRIM_ALIGN_W-1:0]),
      .i_eq_valid      (eq_valid),
      .i_rot_valid     (rot_valid),
      .i_dfe_valid     (rot_valid),
      .i_dec_valid     (dec_valid),
      .i_err_valid     (err_valid),
      .i_llr_valid     (llr_valid),
      .i_track         (track),
      .i_mse           (mse),
      .i_mse_valid     (mse_valid),
      .i_restart       (restart),
      .i_restart_bank  (restart_center[TAP_IDX_W-1:2]),
      .i_bank_energy   (bank_energy),
      .o_en_front      (en_front),
      .o_en_timing     (en_timing),
      .o_en_feq        (en_feq),
      .o_en_adapt      (en_adapt),
      .o_en_carrier    (en_carrier),
      .o_en_dfe        (en_dfe),
      .o_en_slicer     (en_slicer),
      .o_en_acq        (en_acq),
      .o_en_mon        (en_mon),
      .o_en_out        (en_out),
      .o_bank_en       (bank_en),
      .o_trim          (trim)
  );

  // Chain model state
  int unsigned cycle = 0;
  int strobe_wait = 0;
  logic next_last = 1'b0;
  int slot_wait = -1;
  logic in_slot = 1'b0;
  logic [SCHED-1:0] due_eq = '0;
  logic [SCHED-1:0] due_rot = '0;
  logic [SCHED-1:0] due_dec = '0;
  logic [SCHED-1:0] due_err = '0;
  logic [SCHED-1:0] due_llr = '0;
  logic [SCHED-1:0] due_mse = '0;
  int unsigned admitted = 0;
  int unsigned delivered = 0;
  int mse_every = 256;
  logic [NPOL-1:0][PWR_METRIC_W-1:0] mse_level = '0;
  logic [NPATH-1:0][NBANK-1:0][PWR_METRIC_W-1:0] profile;
  logic [NPATH-1:0][NBANK-1:0] trim_seen = '0;
  logic restart_req = 1'b0;
  logic [TAP_IDX_W-1:0] restart_next;

  task automatic draw_profile(input logic cross_high, input int top = ENERGY_HIGH);
    int ref_bank;
    int low_left;
    int low_right;
    ref_bank = int'(restart_center) / 4;
    for (int q = 0; q < NPATH; q++) begin
      logic direct;
      direct = (q == 0) || (q == NPATH - 1);
      low_left = $urandom_range(0, NBANK / 2);
      low_right = $urandom_range(0, NBANK / 2);
      for (int b = 0; b < NBANK; b++) begin
        if (!direct && !cross_high) begin
          profile[q][b] = PWR_METRIC_W'($urandom_range(0, ENERGY_LOW));
        end else if (b < low_left || b >= NBANK - low_right) begin
          profile[q][b] = PWR_METRIC_W'($urandom_range(0, ENERGY_LOW));
        end else begin
          profile[q][b] = PWR_METRIC_W'($urandom_range(ENERGY_LOW + 1, top));
        end
      end
      // Put one strong bank inside a low run now and then
      if ($urandom_range(0, 2) == 0) begin
        profile[q][$urandom_range(0, NBANK-1)] = PWR_METRIC_W'(ENERGY_HIGH);
      end
    end
  endtask

  task automatic fill_profile(input int low, input int high);
    for (int q = 0; q < NPATH; q++) begin
      for (int b = 0; b < NBANK; b++) begin
        profile[q][b] = PWR_METRIC_W'($urandom_range(low, high));
      end
    end
  endtask

  // Drive strobes, slots and the chain valids on the falling edge
  always @(negedge clk) begin
    int slot;
    hs_strobe = 1'b0;
    eq_valid = 1'b0;
    rot_valid = 1'b0;
    dec_valid = 1'b0;
    err_valid = 1'b0;
    llr_valid = 1'b0;
    mse_valid = 1'b0;
    restart = 1'b0;
    slot = int'(cycle % SCHED);

    // Show the energies as the tap store would, zero for a trimmed bank
    for (int q = 0; q < NPATH; q++) begin
      for (int b = 0; b < NBANK; b++) begin
        bank_energy[q][b] = trim[q][b] ? '0 : profile[q][b];
      end
    end

    if (!rst_n) begin
      strobe_wait = 0;
      next_last = 1'b0;
      slot_wait = -1;
      in_slot = 1'b0;
      slot_valid = 1'b0;
      slot_count = '0;
      due_eq = '0;
      due_rot = '0;
      due_dec = '0;
      due_err = '0;
      due_llr = '0;
      due_mse = '0;
    end else begin
      // Half-symbol strobes come while the timing unit runs
      if (!en_timing) begin
        hs_strobe = 1'b0;
      end else if (strobe_wait > 0) begin
        strobe_wait--;
      end else begin
        hs_strobe = 1'b1;
        hs_last = next_last;
        next_last = !next_last;
        strobe_wait = strobe_gap;
        if (hs_last && src_open) begin
          slot_wait = 2;
          admitted++;
        end
      end

      // Run the slot of an admitted pair
      if (in_slot) begin
        if (slot_phase == 2'd3) begin
          in_slot = 1'b0;
          slot_valid = 1'b0;
          slot_count++;
        end else begin
          slot_phase++;
        end
      end
      if (slot_wait == 0) begin
        in_slot = 1'b1;
        slot_valid = 1'b1;
        slot_phase = 2'd0;
        due_eq[(slot+EQ_DELAY)%SCHED] = 1'b1;
        due_rot[(slot+ROT_DELAY)%SCHED] = 1'b1;
        due_dec[(slot+DEC_DELAY)%SCHED] = 1'b1;
        due_err[(slot+ERR_DELAY)%SCHED] = 1'b1;
        due_llr[(slot+LLR_DELAY)%SCHED] = 1'b1;
        if (restart_req) begin
          restart = 1'b1;
          restart_center = restart_next;
          restart_req = 1'b0;
        end
        if ((slot_count % mse_every) == symcnt_t'(mse_every - 1)) begin
          due_mse[(slot+MSE_DELAY)%SCHED] = 1'b1;
        end
      end
      if (slot_wait >= 0) begin
        slot_wait--;
      end

      eq_valid = due_eq[slot];
      rot_valid = due_rot[slot];
      dec_valid = due_dec[slot];
      err_valid = due_err[slot];
      llr_valid = due_llr[slot];
      mse_valid = due_mse[slot];
      due_eq[slot] = 1'b0;
      due_rot[slot] = 1'b0;
      due_dec[slot] = 1'b0;
      due_err[slot] = 1'b0;
      due_llr[slot] = 1'b0;
      due_mse[slot] = 1'b0;
      if (llr_valid) begin
        delivered++;
      end
      if (mse_valid) begin
        mse = mse_level;
      end
    end
  end

  // Record every cycle that matters
  logic [8:0] last_flags = '0;
  always @(posedge clk) begin
    logic [8:0] flags;
    cycle++;
    if (cycle > 2_000_000) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
    flags = {en_front, llr_valid | eq_valid | rot_valid | dec_valid | err_valid, slot_valid,
             hs_last, hs_strobe, src_open, en_feq, idle, rst_n};
    if (flags != last_flags || hs_strobe || slot_valid) begin
      $fdisplay(fd, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle - 1, rst_n, idle, en_feq,
                src_open, hs_strobe, hs_last, slot_valid, flags[7], slot_phase, en_front);
    end
    last_flags = flags;
    if ({en_adapt, en_carrier, en_dfe, en_slicer, en_acq, en_mon, en_out} != {7{en_feq}}) begin
      $fdisplay(fd, "X %0d unit enables differ", cycle - 1);
    end
    if (en_front != en_timing) begin
      $fdisplay(fd, "X %0d sample-rate enables differ", cycle - 1);
    end
    if (bank_en != ~trim) begin
      $fdisplay(fd, "X %0d bank enable is not the inverse of trim", cycle - 1);
    end
    if (rst_n && slot_valid && slot_phase == 2'd3) begin
      $fdisplay(fd, "L %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle - 1,
                slot_count, track, cfg.trim_en, restart_center, cfg.trim_thresh, cfg.release_mse,
                cfg.probe_interval, cfg.retrim_windows, mse[0], mse[NPOL-1], mse_valid,
                cfg.restore_thresh, cfg.trim_rise, cfg.trim_hold, cfg.trim_step);
      if (slot_count[TRIM_ALIGN_W-1:0] == TRIM_DECISION_SLOT) begin
        for (int q = 0; q < NPATH; q++) begin
          for (int b = 0; b < NBANK; b++) begin
            $fdisplay(fd, "N %0d %0d %0d %0d", cycle - 1, q, b, bank_energy[q][b]);
          end
        end
      end
    end
    if (rst_n && mse_valid && !(slot_valid && slot_phase == 2'd3)) begin
      $fdisplay(fd, "M %0d", cycle - 1);
    end
    if (rst_n && restart) begin
      $fdisplay(fd, "R %0d %0d", cycle - 1, restart_center);
    end
    if (trim != trim_seen || !rst_n) begin
      $fdisplay(fd, "Q %0d %0d %0h", cycle - 1, rst_n, trim);
      trim_seen = trim;
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_symbols(input int count);
    symcnt_t target;
    target = slot_count + symcnt_t'(count);
    while (slot_count != target) @(negedge clk);
  endtask

  task automatic idle_round(input int hold_cycles);
    idle = 1'b1;
    wait_cycles(hold_cycles);
    idle = 1'b0;
  endtask

  // Scenario
  initial begin
    string path;
    string mode;
    if (!$value$plusargs("dump=%s", path)) path = "pwr.txt";
    if (!$value$plusargs("mode=%s", mode)) mode = "idle";
    void'($value$plusargs("strobe_gap=%d", strobe_gap));
    fd = $fopen(path, "w");
    $fdisplay(fd, "G %0d %0d %0d %0d", NPATH, NBANK, PWR_DRAIN_CYCLES, PWR_WAKE_CYCLES);
    cfg = '0;
    cfg.trim_en = 1'b1;
    cfg.trim_thresh = PWR_METRIC_W'(ENERGY_LOW + 1);
    cfg.release_mse = PWR_METRIC_W'(5000);
    cfg.probe_interval = PWR_METRIC_W'(3000);
    cfg.retrim_windows = 4'd2;
    cfg.restore_thresh = PWR_METRIC_W'(ENERGY_GROW);
    cfg.trim_rise = 3'd1;
    cfg.trim_hold = 4'd2;
    cfg.trim_step = 4'd3;
    mse_level = '0;
    draw_profile(1'b0);
    wait_cycles(4);
    rst_n = 1'b1;

    if (mode == "idle") begin
      $display("[tb] idle entry and exit at strobe gap %0d", strobe_gap);
      for (int round = 0; round < 40; round++) begin
        wait_cycles($urandom_range(20, 400));
        idle_round($urandom_range(1, 300));
      end
      $display("[tb] idle dropped in each step of the sequence");
      for (int round = 0; round < 40; round++) begin
        wait_cycles($urandom_range(30, 200));
        idle_round($urandom_range(1, 90));
      end
      $display("[tb] resets during idle");
      for (int round = 0; round < 6; round++) begin
        idle = 1'b1;
        wait_cycles($urandom_range(100, 300));
        rst_n = 1'b0;
        wait_cycles($urandom_range(1, 8));
        rst_n = 1'b1;
        wait_cycles($urandom_range(100, 300));
        idle = 1'b0;
        wait_cycles($urandom_range(50, 200));
      end
    end else begin
      $display("[tb] trimming outside tracking, then in tracking");
      wait_symbols(400);
      track = 1'b1;
      wait_symbols(1200);
      $display("[tb] rain fade: cross energies rise and the MSE passes the release level");
      draw_profile(1'b1);
      mse_level = {NPOL{PWR_METRIC_W'(9000)}};
      wait_symbols(600);
      mse_level = '0;
      wait_symbols(2000);
      $display("[tb] energy rises at the edge banks");
      restart_next = restart_center;
      restart_req = 1'b1;
      while (restart_req) @(negedge clk);
      draw_profile(1'b1, 2000);
      wait_symbols(2400);
      fill_profile(ENERGY_HIGH, ENERGY_HIGH);
      wait_symbols(600);
      $display("[tb] MSE between the trim and restore levels");
      mse_level = {NPOL{PWR_METRIC_W'(4000)}};
      fill_profile(0, ENERGY_LOW);
      wait_symbols(800);
      $display("[tb] trimming without hold or step");
      mse_level = '0;
      cfg.trim_hold = 4'd0;
      cfg.trim_step = 4'd0;
      wait_symbols(800);
      cfg.trim_hold = 4'd1;
      cfg.trim_step = 4'd1;
      $display("[tb] restart with a new centre");
      restart_next = TAP_IDX_W'($urandom_range(4, NTAPS - 5));
      restart_req = 1'b1;
      while (restart_req) @(negedge clk);
      draw_profile(1'b0);
      wait_symbols(1500);
      $display("[tb] probe interval");
      wait_symbols(3500);
      $display("[tb] tracking lost, then trimming disabled");
      track = 1'b0;
      wait_symbols(300);
      track = 1'b1;
      wait_symbols(1500);
      cfg.trim_en = 1'b0;
      wait_symbols(300);
      cfg.trim_en = 1'b1;
      wait_symbols(1200);
      $display("[tb] MSE rise of the last polarization after a cut, which takes the cut back");
      mse_level[NPOL-1] = PWR_METRIC_W'(2000);
      wait_symbols(600);
      mse_level = '0;
      wait_symbols(300);
      $display("[tb] reset while banks are trimmed");
      rst_n = 1'b0;
      wait_cycles(3);
      rst_n = 1'b1;
      wait_symbols(1000);
    end
    wait_cycles(200);
    $fdisplay(fd, "D %0d %0d", admitted, delivered);
    $display("[tb] done at cycle %0d, %0d symbols in, %0d out", cycle, admitted, delivered);
    $fclose(fd);
    $finish;
  end

endmodule
