// Acquisition sequencer unit testbench

`timescale 1ns / 1ps

module hd_acq_tb;
  import hd_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int FIRST_SLOT = 8;
  localparam int DRAIN_CYCLES = 200;
  localparam int NCFG = 58;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_t cfg;
  logic run;
  logic idle;
  logic host_restart;
  logic slot_start;
  logic slot_valid;
  logic [1:0] slot_phase;
  symcnt_t slot_count;
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;
  logic eq_valid;
  cplx_t [NPOL-1:0] eq_y;
  meta_t eq_meta;
  logic dec_valid;
  cplx_t [NPOL-1:0] dec_err;
  meta_t dec_meta;
  logic llr_valid;
  meta_t llr_meta;

  eq_mode_e eq_mode;
  logic track;
  logic fd_mode;
  step_t step_cma;
  car_set_e car_set;
  car_fe_ctl_t fe_ctl;
  logic restart;
  logic [NPOL-1:0] restart_keep;
  logic [TAP_IDX_W-1:0] restart_center;
  init_mode_e restart_init;
  acq_gain_t [NPOL-1:0] restart_gain;
  logic [NPOL-1:0] lock;
  logic [NPOL-1:0] lock_stream;
  logic [NPOL-1:0][ACQ_METRIC_W-1:0] mse;
  logic mse_valid;
  logic [NPOL-1:0][ACQ_METRIC_W-1:0] disp;
  acq_state_e state;
  logic [ACQ_COUNT_W-1:0] restarts;
  logic fail;
  logic [NPOL-1:0] sat;

  always #1 clk = ~clk;

  hd_acq u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_test_en       (1'b0),
      .i_en            (1'b1),
      .i_cfg           (cfg),
      .i_run           (run),
      .i_idle          (idle),
      .i_host_restart  (host_restart),
      .i_slot_start    (slot_start),
      .i_slot_valid    (slot_valid),
      .i_slot_phase    (slot_phase),
      .i_slot_count    (slot_count),
      .i_taps          (taps),
      .i_eq_valid      (eq_valid),
      .i_eq_y          (eq_y),
      .i_eq_meta       (eq_meta),
      .i_dec_valid     (dec_valid),
      .i_dec_err       (dec_err),
      .i_dec_meta      (dec_meta),
      .i_llr_valid     (llr_valid),
      .i_llr_meta      (llr_meta),
      .i_dfe_valid     (eq_valid),
      .i_dfe_count     (eq_meta.count),
      .i_guard_loss    ('0),
      .o_eq_mode       (eq_mode),
      .o_track         (track),
      .o_fd_mode       (fd_mode),
      .o_step_cma      (step_cma),
      .o_car_set       (car_set),
      .o_fe_ctl        (fe_ctl),
      .o_restart       (restart),
      .o_restart_keep  (restart_keep),
      .o_restart_center(restart_center),
      .o_restart_init  (restart_init),
      .o_restart_gain  (restart_gain),
      .o_lock          (lock),
      .o_lock_stream   (lock_stream),
      .o_mse           (mse),
      .o_mse_valid     (mse_valid),
      .o_disp          (disp),
      .o_state         (state),
      .o_restarts      (restarts),
      .o_fail          (fail),
      .o_sat           (sat)
  );

  // Hold the stimulus in memory, one entry per symbol
  int nsym;
  int eq_latency;
  int dec_latency;
  int llr_latency;
  int slot_cycle[];
  bit sym_run[];
  bit sym_idle[];
  bit sym_restart[];
  bit sym_tag[];
  cplx_t sym_y[][NPOL];
  cplx_t sym_e[][NPOL];
  int sym_cfg[][NCFG];
  int tap_first[];
  int tap_count[];
  int tap_path[$];
  int tap_index[$];
  int tap_re[$];
  int tap_im[$];
  int init_cfg[NCFG];

  string stim_path;
  string dump_path;
  int stim_fd;
  int dump_fd;
  int cycle = 0;
  int slots_done = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Build a committed set from its field list
  function automatic cfg_t make_cfg(input int fields[NCFG]);
    cfg_t value;
    value = '0;
    value.acq.seq_en = fields[0][0];
    value.acq.auto_retry = fields[1][0];
    value.acq.max_restarts = 4'(fields[2]);
    value.acq.metric_win = 4'(fields[3]);
    value.acq.lock_windows = 4'(fields[4]);
    value.acq.loss_windows = 4'(fields[5]);
    value.acq.t_settle = 24'(fields[6]);
    value.acq.t_whiten = 24'(fields[7]);
    value.acq.t_cma = 24'(fields[8]);
    value.acq.t_sag = 24'(fields[9]);
    value.acq.t_dd = 24'(fields[10]);
    value.acq.t_holdoff = 24'(fields[11]);
    value.acq.mse_lock = 24'(fields[12]);
    value.acq.mse_loss = 24'(fields[13]);
    value.acq.disp_open = 24'(fields[14]);
    value.acq.kurt_frac = 16'(fields[15]);
    value.acq.line_frac = 16'(fields[16]);
    value.acq.det_frac = 16'(fields[17]);
    for (int k = 0; k < 8; k++) begin
      value.acq.center_list[k] = TAP_IDX_W'(fields[18+k]);
    end
    value.adapt.mode = eq_mode_e'(fields[26]);
    value.adapt.center = TAP_IDX_W'(fields[27]);
    value.adapt.init_mode = init_mode_e'(fields[28]);
    value.carrier.fd_en = fields[29][0];
    value.slicer.order = order_t'(fields[30]);
    value.acq.mse_dd = 24'(fields[31]);
    value.acq.gear_en = fields[32][0];
    value.acq.car_sched = fields[33][0];
    for (int g = 0; g < ACQ_GEARS; g++) begin
      value.acq.step_gear[g].mant = 4'(fields[34+2*g]);
      value.acq.step_gear[g].shift = 5'(fields[35+2*g]);
    end
    for (int g = 0; g < ACQ_GEARS - 1; g++) begin
      value.acq.disp_gear[g] = 24'(fields[42+g]);
    end
    value.adapt.step_cma.mant = 4'(fields[45]);
    value.adapt.step_cma.shift = 5'(fields[46]);
    value.carrier.fe_en = fields[47][0];
    value.carrier.fe_last = 2'(fields[48]);
    value.carrier.fe_start = 16'(fields[49]);
    for (int s = 0; s < CAR_FE_STAGES; s++) begin
      value.carrier.fe_stage[s].b = CAR_FE_B_W'(fields[50+2*s]);
      value.carrier.fe_stage[s].n = CAR_FE_N_W'(fields[51+2*s]);
    end
    return value;
  endfunction

  // Read the whole stimulus file
  task automatic load_stimulus();
    int gap;
    int flag;
    int path;
    int index;
    int re;
    int im;
    int ntap;
    void'($fscanf(stim_fd, "%d %d %d %d", nsym, eq_latency, dec_latency, llr_latency));
    for (int f = 0; f < NCFG; f++) begin
      void'($fscanf(stim_fd, "%d", init_cfg[f]));
    end
    slot_cycle = new[nsym];
    sym_run = new[nsym];
    sym_idle = new[nsym];
    sym_restart = new[nsym];
    sym_tag = new[nsym];
    sym_y = new[nsym];
    sym_e = new[nsym];
    sym_cfg = new[nsym];
    tap_first = new[nsym];
    tap_count = new[nsym];
    for (int n = 0; n < nsym; n++) begin
      void'($fscanf(stim_fd, "%d", gap));
      slot_cycle[n] = (n == 0) ? FIRST_SLOT + gap : slot_cycle[n-1] + 4 + gap;
      void'($fscanf(stim_fd, "%d", flag));
      sym_run[n] = flag[0];
      void'($fscanf(stim_fd, "%d", flag));
      sym_idle[n] = flag[0];
      void'($fscanf(stim_fd, "%d", flag));
      sym_restart[n] = flag[0];
      void'($fscanf(stim_fd, "%d", flag));
      sym_tag[n] = flag[0];
      for (int p = 0; p < NPOL; p++) begin
        void'($fscanf(stim_fd, "%d %d", re, im));
        sym_y[n][p].re = smp_t'(re);
        sym_y[n][p].im = smp_t'(im);
      end
      for (int p = 0; p < NPOL; p++) begin
        void'($fscanf(stim_fd, "%d %d", re, im));
        sym_e[n][p].re = smp_t'(re);
        sym_e[n][p].im = smp_t'(im);
      end
      if (sym_tag[n]) begin
        for (int f = 0; f < NCFG; f++) begin
          void'($fscanf(stim_fd, "%d", sym_cfg[n][f]));
        end
      end
      void'($fscanf(stim_fd, "%d", ntap));
      tap_first[n] = tap_path.size();
      tap_count[n] = ntap;
      for (int t = 0; t < ntap; t++) begin
        void'($fscanf(stim_fd, "%d %d %d %d", path, index, re, im));
        tap_path.push_back(path);
        tap_index.push_back(index);
        tap_re.push_back(re);
        tap_im.push_back(im);
      end
    end
  endtask

  // Wait for the negative edge that starts a given cycle
  task automatic wait_cycle(input int target);
    while (cycle < target) begin
      @(negedge clk);
    end
  endtask

  // Drive slots, run and idle levels, host restarts, commits and taps
  task automatic drive_slots();
    for (int n = 0; n < nsym; n++) begin
      wait_cycle(slot_cycle[n]);
      for (int t = tap_first[n]; t < tap_first[n] + tap_count[n]; t++) begin
        taps[tap_path[t]][tap_index[t]].re = tap_t'(tap_re[t]);
        taps[tap_path[t]][tap_index[t]].im = tap_t'(tap_im[t]);
      end
      run = sym_run[n];
      idle = sym_idle[n];
      host_restart = sym_restart[n];
      slot_valid = 1'b1;
      slot_start = 1'b1;
      slot_phase = 2'd0;
      slot_count = symcnt_t'(n);
      @(negedge clk);
      idle = 1'b0;
      host_restart = 1'b0;
      slot_start = 1'b0;
      if (sym_tag[n]) begin
        cfg = make_cfg(sym_cfg[n]);
      end
      for (int phase = 1; phase < 4; phase++) begin
        slot_phase = 2'(phase);
        @(negedge clk);
      end
      slot_valid = 1'b0;
      slots_done++;
    end
  endtask

  task automatic drive_eq();
    for (int n = 0; n < nsym; n++) begin
      wait_cycle(slot_cycle[n] + eq_latency);
      eq_valid = 1'b1;
      eq_meta.count = symcnt_t'(n);
      eq_meta.tag = sym_tag[n];
      for (int p = 0; p < NPOL; p++) begin
        eq_y[p] = sym_y[n][p];
      end
      @(negedge clk);
      eq_valid = 1'b0;
      eq_meta.tag = 1'b0;
    end
  endtask

  task automatic drive_dec();
    for (int n = 0; n < nsym; n++) begin
      wait_cycle(slot_cycle[n] + dec_latency);
      dec_valid = 1'b1;
      dec_meta.count = symcnt_t'(n);
      dec_meta.tag = sym_tag[n];
      for (int p = 0; p < NPOL; p++) begin
        dec_err[p] = sym_e[n][p];
      end
      @(negedge clk);
      dec_valid = 1'b0;
      dec_meta.tag = 1'b0;
    end
  endtask

  task automatic drive_llr();
    for (int n = 0; n < nsym; n++) begin
      wait_cycle(slot_cycle[n] + llr_latency);
      llr_valid = 1'b1;
      llr_meta.count = symcnt_t'(n);
      llr_meta.tag = sym_tag[n];
      @(negedge clk);
      llr_valid = 1'b0;
      llr_meta.tag = 1'b0;
    end
  endtask

  // Record the outputs of every slot and stream symbol
  // The restart and failure pulses come in the slot-start cycle, the rest is read one cycle later
  logic restart_seen;
  logic fail_seen;
  logic [NPOL-1:0] keep_seen;

  always @(negedge clk) begin
    if (slot_start) begin
      restart_seen = restart;
      fail_seen = fail;
      keep_seen = restart_keep;
    end
    if (rst_n && slot_valid && slot_phase == 2'd1) begin
      $fwrite(dump_fd, "C %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", slot_count, int'(eq_mode),
              fd_mode, track, restart_seen, int'(restart_center), int'(restart_init), fail_seen,
              int'(state), int'(restarts));
      for (int p = 0; p < NPOL; p++) begin
        $fwrite(dump_fd, " %0d", lock[p]);
      end
      for (int p = 0; p < NPOL; p++) begin
        $fwrite(dump_fd, " %0d", restart_gain[p]);
      end
      $fwrite(dump_fd, " %0d %0d %0d", step_cma.mant, step_cma.shift, int'(car_set));
      $fwrite(dump_fd, " %0d %0d %0d %0d %0d %0d %0d", fe_ctl.quiet, fe_ctl.acc, fe_ctl.block_end,
              fe_ctl.first_block, fe_ctl.stage_end, fe_ctl.b, fe_ctl.load);
      for (int p = 0; p < NPOL; p++) begin
        $fwrite(dump_fd, " %0d", keep_seen[p]);
      end
      $fwrite(dump_fd, "\n");
    end
    if (rst_n && !slot_start && (restart || fail)) begin
      $fatal(1, "hd_acq_tb: restart or failure outside a slot start");
    end
    if (rst_n && !restart && restart_keep != '0) begin
      $fatal(1, "hd_acq_tb: keep flag without a restart");
    end
    if (rst_n && llr_valid) begin
      $fwrite(dump_fd, "T %0d", llr_meta.count);
      for (int p = 0; p < NPOL; p++) begin
        $fwrite(dump_fd, " %0d", lock_stream[p]);
      end
      $fwrite(dump_fd, "\n");
    end
    if (rst_n && mse_valid) begin
      $fwrite(dump_fd, "W");
      for (int p = 0; p < NPOL; p++) begin
        $fwrite(dump_fd, " %0d %0d", mse[p], disp[p]);
      end
      $fwrite(dump_fd, "\n");
    end
    for (int p = 0; p < NPOL; p++) begin
      if (rst_n && sat[p]) begin
        $fdisplay(dump_fd, "S %0d %0d", cycle, p);
      end
    end
  end

  initial begin
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "hd_acq_tb: +stim= missing");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "hd_acq_tb: +dump= missing");
    stim_fd = $fopen(stim_path, "r");
    if (stim_fd == 0) $fatal(1, "hd_acq_tb: cannot open %s", stim_path);
    dump_fd = $fopen(dump_path, "w");
    if (dump_fd == 0) $fatal(1, "hd_acq_tb: cannot open %s", dump_path);

    // Load and reset
    load_stimulus();
    $display("hd_acq_tb: %0d symbols loaded", nsym);
    cfg = make_cfg(init_cfg);
    taps = '0;
    run = 1'b0;
    idle = 1'b0;
    host_restart = 1'b0;
    slot_start = 1'b0;
    slot_valid = 1'b0;
    slot_phase = '0;
    slot_count = '0;
    eq_valid = 1'b0;
    eq_y = '0;
    eq_meta = '0;
    dec_valid = 1'b0;
    dec_err = '0;
    dec_meta = '0;
    llr_valid = 1'b0;
    llr_meta = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Run the streams side by side
    fork
      drive_slots();
      drive_eq();
      drive_dec();
      drive_llr();
    join
    repeat (DRAIN_CYCLES) @(negedge clk);
    $display("hd_acq_tb: %0d slots in %0d cycles", slots_done, cycle);
    $fclose(dump_fd);
    $finish;
  end

endmodule
