// Hoima-DEMOD top-level testbench

module hd_tb;
  import hd_pkg::*;

  localparam int HALF_PERIOD = 1042;
  localparam logic [31:0] SRST_WORD = 32'(1) << CTRL_SRST;

  // Clock and resets
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   test_en = 1'b0;
  longint cycle = 0;
  longint max_cycles = 2_000_000;

  always #(HALF_PERIOD) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Device signals
  logic [NPOL-1:0] s_tvalid;
  logic [NPOL-1:0][S_TDATA_W-1:0] s_tdata;
  logic [NPOL-1:0] m_tvalid;
  logic [NPOL-1:0] m_tready;
  logic [NPOL-1:0][M_TDATA_W-1:0] m_tdata;
  logic [NPOL-1:0][M_TUSER_W-1:0] m_tuser;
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

  hd_top u_top (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_en      (test_en),
      .i_s_axis_tvalid(s_tvalid),
      .i_s_axis_tdata (s_tdata),
      .o_m_axis_tvalid(m_tvalid),
      .i_m_axis_tready(m_tready),
      .o_m_axis_tdata (m_tdata),
      .o_m_axis_tuser (m_tuser),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_irq          (irq)
  );

  // Host bus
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

  // Transmitters and channel
  logic run = 1'b0;
  real symbol_time;
  real tx_re[NPOL];
  real tx_im[NPOL];

  for (genvar p = 0; p < NPOL; p++) begin : g_tx
    hd_tx_bfm #(
        .POL(p)
    ) u_tx (
        .i_clk (clk),
        .i_run (run),
        .i_time(symbol_time),
        .o_re  (tx_re[p]),
        .o_im  (tx_im[p])
    );
  end

  hd_chan_bfm #(
      .NPOL(NPOL)
  ) u_chan (
      .i_clk   (clk),
      .i_run   (run),
      .o_time  (symbol_time),
      .i_re    (tx_re),
      .i_im    (tx_im),
      .o_tvalid(s_tvalid),
      .o_tdata (s_tdata)
  );

  // Output sinks
  for (genvar p = 0; p < NPOL; p++) begin : g_sink
    hd_axis_sink_bfm #(
        .POL(p)
    ) u_sink (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .i_tvalid(m_tvalid[p]),
        .o_tready(m_tready[p]),
        .i_tdata (m_tdata[p]),
        .i_tuser (m_tuser[p])
    );
  end

  // Run folder records
  string outdir = ".";
  int input_fd = 0;
  int apb_fd = 0;
  int event_fd = 0;
  int errors = 0;

  function automatic void fail(input string text);
    errors++;
    $display("TB ERROR cycle %0d: %s", cycle, text);
    if (event_fd != 0) $fwrite(event_fd, "%0d ERROR %s\n", cycle, text);
  endfunction

  function automatic void log_event(input string text);
    if (event_fd != 0) $fwrite(event_fd, "%0d %s\n", cycle, text);
  endfunction

  // Datapath reset rebuilt from the host bus
  logic [3:0] srst_left = '0;
  logic dp_rst_n_bus;
  logic dp_rst_n;

  always @(posedge clk) begin
    if (!rst_n) srst_left <= '0;
    else if (psel && penable && pready && pwrite && !pslverr && paddr[APB_ADDR_W-1:2] == REG_CTRL[APB_ADDR_W-1:2]
             && pstrb[CTRL_SRST/8] && pwdata[CTRL_SRST])
      srst_left <= 4'd8;
    else if (srst_left != 0) srst_left <= srst_left - 1'b1;
  end

  assign dp_rst_n_bus = rst_n && srst_left == 0;

  // The netlist has no internal nets to probe, so the gate build takes the rebuilt reset. The
  // RTL build checks the rebuild against the register block on request.
`ifdef HD_GATE
  assign dp_rst_n = dp_rst_n_bus;
`else
  assign dp_rst_n = u_top.dp_rst_n;
  bit check_dp_rebuild = 1'b0;

  initial check_dp_rebuild = $test$plusargs("check_dp_rebuild");

  always @(negedge clk) begin
    if (check_dp_rebuild && dp_rst_n_bus !== u_top.dp_rst_n)
      fail($sformatf("rebuilt datapath reset %b, register block %b", dp_rst_n_bus, u_top.dp_rst_n));
  end
`endif

  // Optional record of every APB transfer with the cycle of its setup phase and of its last access
  // cycle. A cycle is numbered by the edge that samples it, so a transfer that follows another back
  // to back has its setup phase one cycle after the other's last access cycle. A transfer that the
  // master gave up without PREADY is recorded as incomplete in the cycle after its last access cycle.
  int trace_fd = 0;
  longint trace_setup = 0;
  bit trace_busy = 1'b0;
  bit trace_open = 1'b0;
  logic trace_write;
  logic [APB_ADDR_W-1:0] trace_addr;
  logic [31:0] trace_wdata;
  logic [3:0] trace_strb;

  initial begin
    string trace_dir;
    trace_dir = ".";
    void'($value$plusargs("outdir=%s", trace_dir));
    if ($test$plusargs("apb_trace")) begin
      trace_fd = $fopen({trace_dir, "/apb_trace.txt"}, "w");
      if (trace_fd == 0) $fatal(1, "cannot open the APB trace in %s", trace_dir);
    end
  end

  // Flush every line, so that a run stopped by an assertion keeps the transfers before it
  always @(posedge clk) begin
    if (trace_fd != 0 && rst_n) begin
      if (trace_open && !(psel && penable)) begin
        $fwrite(trace_fd, "%0d %0d %0d %03h %08h %h %08h %0d %0d 0\n", trace_setup, cycle - 1,
                trace_write, trace_addr, trace_wdata, trace_strb, 32'h0, 1'b0, trace_busy);
        $fflush(trace_fd);
        trace_open <= 1'b0;
      end

      if (psel && !penable) begin
        trace_setup <= cycle;
        trace_busy  <= srst_left != 0;
        trace_open  <= 1'b1;
        trace_write <= pwrite;
        trace_addr  <= paddr;
        trace_wdata <= pwdata;
        trace_strb  <= pstrb;
      end

      if (psel && penable && pready) begin
        $fwrite(trace_fd, "%0d %0d %0d %03h %08h %h %08h %0d %0d 1\n", trace_setup, cycle, pwrite,
                paddr, pwdata, pstrb, prdata, pslverr, trace_busy);
        $fflush(trace_fd);
        trace_open <= 1'b0;
      end
    end
  end

  // Record every input sample with the reset state it met
  always @(posedge clk) begin
    if (input_fd != 0 && run) begin
      $fwrite(input_fd, "%0d %0d %0d", cycle, rst_n, dp_rst_n);
      for (int p = 0; p < NPOL; p++) $fwrite(input_fd, " %0d %h", s_tvalid[p], s_tdata[p]);
      $fwrite(input_fd, "\n");
    end
  end

  // Optional record of the stage outputs on the top-level nets, to place a mismatch in a unit
  int stage_fd = 0;

  initial begin
    string dir;
    dir = ".";
    void'($value$plusargs("outdir=%s", dir));
    if ($test$plusargs("dump_stages")) stage_fd = $fopen({dir, "/stages.txt"}, "w");
  end

`ifndef HD_GATE
  always @(posedge clk) begin
    if (stage_fd != 0 && u_top.dp_rst_n) begin
      if (u_top.hs_strobe)
        $fwrite(stage_fd, "%0d HS %0d %h\n", cycle, u_top.hs_last, u_top.hs_data);
      if (u_top.eq_valid)
        $fwrite(stage_fd, "%0d EQ %0d %h\n", cycle, u_top.eq_meta.count, u_top.eq_y);
      if (u_top.rot_valid)
        $fwrite(stage_fd, "%0d ROT %0d %h\n", cycle, u_top.rot_meta.count, u_top.rot_z);
      if (u_top.front_valid[0]) $fwrite(stage_fd, "%0d FR %h\n", cycle, u_top.front_data);
    end
  end
`endif

  // Output invariants, per polarization
  longint drops[NPOL];
  longint beats[NPOL];
  logic [31:0] last_count[NPOL];
  bit have_last[NPOL];
  bit restart_pending[NPOL];
  logic [31:0] seen_count;

  initial begin
    for (int p = 0; p < NPOL; p++) begin
      drops[p] = 0;
      beats[p] = 0;
      have_last[p] = 1'b0;
      restart_pending[p] = 1'b0;
      last_count[p] = '0;
    end
    seen_count = '0;
  end

  function automatic void note_reset(input bit hard);
    for (int p = 0; p < NPOL; p++) begin
      restart_pending[p] = 1'b1;
      if (hard) have_last[p] = 1'b0;
    end
  endfunction

  function automatic void check_beat(input int p, input logic [M_TDATA_W-1:0] tdata,
                                     input logic [M_TUSER_W-1:0] tuser);
    logic [31:0] count;
    logic [31:0] step;
    int order;
    int used;
    bit gap;
    logic signed [LLR_W-1:0] llr;
    count = tuser[31:0];
    order = int'(tuser[34:32]);
    gap   = tuser[TUSER_GAP_BIT];
    used  = 2 * (order + 1);

    // Check the LLR pattern against the order
    if (order > MAX_ORDER_CODE)
      fail($sformatf("pol %0d count %0d order code %0d", p, count, order));
    for (int k = 0; k < NLLR; k++) begin
      llr = tdata[LLR_W*k+:LLR_W];
      if (k < used && (llr == 0 || llr == -32))
        fail($sformatf("pol %0d count %0d LLR %0d = %0d", p, count, k, llr));
      if (k >= used && llr != 0)
        fail($sformatf("pol %0d count %0d unused LLR %0d = %0d", p, count, k, llr));
    end

    // Check the count sequence
    step = count - last_count[p];
    if (!have_last[p]) begin
      if (count != 0 && !gap) fail($sformatf("pol %0d first beat count %0d without gap", p, count));
      if (count == 0 && gap) fail($sformatf("pol %0d first beat count 0 with gap", p));
      if (gap) drops[p] += count;
      restart_pending[p] = 1'b0;
    end else
    if (step == 1 && !gap) begin
    end else if (gap && step > 1 && step < 32'h8000_0000) begin
      drops[p] += step - 1;
    end else if (restart_pending[p] && (count == 0) && !gap) begin
      restart_pending[p] = 1'b0;
    end else if (restart_pending[p] && gap && count < 32'h8000_0000) begin
      drops[p] += count;
      restart_pending[p] = 1'b0;
    end else begin
      fail($sformatf("pol %0d count %0d gap %0d after count %0d", p, count, gap, last_count[p]));
    end
    last_count[p] = count;
    have_last[p]  = 1'b1;
    beats[p]++;
    if (p == 0) seen_count = count;
  endfunction

  always @(posedge clk) begin
    if (rst_n)
      for (int p = 0; p < NPOL; p++)
      if (m_tvalid[p] && m_tready[p]) check_beat(p, m_tdata[p], m_tuser[p]);
  end

  // Output stream invariants
  for (genvar p = 0; p < NPOL; p++) begin : g_check
    a_tvalid_held :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid[p] && !m_tready[p] |=> m_tvalid[p]);
    a_beat_held :
    assert property (@(posedge clk) disable iff (!rst_n) m_tvalid[p] && !m_tready[p] |=> $stable(
        m_tdata[p]
    ) && $stable(
        m_tuser[p]
    ));
  end
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);

  // Watchdog
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $display("TB ERROR: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Hard reset for a number of cycles, released so that the next step starts in the first cycle
  task automatic hard_reset(input int cycles);
    log_event($sformatf("HRST %0d", cycles));
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    note_reset(1'b1);
    rst_n <= 1'b1;
    log_event("HRST_RELEASE");
  endtask

  // Software reset through CTRL.SRST
  task automatic soft_reset(input logic [31:0] extra = '0);
    log_event("SRST");
    u_apb.write(REG_CTRL, SRST_WORD | extra);
    note_reset(1'b0);
  endtask

  // Wait for the datapath reset to end, so that the next step starts in the first cycle after it
  task automatic wait_datapath_release();
    int waited;
    waited = 0;
    while (dp_rst_n !== 1'b0 && waited < 16) begin
      @(posedge clk);
      waited++;
    end
    while (dp_rst_n !== 1'b1) @(posedge clk);
    log_event("DP_RELEASE");
  endtask

  task automatic wait_cycles(input longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_beats(input int pol, input longint count);
    longint target;
    target = beats[pol] + count;
    while (beats[pol] < target) @(posedge clk);
  endtask

  task automatic wait_count(input logic [31:0] count);
    while (!(have_last[0] && (seen_count - count) < 32'h8000_0000)) @(posedge clk);
  endtask

`ifdef HD_GATE
  // Slot and tag steps watch internal nets, which the netlist does not keep
  task automatic wait_slot(input logic [31:0] count);
    fail($sformatf("SLOT %0d needs the RTL", count));
  endtask

  task automatic wait_tag();
    fail("TAG needs the RTL");
  endtask

  task automatic measure_tag(output int flight);
    fail("FLIGHT needs the RTL");
    flight = 0;
  endtask
`else
  // Wait for the slot start of a given count
  task automatic wait_slot(input logic [31:0] count);
    do @(posedge clk); while (!(u_top.slot_start && u_top.slot_count == count));
  endtask

  // Wait for the slot start that tags a commit
  task automatic wait_tag();
    do @(posedge clk); while (!(u_top.slot_start && u_top.commit_arm));
  endtask

  // Measure the flight of a tag from its slot start to the tag-done pulse
  task automatic measure_tag(output int flight);
    wait_tag();
    flight = 0;
    while (!u_top.tag_done) begin
      @(posedge clk);
      flight++;
    end
    log_event($sformatf("TAG_FLIGHT %0d", flight));
    $display("TB: commit tag flight %0d cycles", flight);
  endtask
`endif

  // Script interpreter
  task automatic run_script(input string name);
    int fd;
    int line_no;
    string line;
    string op;
    int fields;
    longint a;
    longint b;
    longint c;
    longint d;
    longint e;
    logic [31:0] data;
    logic bus_err;
    int flight;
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
      a = 0;
      b = 0;
      c = 0;
      d = 0;
      e = 0;
      op = "";
      fields = $sscanf(line, "%s %h %h %h %h %h", op, a, b, c, d, e);
      if (op == "" || op.substr(0, 0) == "#") continue;
      if (op == "W") u_apb.write(a[APB_ADDR_W-1:0], b[31:0], c[3:0], d[0]);
      else if (op == "WE") u_apb.write(a[APB_ADDR_W-1:0], b[31:0], 4'hf, 1'b1);
      else if (op == "R") u_apb.read_check(a[APB_ADDR_W-1:0], b[31:0], c[31:0]);
      else if (op == "DW") u_apb.transfer(1'b1, a[APB_ADDR_W-1:0], b[31:0], c[3:0], data, bus_err);
      else if (op == "DR") u_apb.transfer(1'b0, a[APB_ADDR_W-1:0], 32'h0, 4'h0, data, bus_err);
      else if (op == "D") begin
        u_apb.read(a[APB_ADDR_W-1:0], data);
        if (apb_fd != 0)
          $fwrite(apb_fd, "%0d %03h %08h %0d\n", cycle, a[11:0], data, u_apb.last_err);
      end else if (op == "WAIT") wait_cycles(a);
      else if (op == "BEATS") wait_beats(0, a);
      else if (op == "COUNT") wait_count(a[31:0]);
      else if (op == "SLOT") wait_slot(a[31:0]);
      else if (op == "TAG") wait_tag();
      else if (op == "FLIGHT") measure_tag(flight);
      else if (op == "HRST") hard_reset(int'(a));
      else if (op == "SRST") soft_reset(a[31:0]);
      else if (op == "DPWAIT") wait_datapath_release();
      else if (op == "WCOUNT") begin
        log_event($sformatf("WCOUNT base %0d offset %0d", seen_count, b));
        u_apb.write(a[APB_ADDR_W-1:0], seen_count + b[31:0]);
      end else if (op == "READY") g_sink_set(int'(a), int'(b), int'(c), int'(d), int'(e));
      else if (op == "HOLD") g_sink_hold(int'(a), b[0]);
      else if (op == "TXORDER") g_tx_order(int'(a));
      else if (op == "POLL") poll(a[APB_ADDR_W-1:0], b[31:0], c[31:0], (d > 0) ? int'(d) : 200000);
      else if (op == "MUTE") begin
        log_event($sformatf("MUTE %0d", a));
        u_chan.mute = a[0];
      end else if (op == "SNAPBEAT") snap_beat();
      else if (op == "TAGSRST") begin
        wait_tag();
        wait_cycles(a);
        soft_reset();
      end else if (op == "SLOTSRST") begin
        wait_slot(a[31:0]);
        wait_cycles(b);
        soft_reset();
      end else if (op == "MARK") begin
        $display("TB: %s", line.substr(5, line.len() - 2));
        log_event(line.substr(0, line.len() - 2));
      end else fail($sformatf("script line %0d: unknown step %s", line_no, op));
    end
    $fclose(fd);
  endtask

  // Read until the masked value matches
  task automatic poll(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] mask,
                      input logic [31:0] value, input int limit);
    logic [31:0] data;
    int tries;
    tries = 0;
    do begin
      u_apb.read(addr, data);
      tries++;
      if (tries > limit) begin
        fail($sformatf(
             "poll of 0x%03h for 0x%08h mask 0x%08h timed out, last 0x%08h", addr, value, mask, data
             ));
        break;
      end
    end while ((data & mask) !== (value & mask));
  endtask

  // Record the beat on offer, if any
  function automatic void snap_beat();
    for (int p = 0; p < NPOL; p++)
    log_event($sformatf("OFFER %0d %0d %h %h", p, m_tvalid[p], m_tdata[p], m_tuser[p]));
  endfunction

  // Sink and transmitter controls by index
  task automatic g_sink_set(input int pol, input int ready, input int stall, input int low,
                            input int high);
    log_event($sformatf("READY %0d %0d %0d %0d %0d", pol, ready, stall, low, high));
    if (pol == 0) g_sink[0].u_sink.set_pattern(ready, stall, low, high);
    if (NPOL > 1 && pol == 1) g_sink[NPOL-1].u_sink.set_pattern(ready, stall, low, high);
  endtask

  task automatic g_sink_hold(input int pol, input bit hold);
    log_event($sformatf("HOLD %0d %0d", pol, hold));
    if (pol == 0) g_sink[0].u_sink.hold_low = hold;
    if (NPOL > 1 && pol == 1) g_sink[NPOL-1].u_sink.hold_low = hold;
  endtask

  task automatic g_tx_order(input int order);
    log_event($sformatf("TXORDER %0d", order));
    g_tx[0].u_tx.order = order;
    if (NPOL > 1) g_tx[NPOL-1].u_tx.order = order;
  endtask

  // Record the idle request, the source and the unit enables on request
  int power_fd = 0;

  initial begin
    string power_dir;
    power_dir = ".";
    void'($value$plusargs("outdir=%s", power_dir));
    if ($test$plusargs("power_record")) begin
`ifdef HD_GATE
      $fatal(1, "the power record needs the RTL");
`endif
      power_fd = $fopen({power_dir, "/power.txt"}, "w");
      if (power_fd == 0) $fatal(1, "cannot open the power record in %s", power_dir);
    end
  end

`ifndef HD_GATE
  always @(posedge clk) begin
    if (power_fd != 0 && run)
      $fwrite(power_fd, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, u_top.idle,
              u_top.src_open, u_top.en_front, u_top.en_timing, u_top.en_feq, u_top.en_adapt,
              u_top.en_carrier, u_top.en_slicer, u_top.en_acq, u_top.en_mon, u_top.en_out);
  end
`endif

  final if (power_fd != 0) $fclose(power_fd);

  // Main sequence
  initial begin
    string script;
    int reset_cycles;
    logic [31:0] ovf_count;
    reset_cycles = 16;
    void'($value$plusargs("outdir=%s", outdir));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    input_fd = $fopen({outdir, "/input.txt"}, "w");
    apb_fd   = $fopen({outdir, "/apb.txt"}, "w");
    event_fd = $fopen({outdir, "/events.txt"}, "w");
    if (input_fd == 0 || apb_fd == 0 || event_fd == 0)
      $fatal(1, "cannot open records in %s", outdir);
    $display("TB: build %s, %0d polarizations, records in %s", BUILD_SMALL ? "small" : "large",
             NPOL, outdir);

    // Start the stream and hold the device in reset
    run = 1'b1;
    rst_n <= 1'b0;
    repeat (reset_cycles) @(posedge clk);
    note_reset(1'b1);
    rst_n <= 1'b1;
    log_event("HRST_RELEASE");

    if ($value$plusargs("script=%s", script)) run_script(script);
    else fail("no +script given");

    // Let the last beats drain, then report
    wait_cycles(64);
    for (int p = 0; p < NPOL; p++) begin
      $display("TB: pol %0d beats %0d drops %0d ready-low cycles %0d", p, beats[p], drops[p],
               p == 0 ? g_sink[0].u_sink.stall_cycles : g_sink[NPOL-1].u_sink.stall_cycles);
      log_event($sformatf("SUMMARY %0d %0d %0d", p, beats[p], drops[p]));
    end
    $display("TB: %0d APB transfers, %0d wait states, clipped input samples %0d", u_apb.transfers,
             u_apb.wait_states, u_chan.clipped);
    errors += u_apb.errors;
    if (stage_fd != 0) $fclose(stage_fd);
    $fclose(input_fd);
    $fclose(apb_fd);
    $fclose(event_fd);
    input_fd = 0;
    if (errors != 0) $fatal(1, "TB FAILED with %0d errors", errors);
    $display("TB PASSED at cycle %0d", cycle);
    $finish;
  end

endmodule
