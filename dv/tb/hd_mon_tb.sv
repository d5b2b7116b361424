// Monitor testbench

module hd_mon_tb;
  import hd_pkg::*;

  localparam int EQ_DELAY = 14;
  localparam int ROT_DELAY = 24;
  localparam int DEC_DELAY = 29;
  localparam int SCHED = 64;
  localparam int MER_LATENCY = 10;
  localparam int SAT_LATENCY = 5;
  localparam int ACTION_NONE = 0;
  localparam int ACTION_CAPTURE = 1;
  localparam int ACTION_SNAPSHOT = 2;
  localparam int ACTION_BOTH = 3;

  // Generate the clock
  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Run settings
  int gap_min = 0;
  int gap_max = 1;
  int unsigned max_cycles = 12_000_000;
  int fd;

  // Unit inputs, driven on the falling edge
  logic rst_n = 1'b0;
  logic en = 1'b1;
  cfg_mon_t cfg;
  logic slot_valid = 1'b0;
  logic [1:0] slot_phase = '0;
  symcnt_t slot_count = '0;
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;
  ctap_t [NPOL-1:0][DFE_TAPS-1:0] dfe_taps;
  logic eq_valid = 1'b0;
  cplx_t [NPOL-1:0] eq_y;
  symcnt_t eq_count;
  logic rot_valid = 1'b0;
  cplx_t [NPOL-1:0] rot_z;
  symcnt_t rot_count;
  logic dec_valid = 1'b0;
  cplx_t [NPOL-1:0] dec;
  cplx_t [NPOL-1:0] dec_err;
  meta_t dec_meta;
  logic capture = 1'b0;
  logic snapshot = 1'b0;
  logic cap_rd = 1'b0;
  logic [CAP_ADDR_W-1:0] cap_addr = '0;

  // Unit outputs
  logic [CAP_WORD_W-1:0] cap_rdata;
  logic cap_rvalid;
  logic cap_busy;
  logic snap_hold;
  logic [NPOL-1:0][MER_W-1:0] mer;
  logic [NPOL-1:0][MER_MEAN_W-1:0] mer_err;
  logic [NPOL-1:0][MER_MEAN_W-1:0] mer_sig;
  logic capture_done;
  logic snapshot_done;
  logic [NPOL-1:0] sat;

  hd_mon u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_en      (1'b0),
      .i_en           (en),
      .i_cfg          (cfg),
      .i_slot_valid   (slot_valid),
      .i_slot_phase   (slot_phase),
      .i_slot_count   (slot_count),
      .i_taps         (taps),
      .i_dfe_taps     (dfe_taps),
      .i_eq_valid     (eq_valid),
      .i_eq_y         (eq_y),
      .i_eq_count     (eq_count),
      .i_rot_valid    (rot_valid),
      .i_rot_z        (rot_z),
      .i_rot_count    (rot_count),
      .i_dec_valid    (dec_valid),
      .i_dec          (dec),
      .i_dec_err      (dec_err),
      .i_dec_meta     (dec_meta),
      .i_capture      (capture),
      .i_snapshot     (snapshot),
      .i_cap_rd       (cap_rd),
      .i_cap_addr     (cap_addr),
      .o_cap_rdata    (cap_rdata),
      .o_cap_rvalid   (cap_rvalid),
      .o_cap_busy     (cap_busy),
      .o_snap_hold    (snap_hold),
      .o_mer          (mer),
      .o_mer_err      (mer_err),
      .o_mer_sig      (mer_sig),
      .o_capture_done (capture_done),
      .o_snapshot_done(snapshot_done),
      .o_sat          (sat)
  );

  // Stimulus state
  int unsigned cycle = 0;
  int gap_left = 0;
  logic in_slot = 1'b0;
  logic big_errors = 1'b0;
  logic taps_due = 1'b0;
  int action_next = ACTION_NONE;
  int action_point = 0;
  int action_pol = 0;
  int win_next = -1;
  logic win_due = 1'b0;
  logic read_at_action = 1'b0;
  int unsigned read_start = 0;
  int read_addr = 0;
  symcnt_t tag_count = '1;
  logic tag_armed = 1'b0;
  int unsigned dump_taps_slot = '1;
  symcnt_t sched_eq[SCHED];
  symcnt_t sched_rot[SCHED];
  symcnt_t sched_dec[SCHED];
  logic [SCHED-1:0] busy_eq = '0;
  logic [SCHED-1:0] busy_rot = '0;
  logic [SCHED-1:0] busy_dec = '0;
  localparam int RING = 64;
  cplx_t sym_eq[RING][NPOL];
  cplx_t sym_rot[RING][NPOL];
  cplx_t sym_dec[RING][NPOL];
  cplx_t sym_err[RING][NPOL];
  logic sym_tag[RING];
  logic read_req = 1'b0;
  symcnt_t mer_sym[SCHED];
  symcnt_t before_sym[SCHED];
  symcnt_t sat_sym[SCHED];
  logic [SCHED-1:0] out_due = '0;
  logic [SCHED-1:0] sat_due = '0;
  logic [SCHED-1:0] before_due = '0;

  function automatic smp_t rand_smp(input int limit);
    return smp_t'($signed($urandom_range(0, 2 * limit)) - limit);
  endfunction

  function automatic smp_t rand_level();
    int index;
    index = $urandom_range(0, 15);
    return smp_t'((2 * index - 15) * LEVEL_A[3]);
  endfunction

  task automatic draw_taps();
    for (int q = 0; q < NPATH; q++) begin
      for (int k = 0; k < NTAPS; k++) begin
        taps[q][k].re = tap_t'($urandom);
        taps[q][k].im = tap_t'($urandom);
      end
    end
    for (int p = 0; p < NPOL; p++) begin
      for (int k = 0; k < DFE_TAPS; k++) begin
        dfe_taps[p][k].re = tap_t'($urandom);
        dfe_taps[p][k].im = tap_t'($urandom);
      end
    end
  endtask

  task automatic new_symbol(input symcnt_t n);
    for (int p = 0; p < NPOL; p++) begin
      sym_eq[n%RING][p].re = rand_smp(32767);
      sym_eq[n%RING][p].im = rand_smp(32767);
      sym_rot[n%RING][p].re = rand_smp(32767);
      sym_rot[n%RING][p].im = rand_smp(32767);
      sym_dec[n%RING][p].re = rand_level();
      sym_dec[n%RING][p].im = rand_level();
      if (big_errors) begin
        sym_err[n%RING][p].re = $urandom_range(0, 1) ? smp_t'(-32768) : smp_t'(32767);
        sym_err[n%RING][p].im = rand_smp(32767);
      end else begin
        sym_err[n%RING][p].re = rand_smp(400);
        sym_err[n%RING][p].im = rand_smp(400);
      end
      $fdisplay(fd, "Y %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", n, p,
                int'(sym_eq[n%RING][p].re), int'(sym_eq[n%RING][p].im),
                int'(sym_rot[n%RING][p].re), int'(sym_rot[n%RING][p].im),
                int'(sym_dec[n%RING][p].re), int'(sym_dec[n%RING][p].im),
                int'(sym_err[n%RING][p].re), int'(sym_err[n%RING][p].im));
    end
    sym_tag[n%RING] = tag_armed && (n == tag_count);
  endtask

  // Drive slots, symbols and actions on the falling edge
  always @(negedge clk) begin
    int slot;
    capture  = 1'b0;
    snapshot = 1'b0;
    eq_valid = 1'b0;
    rot_valid = 1'b0;
    dec_valid = 1'b0;
    dec_meta.tag = 1'b0;

    // Issue a requested host read for one cycle
    cap_rd = 1'b0;
    if (read_req) begin
      cap_rd = 1'b1;
      cap_addr = CAP_ADDR_W'(read_addr);
      read_start = cycle;
      read_req = 1'b0;
    end

    // Commit a new window length, visible from the cycle after the tagged slot start
    if (win_due) begin
      cfg.mer_win = MER_WIN_W'(win_next);
      win_due = 1'b0;
    end

    // Apply the tap change due from the last slot end
    if (taps_due) begin
      draw_taps();
      taps_due = 1'b0;
    end

    if (!rst_n) begin
      in_slot = 1'b0;
      slot_valid = 1'b0;
      slot_count = '0;
      gap_left = 2;
    end else if (in_slot && slot_phase != 2'd3) begin
      slot_phase++;
    end else begin
      if (in_slot) begin
        in_slot = 1'b0;
        slot_valid = 1'b0;
        slot_count++;
        gap_left = $urandom_range(gap_min, gap_max);
      end
      if (gap_left > 0) begin
        gap_left--;
      end else begin
        in_slot = 1'b1;
        slot_valid = 1'b1;
        slot_phase = 2'd0;
        new_symbol(slot_count);
        if (sym_tag[slot_count%RING]) begin
          win_due = 1'b1;
        end
        slot = int'(cycle % SCHED);
        sched_eq[(slot+EQ_DELAY)%SCHED] = slot_count;
        busy_eq[(slot+EQ_DELAY)%SCHED] = 1'b1;
        sched_rot[(slot+ROT_DELAY)%SCHED] = slot_count;
        busy_rot[(slot+ROT_DELAY)%SCHED] = 1'b1;
        sched_dec[(slot+DEC_DELAY)%SCHED] = slot_count;
        busy_dec[(slot+DEC_DELAY)%SCHED] = 1'b1;
        if (action_next != ACTION_NONE) begin
          capture  = (action_next == ACTION_CAPTURE) || (action_next == ACTION_BOTH);
          snapshot = (action_next == ACTION_SNAPSHOT) || (action_next == ACTION_BOTH);
          $fdisplay(fd, "A %0d %0d %0d %0d %0d", cycle, action_next, slot_count, action_point,
                    action_pol);
          if (snapshot) begin
            dump_taps_slot = slot_count + 1'b1;
          end
          if (read_at_action) begin
            cap_rd = 1'b1;
            cap_addr = CAP_ADDR_W'(read_addr);
            read_start = cycle;
            read_at_action = 1'b0;
          end
          action_next = ACTION_NONE;
        end
        if (slot_count == dump_taps_slot) begin
          for (int q = 0; q < NPATH; q++) begin
            for (int k = 0; k < NTAPS; k++) begin
              $fdisplay(fd, "W %0d %0d %0d %0d %0d", slot_count, q, k, int'(taps[q][k].re),
                        int'(taps[q][k].im));
            end
          end
          for (int p = 0; p < NPOL; p++) begin
            for (int k = 0; k < DFE_TAPS; k++) begin
              $fdisplay(fd, "F %0d %0d %0d %0d %0d", slot_count, p, k, int'(dfe_taps[p][k].re),
                        int'(dfe_taps[p][k].im));
            end
          end
        end
      end
    end

    // Drive the scheduled outputs of the chain
    slot = int'(cycle % SCHED);
    if (busy_eq[slot]) begin
      eq_valid = 1'b1;
      eq_count = sched_eq[slot];
      for (int p = 0; p < NPOL; p++) eq_y[p] = sym_eq[eq_count%RING][p];
      busy_eq[slot] = 1'b0;
      $fdisplay(fd, "V %0d 0 %0d", eq_count, cycle);
    end else begin
      eq_count = symcnt_t'($urandom);
      for (int p = 0; p < NPOL; p++) eq_y[p] = cplx_t'($urandom);
    end
    if (busy_rot[slot]) begin
      rot_valid = 1'b1;
      rot_count = sched_rot[slot];
      for (int p = 0; p < NPOL; p++) rot_z[p] = sym_rot[rot_count%RING][p];
      busy_rot[slot] = 1'b0;
      $fdisplay(fd, "V %0d 1 %0d", rot_count, cycle);
    end else begin
      rot_count = symcnt_t'($urandom);
      for (int p = 0; p < NPOL; p++) rot_z[p] = cplx_t'($urandom);
    end
    if (busy_dec[slot]) begin
      dec_valid = 1'b1;
      dec_meta.count = sched_dec[slot];
      dec_meta.tag = sym_tag[dec_meta.count%RING];
      for (int p = 0; p < NPOL; p++) begin
        dec[p] = sym_dec[dec_meta.count%RING][p];
        dec_err[p] = sym_err[dec_meta.count%RING][p];
      end
      busy_dec[slot] = 1'b0;
      mer_sym[(slot+MER_LATENCY)%SCHED] = dec_meta.count;
      out_due[(slot+MER_LATENCY)%SCHED] = 1'b1;
      before_sym[(slot+MER_LATENCY-1)%SCHED] = dec_meta.count;
      before_due[(slot+MER_LATENCY-1)%SCHED] = 1'b1;
      sat_sym[(slot+SAT_LATENCY)%SCHED] = dec_meta.count;
      sat_due[(slot+SAT_LATENCY)%SCHED] = 1'b1;
      $fdisplay(fd, "V %0d 2 %0d", dec_meta.count, cycle);
      if (dec_meta.tag) begin
        $fdisplay(fd, "K %0d %0d", dec_meta.count, cfg.mer_win);
      end
    end else begin
      dec_meta = meta_t'({$urandom, 1'b0});
      for (int p = 0; p < NPOL; p++) begin
        dec[p] = cplx_t'($urandom);
        dec_err[p] = cplx_t'($urandom);
      end
    end
  end

  // Record the outputs
  logic busy_last = 1'b0;
  always @(posedge clk) begin
    int slot;
    int mer_value;
    cycle++;
    if (cycle > max_cycles) begin
      $fatal(1, "watchdog: %0d cycles without finishing", cycle);
    end
    if (rst_n) begin
      slot = int'((cycle - 1) % SCHED);
      for (int p = 0; p < NPOL; p++) begin
        mer_value = int'($signed(mer[p]));
        if (out_due[slot]) begin
          $fdisplay(fd, "O %0d %0d %0d %0d %0d", mer_sym[slot], p, mer_value, mer_err[p],
                    mer_sig[p]);
        end
        if (before_due[slot]) begin
          $fdisplay(fd, "B %0d %0d %0d %0d %0d", before_sym[slot], p, mer_value, mer_err[p],
                    mer_sig[p]);
        end
      end
      out_due[slot] = 1'b0;
      before_due[slot] = 1'b0;
      if (sat_due[slot]) begin
        $fdisplay(fd, "T %0d %0d", sat_sym[slot], sat);
        sat_due[slot] = 1'b0;
      end else if (sat != '0) begin
        $fdisplay(fd, "X %0d sat pulse outside its symbol", cycle - 1);
      end
      if (cap_rvalid) begin
        $fdisplay(fd, "R %0d %0d %0d %0d", read_start, read_addr, cap_rdata, cycle - 1 - read_start);
      end
      if (capture_done) $fdisplay(fd, "E %0d capture", cycle - 1);
      if (snapshot_done) $fdisplay(fd, "E %0d snapshot", cycle - 1);
      if (cap_busy != busy_last) $fdisplay(fd, "U %0d %0d", cycle - 1, cap_busy);
      busy_last = cap_busy;
      if (slot_valid && (slot_phase == 2'd0 || slot_phase == 2'd3)) begin
        $fdisplay(fd, "H %0d %0d %0d %0d", slot_count, slot_phase, snap_hold, cycle - 1);
      end
      if (slot_valid && slot_phase == 2'd3 && !snap_hold) begin
        taps_due = 1'b1;
      end
    end
  end

  // Host access
  task automatic read_word(input int addr);
    read_addr = addr;
    read_req  = 1'b1;
    while (read_req) @(negedge clk);
    @(negedge clk);
    while (!cap_rvalid) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic read_all();
    $display("[tb] reading %0d capture words", CAP_DEPTH);
    for (int a = 0; a < CAP_DEPTH; a++) begin
      read_word(a);
    end
  endtask

  task automatic wait_symbols(input int count);
    symcnt_t target;
    target = slot_count + symcnt_t'(count);
    while (slot_count != target) begin
      @(negedge clk);
    end
  endtask

  task automatic act(input int kind, input int point, input int pol);
    action_point = point;
    action_pol = pol;
    cfg.cap_point = 2'(point);
    cfg.cap_pol = 1'(pol);
    action_next = kind;
    while (action_next != ACTION_NONE) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_idle();
    @(negedge clk);
    @(negedge clk);
    while (cap_busy) begin
      @(negedge clk);
    end
  endtask

  task automatic commit_window(input int win, input int after);
    tag_count = slot_count + symcnt_t'(after);
    tag_armed = 1'b1;
    win_next = win;
    wait_symbols(after + 2);
    tag_armed = 1'b0;
  endtask

  // Scenario
  initial begin
    string path;
    int pol_v;
    if (!$value$plusargs("dump=%s", path)) path = "mon.txt";
    void'($value$plusargs("gap_min=%d", gap_min));
    void'($value$plusargs("gap_max=%d", gap_max));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    fd = $fopen(path, "w");
    pol_v = (NPOL > 1) ? 1 : 0;
    $fdisplay(fd, "G %0d %0d %0d", NPOL, NPATH, NTAPS);
    cfg = '0;
    cfg.mer_win = 4'd3;
    draw_taps();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    $display("[tb] MER windows with committed length changes");
    wait_symbols(40);
    act(ACTION_CAPTURE, CAP_POINT_EQ, 0);
    commit_window(0, 30);
    wait_symbols(60);
    commit_window(6, 20);
    wait_symbols(900);
    commit_window(4, 5);
    wait_symbols(700);
    commit_window(10, 7);
    wait_idle();
    read_all();

    $display("[tb] capture of the slicer error, a second capture request is ignored");
    act(ACTION_CAPTURE, CAP_POINT_ERR, pol_v);
    wait_symbols(200);
    act(ACTION_CAPTURE, CAP_POINT_DEC, 0);
    wait_idle();
    read_all();

    $display("[tb] snapshot while a capture of the rotator output runs");
    act(ACTION_CAPTURE, CAP_POINT_ROT, 0);
    wait_symbols(300);
    act(ACTION_SNAPSHOT, 0, 0);
    wait_symbols(10);
    act(ACTION_SNAPSHOT, 0, 0);
    wait_idle();
    read_all();

    $display("[tb] capture and snapshot in one slot, read in the action cycle");
    wait_symbols(5);
    read_addr = 7;
    read_at_action = 1'b1;
    act(ACTION_BOTH, CAP_POINT_EQ, 0);
    wait_idle();
    for (int a = 0; a < SNAP_WORDS + 8; a++) begin
      read_word(a);
    end

    $display("[tb] full-scale errors over the longest window");
    commit_window(15, 3);
    big_errors = 1'b1;
    wait_symbols(3 * (1 << 15) / 2);
    big_errors = 1'b0;
    wait_symbols(100);
    $display("[tb] done at cycle %0d", cycle);
    $fclose(fd);
    $finish;
  end

endmodule
