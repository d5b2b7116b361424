// Register block testbench

module hd_regs_tb;
  import hd_pkg::*;

  localparam int HALF_PERIOD = 1042;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  longint max_cycles = 1_000_000;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device signals
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;
  logic dp_rst_n;
  logic srst;
  logic idle;
  logic run;
  cfg_t cfg;
  logic slot_start = 1'b0;
  logic slot_valid = 1'b0;
  logic [1:0] slot_phase = 2'd0;
  symcnt_t slot_count = '0;
  logic commit_arm;
  logic tag_done = 1'b0;
  logic restart;
  logic capture;
  logic snapshot;
  status_t status = '0;
  hw_event_t hw_event = '0;
  logic [NSAT-1:0] sat = '0;
  logic cap_rd;
  logic [CAP_ADDR_W-1:0] cap_addr;
  logic [CAP_WORD_W-1:0] cap_rdata = '0;
  logic cap_rvalid = 1'b0;
  logic tap_we;
  logic dfe_tap_we;
  logic [TAP_PATH_W-1:0] tap_path;
  logic [TAP_IDX_W-1:0] tap_idx;
  ctap_t tap_wdata;
  ctap_t tap_rdata;
  ctap_t dfe_tap_rdata;

  hd_regs u_regs (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_psel      (psel),
      .i_penable   (penable),
      .i_pwrite    (pwrite),
      .i_paddr     (paddr),
      .i_pwdata    (pwdata),
      .i_pstrb     (pstrb),
      .i_pprot     (pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq),
      .o_dp_rst_n  (dp_rst_n),
      .o_srst      (srst),
      .o_idle      (idle),
      .o_run       (run),
      .o_cfg       (cfg),
      .i_slot_start(slot_start),
      .i_slot_valid(slot_valid),
      .i_slot_phase(slot_phase),
      .i_slot_count(slot_count),
      .o_commit_arm(commit_arm),
      .i_tag_done  (tag_done),
      .o_restart   (restart),
      .o_capture   (capture),
      .o_snapshot  (snapshot),
      .i_status    (status),
      .i_hw_event  (hw_event),
      .i_sat       (sat),
      .o_tap_we       (tap_we),
      .o_dfe_tap_we   (dfe_tap_we),
      .o_tap_path     (tap_path),
      .o_tap_idx      (tap_idx),
      .o_tap_wdata    (tap_wdata),
      .i_tap_rdata    (tap_rdata),
      .i_dfe_tap_rdata(dfe_tap_rdata),
      .o_cap_rd    (cap_rd),
      .o_cap_addr  (cap_addr),
      .i_cap_rdata (cap_rdata),
      .i_cap_rvalid(cap_rvalid)
  );

  hd_apb_bfm #(
      .ADDR_W(APB_ADDR_W)
  ) u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  // Tap store and feedback taps: written at the end of the write cycle, read data registered
  ctap_t taps[NPATH][NTAPS];
  ctap_t dfe_taps[NPOL][DFE_TAPS];

  initial begin
    for (int q = 0; q < NPATH; q++) for (int k = 0; k < NTAPS; k++) taps[q][k] = '0;
    for (int p = 0; p < NPOL; p++) for (int k = 0; k < DFE_TAPS; k++) dfe_taps[p][k] = '0;
  end

  always @(posedge clk) begin
    if (tap_we) begin
      if (int'(tap_path) < NPATH) taps[tap_path][tap_idx] <= tap_wdata;
      else fail($sformatf("equalizer tap write to path %0d", tap_path));
      log_line($sformatf(
               "TAPWE %0d %0d %05h %05h", tap_path, tap_idx, 18'(tap_wdata.re), 18'(tap_wdata.im)));
    end
    if (dfe_tap_we) begin
      if (tap_path[TAP_PATH_W-1] && int'(tap_path[0]) < NPOL && int'(tap_idx) < DFE_TAPS)
        dfe_taps[tap_path[0]][tap_idx] <= tap_wdata;
      else fail($sformatf("feedback tap write to path %0d index %0d", tap_path, tap_idx));
      log_line($sformatf(
               "TAPWE %0d %0d %05h %05h", tap_path, tap_idx, 18'(tap_wdata.re), 18'(tap_wdata.im)));
    end
    if (tap_we && dfe_tap_we) fail("both tap write enables high");
    tap_rdata <= (int'(tap_path) < NPATH) ? taps[tap_path][tap_idx] : '0;
    dfe_tap_rdata <= (int'(tap_path[0]) < NPOL) ? dfe_taps[tap_path[0]][tap_idx[DFE_IDX_W-1:0]] : '0;
  end

  // Tap of the script's path numbering, 4 and 5 being the feedback taps
  function automatic ctap_t script_tap(input int path, input int index);
    if (path >= 4) return dfe_taps[path-4][index];
    return taps[path][index];
  endfunction

  // Capture RAM model with a response delay of 1 to 4 cycles set by the script
  logic [CAP_WORD_W-1:0] cap_mem[CAP_DEPTH];
  int cap_delay = 1;
  int cap_countdown = 0;
  logic [CAP_ADDR_W-1:0] cap_pending_addr;

  initial begin
    for (int k = 0; k < CAP_DEPTH; k++) cap_mem[k] = '0;
  end

  // Take no read in a reset cycle, where o_cap_rd still shows the flop's random start value
  always @(posedge clk) begin
    cap_rvalid <= 1'b0;
    if (cap_rd && rst_n) begin
      if (cap_countdown != 0) fail("capture read while one is outstanding");
      log_line($sformatf("CAPRD %03h", cap_addr));
      cap_pending_addr = cap_addr;
      cap_countdown = cap_delay;
    end
    if (cap_countdown != 0) begin
      cap_countdown--;
      if (cap_countdown == 0) begin
        cap_rvalid <= 1'b1;
        cap_rdata  <= cap_mem[cap_pending_addr];
      end
    end
  end

  // Records
  int log_fd = 0;
  int errors = 0;

  function automatic void log_line(input string text);
    if (log_fd != 0) $fwrite(log_fd, "%0d %s\n", cycle, text);
  endfunction

  function automatic void fail(input string text);
    errors++;
    $display("TB ERROR cycle %0d: %s", cycle, text);
    log_line({"ERROR ", text});
  endfunction

  // Output watch
  logic dp_rst_n_r = 1'b1;
  logic srst_r = 1'b0;
  logic irq_r = 1'b0;
  logic run_r = 1'b0;
  cfg_t cfg_r;

  function automatic string cfg_text(input cfg_t value);
    return $sformatf(
        "CFG order %0d inc %08h car %0d%0d%0d freq_init %06h freeze %h init %0d center %0d eq_mode %0d agc_target %07h llr0 %04h llr5 %04h",
        value.slicer.order,
        value.timing.inc,
        value.carrier.loop_en,
        value.carrier.freeze,
        value.carrier.fd_en,
        24'(value.carrier.freq_init),
        value.adapt.freeze,
        value.adapt.init_mode,
        value.adapt.center,
        value.adapt.mode,
        value.front.agc_target,
        value.slicer.llr_scale[0],
        value.slicer.llr_scale[5]
    );
  endfunction

  always @(posedge clk) begin
    if (dp_rst_n !== dp_rst_n_r) log_line($sformatf("DPRST %0d", dp_rst_n));
    if (srst !== srst_r) log_line($sformatf("SRSTOUT %0d", srst));
    if (irq !== irq_r) log_line($sformatf("IRQ %0d", irq));
    if (run !== run_r) log_line($sformatf("RUN %0d", run));
    if (cfg !== cfg_r) log_line(cfg_text(cfg));
    if (slot_start)
      log_line($sformatf(
               "SLOT %0d arm %0d restart %0d capture %0d snapshot %0d",
               slot_count,
               commit_arm,
               restart,
               capture,
               snapshot
               ));
    else if (restart || capture || snapshot) log_line("ACTION outside slot start");
    if (!rst_n && pready) fail("PREADY high during reset");
    dp_rst_n_r <= dp_rst_n;
    srst_r <= srst;
    irq_r <= irq;
    run_r <= run;
    cfg_r <= cfg;
  end

  always @(posedge clk) begin
    if ($test$plusargs("apb_trace") && cycle < 40)
      $display(
          "%0d rst %b sel %b en %b wr %b addr %h rdy %b rdata %h err %b",
          cycle,
          rst_n,
          psel,
          penable,
          pwrite,
          paddr,
          pready,
          prdata,
          pslverr
      );
    if (cycle > max_cycles) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // Environment events
  // Run slots back to back like the equalizer, whose count shows the next symbol from the
  // cycle after the last phase of a slot
  task automatic slots(input logic [31:0] count, input int number);
    slot_count <= count;
    @(posedge clk);
    for (int k = 0; k < number; k++) begin
      slot_start <= 1'b1;
      slot_valid <= 1'b1;
      slot_phase <= 2'd0;
      @(posedge clk);
      slot_start <= 1'b0;
      for (int phase = 1; phase < 4; phase++) begin
        slot_phase <= 2'(phase);
        @(posedge clk);
      end
      slot_count <= count + 32'(k) + 1;
    end
    slot_valid <= 1'b0;
    slot_phase <= 2'd0;
  endtask

  task automatic pulse_tag();
    tag_done <= 1'b1;
    @(posedge clk);
    tag_done <= 1'b0;
  endtask

  task automatic pulse_sat(input int index, input longint cycles);
    sat[index] <= 1'b1;
    // Count in 64 bits, because a repeat count is cut to 32 bits
    for (longint cycle = 0; cycle < cycles; cycle++) @(posedge clk);
    sat[index] <= 1'b0;
  endtask

  task automatic hard_reset(input int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    log_line("HRST_RELEASE");
  endtask

  task automatic set_status(input string field, input int index, input logic [31:0] value);
    if (field == "agc_gain") status.agc_gain[index] = value[15:0];
    else if (field == "iq_gain") status.iq_gain[index] = value[15:0];
    else if (field == "iq_phase") status.iq_phase[index] = value[15:0];
    else if (field == "agc_power") status.agc_power[index] = value[25:0];
    else if (field == "tim_integ") status.tim_integ = value;
    else if (field == "car_freq") status.car_freq[index] = value[23:0];
    else if (field == "car_phase") status.car_phase[index] = value[15:0];
    else if (field == "out_level") status.out_level[index] = value[OUT_ADDR_W:0];
    else if (field == "lock") status.lock = value[1:0];
    else if (field == "acq_state") status.acq_state = acq_state_e'(value[3:0]);
    else if (field == "acq_restarts") status.acq_restarts = value[3:0];
    else if (field == "acq_mse") status.acq_mse[index] = value[23:0];
    else if (field == "acq_disp") status.acq_disp[index] = value[23:0];
    else if (field == "mer") status.mer[index] = value[15:0];
    else if (field == "mer_err") status.mer_err[index] = value;
    else if (field == "mer_sig") status.mer_sig[index] = value;
    else if (field == "cap_busy") status.cap_busy = value[0];
    else if (field == "trim") status.trim[index] = value[15:0];
    else if (field == "bank_energy") status.bank_energy[index/16][index%16] = value[23:0];
    else if (field == "dfe_mode") status.dfe_mode[index] = value[1:0];
    else if (field == "dfe_fallback") status.dfe_fallback[index] = value[0];
    else if (field == "dfe_trips") status.dfe_trips[index] = value[3:0];
    else fail($sformatf("unknown status field %s", field));
  endtask

  // Run one event step, from the script or scheduled beside a transfer
  task automatic event_step(input string op, input longint a, input longint b);
    if (op == "SLOT") slots(a[31:0], 1);
    else if (op == "SLOTS") slots(a[31:0], int'(b));
    else if (op == "SLOTSTART") begin
      slot_count <= a[31:0];
      @(posedge clk);
      slot_start <= 1'b1;
      slot_valid <= 1'b1;
      @(posedge clk);
      slot_start <= 1'b0;
      slot_valid <= 1'b0;
    end else if (op == "COUNT") slot_count <= a[31:0];
    else if (op == "HWEVENT") begin
      hw_event <= hw_event_t'(a[2:0]);
      @(posedge clk);
      hw_event <= '0;
    end else if (op == "CAPDELAY") cap_delay = int'(a);
    else if (op == "BUSY") status.cap_busy = a[0];
    else if (op == "TAGDONE") pulse_tag();
    else if (op == "SAT") begin
      pulse_sat(int'(a), (b == 0) ? 1 : b);
    end else if (op == "HRST") hard_reset(int'(a));
    else if (op == "WAIT") repeat (a) @(posedge clk);
    else fail($sformatf("unknown event %s", op));
  endtask

  // Script interpreter
  typedef struct {
    int offset;
    string op;
    longint a;
    longint b;
  } scheduled_t;
  scheduled_t scheduled[$];

  task automatic launch_scheduled();
    while (scheduled.size() > 0) begin
      automatic scheduled_t item = scheduled.pop_front();
      fork
        begin
          repeat (item.offset) @(posedge clk);
          event_step(item.op, item.a, item.b);
        end
      join_none
    end
  endtask

  task automatic run_script(input string name);
    int fd;
    int line_no;
    string line;
    string op;
    string word;
    int fields;
    longint a;
    longint b;
    longint c;
    longint d;
    logic [31:0] data;
    int waits_before;
    fd = $fopen(name, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open script %s", name));
      return;
    end
    line_no = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      if ($fgets(line, fd) == 0) break;
      line_no++;
      op = "";
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      fields = $sscanf(line, "%s %h %h %h %h", op, a, b, c, d);
      if (op == "" || op.substr(0, 0) == "#") continue;
      if (op == "W") begin
        launch_scheduled();
        waits_before = u_apb.wait_states;
        u_apb.write(a[11:0], b[31:0], c[3:0], d[0]);
        log_line($sformatf(
                 "W %03h %08h %h err %0d waits %0d line %0d",
                 a[11:0],
                 b[31:0],
                 c[3:0],
                 u_apb.last_err,
                 u_apb.wait_states - waits_before,
                 line_no
                 ));
      end else if (op == "R") begin
        launch_scheduled();
        waits_before = u_apb.wait_states;
        u_apb.read(a[11:0], data, d[0]);
        log_line($sformatf(
                 "R %03h %08h err %0d waits %0d line %0d",
                 a[11:0],
                 data,
                 u_apb.last_err,
                 u_apb.wait_states - waits_before,
                 line_no
                 ));
        if ((data & c[31:0]) !== (b[31:0] & c[31:0]))
          fail($sformatf(
               "line %0d: read 0x%03h = 0x%08h, expected 0x%08h mask 0x%08h",
               line_no,
               a[11:0],
               data,
               b[31:0],
               c[31:0]
               ));
      end else if (op == "AT") begin
        void'($sscanf(line, "%s %d %s %h %h", op, a, word, b, c));
        scheduled.push_back('{offset: int'(a), op: word, a: b, b: c});
      end else if (op == "STATUS") begin
        void'($sscanf(line, "%s %s %d %h", op, word, a, b));
        set_status(word, int'(a), b[31:0]);
      end else if (op == "EXPECT") begin
        void'($sscanf(line, "%s %s %h", op, word, a));
        check_pin(word, a[31:0], line_no);
      end else if (op == "MARK") begin
        $display("REGS TB: %s", line.substr(5, line.len() - 2));
        log_line(line.substr(0, line.len() - 2));
      end else if (op == "CAPSET") begin
        cap_mem[a] = {c[CAP_WORD_W-33:0], b[31:0]};
      end else if (op == "TAPSET") begin
        if (a >= 4) dfe_taps[a-4][b] = '{re: c[17:0], im: d[17:0]};
        else taps[a][b] = '{re: c[17:0], im: d[17:0]};
      end else if (op == "TAPCHECK") begin
        if (script_tap(int'(a), int'(b)) !== ctap_t'{re: c[17:0], im: d[17:0]})
          fail($sformatf(
               "line %0d: tap %0d/%0d = %05h %05h, expected %05h %05h",
               line_no,
               a,
               b,
               18'(script_tap(int'(a), int'(b)).re),
               18'(script_tap(int'(a), int'(b)).im),
               c[17:0],
               d[17:0]
               ));
      end else begin
        event_step(op, a, b);
      end
    end
    $fclose(fd);
  endtask

  // Compare an output pin with its expected value
  task automatic check_pin(input string pin, input logic [31:0] value, input int line_no);
    logic [31:0] seen;
    #1;
    if (pin == "irq") seen = 32'(irq);
    else if (pin == "dp_rst_n") seen = 32'(dp_rst_n);
    else if (pin == "srst") seen = 32'(srst);
    else if (pin == "idle") seen = 32'(idle);
    else if (pin == "run") seen = 32'(run);
    else if (pin == "commit_arm") seen = 32'(commit_arm);
    else if (pin == "order") seen = 32'(cfg.slicer.order);
    else if (pin == "car_loop_en") seen = 32'(cfg.carrier.loop_en);
    else if (pin == "eq_freeze") seen = 32'(cfg.adapt.freeze);
    else if (pin == "tim_inc") seen = cfg.timing.inc;
    else if (pin == "dfe_ctrl")
      seen = 32'({
        cfg.dfe.freeze,
        cfg.dfe.fallback,
        cfg.dfe.mode_track,
        cfg.dfe.mode_dd,
        cfg.dfe.mode_sag,
        cfg.dfe.mode_cma,
        cfg.dfe.mode_hold
      });
    else if (pin == "dfe_steps")
      seen = 32'({cfg.dfe.step_soft, cfg.dfe.step_hard, cfg.dfe.step_track});
    else if (pin == "dfe_guard")
      seen = {cfg.dfe.guard_trip, 4'd0, cfg.dfe.guard_loss, cfg.dfe.guard_win, 3'd0, cfg.dfe.guard_en};
    else if (pin == "dfe_dwell") seen = 32'(cfg.dfe.guard_dwell);
    else if (pin == "car_fe") seen = 32'({cfg.carrier.fe_start, cfg.carrier.fe_last, cfg.carrier.fe_en});
    else if (pin == "car_fe_stages") seen = 32'(cfg.carrier.fe_stage);
    else if (pin == "front_track")
      seen = 32'({
        cfg.front.dc_shift_track,
        cfg.front.iq_step_track,
        cfg.front.agc_win_track,
        cfg.front.agc_step_track
      });
    else begin
      fail($sformatf("line %0d: unknown pin %s", line_no, pin));
      seen = value;
    end
    if (seen !== value)
      fail($sformatf("line %0d: %s = 0x%0h, expected 0x%0h", line_no, pin, seen, value));
  endtask

  initial begin
    string script;
    string outdir;
    int kcycles;
    outdir = ".";
    void'($value$plusargs("outdir=%s", outdir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("max_kcycles=%d", kcycles)) max_cycles = longint'(kcycles) * 1024;
    log_fd = $fopen({outdir, "/regs_log.txt"}, "w");
    cfg_r  = cfg;
    $display("REGS TB: build %s", BUILD_SMALL ? "small" : "large");
    rst_n <= 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    log_line("HRST_RELEASE");
    if ($value$plusargs("script=%s", script)) run_script(script);
    else fail("no +script given");
    repeat (8) @(posedge clk);
    errors += u_apb.errors;
    $fclose(log_fd);
    if (errors != 0) $fatal(1, "REGS TB FAILED with %0d errors", errors);
    $display("REGS TB PASSED at cycle %0d", cycle);
    $finish;
  end

  // Datapath handshakes
  a_restart_at_slot :
  assert property (@(posedge clk) disable iff (!rst_n) restart |-> slot_start);

  a_capture_at_slot :
  assert property (@(posedge clk) disable iff (!rst_n) capture |-> slot_start);

  a_snapshot_at_slot :
  assert property (@(posedge clk) disable iff (!rst_n) snapshot |-> slot_start);

  a_dp_reset_in_hard_reset :
  assert property (@(posedge clk) !rst_n |-> !dp_rst_n);

endmodule
