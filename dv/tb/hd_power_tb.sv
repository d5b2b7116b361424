// Power measurement wrapper

module hd_power_tb;
  import hd_pkg::*;

  longint settle = 2000;
  longint window_cycles = 100000;
  string vcd;
  string phase;
  bit gating;
  int decim = 8;

  // High while flop toggles count, traced beside the flops
  logic window = 1'b0;

  hd_tb u_tb ();

  // Report every change of the trimmed banks and every sequencer restart with its slot count
  logic [NPATH-1:0][NBANK-1:0] trim_seen = '0;

  always @(posedge u_tb.clk) begin
    if (u_tb.u_top.dp_rst_n === 1'b1 && u_tb.u_top.trim !== trim_seen) begin
      $display("POWER: trim %h at count %0d cycle %0d", u_tb.u_top.trim, u_tb.u_top.slot_count,
               u_tb.cycle);
      trim_seen <= u_tb.u_top.trim;
    end
    if (u_tb.u_top.dp_rst_n === 1'b1 && u_tb.u_top.acq_restart === 1'b1)
      $display("POWER: restart at count %0d cycle %0d", u_tb.u_top.slot_count, u_tb.cycle);
  end

  // Report the unit enables seen high in each idle period, from its second cycle on, because the
  // sample-rate enables fall one cycle after the symbol-rate ones
  logic [9:0] idle_enables = '0;
  bit in_idle = 1'b0;
  longint idle_from = 0;
  logic [31:0] idle_count = '0;

  always @(posedge u_tb.clk) begin
    bit stopped;
    stopped = u_tb.u_top.dp_rst_n === 1'b1 && u_tb.u_top.idle === 1'b1 && u_tb.u_top.en_feq === 1'b0;
    if (stopped && !in_idle) begin
      in_idle <= 1'b1;
      idle_from <= u_tb.cycle;
      idle_count <= u_tb.u_top.slot_count;
      idle_enables <= '0;
    end else if (stopped) begin
      idle_enables <= idle_enables | {u_tb.u_top.en_front, u_tb.u_top.en_timing, u_tb.u_top.en_feq,
                                      u_tb.u_top.en_adapt, u_tb.u_top.en_carrier, u_tb.u_top.en_dfe, u_tb.u_top.en_slicer,
                                      u_tb.u_top.en_acq, u_tb.u_top.en_mon, u_tb.u_top.en_out};
    end else if (in_idle) begin
      in_idle <= 1'b0;
      $display("POWER: idle at count %0d from cycle %0d to %0d, enables high %b", idle_count, idle_from,
               u_tb.cycle, idle_enables);
    end
  end

  // Rain fade: once every cross-path bank is trimmed in tracking, raise the cross-polar coupling
  // and add an echo, both in the channel model
  task automatic rain_fade(input string text);
    longint after;
    real xpol;
    int echo_tap;
    real echo_gain;
    if ($sscanf(text, "%d:%f:%d:%f", after, xpol, echo_tap, echo_gain) != 4)
      $fatal(1, "POWER: rain must be after:xpol:echo_tap:echo_gain, got %s", text);
    while (!(u_tb.u_top.dp_rst_n === 1'b1 && u_tb.u_top.acq_track === 1'b1 && cross_trimmed()))
      @(posedge u_tb.clk);
    $display("POWER: cross paths trimmed at count %0d cycle %0d", u_tb.u_top.slot_count, u_tb.cycle);
    repeat (after) @(posedge u_tb.clk);
    u_tb.u_chan.xpol_re = xpol;
    if (echo_tap > 0) begin
      u_tb.u_chan.tap_re[echo_tap] = echo_gain;
      u_tb.u_chan.tap_im[echo_tap] = 0.0;
      if (u_tb.u_chan.tap_count <= echo_tap) u_tb.u_chan.tap_count = echo_tap + 1;
    end
    $display("POWER: rain fade at count %0d cycle %0d, coupling %0.4f, echo %0.4f at sample %0d",
             u_tb.u_top.slot_count, u_tb.cycle, xpol, echo_gain, echo_tap);
  endtask

  function automatic bit cross_trimmed();
    for (int q = 0; q < NPATH; q++)
    if (q / NPOL != q % NPOL && !(&u_tb.u_top.trim[q])) return 1'b0;
    return NPOL > 1;
  endfunction

  // Phase of the toggle window: CMA acquisition, or tracking at the programmed decimation
  function automatic bit in_phase();
    if (phase == "track")
      return u_tb.u_top.acq_track === 1'b1 && int'(u_tb.u_top.cfg.adapt.decim_m1) == decim - 1;
    return u_tb.u_top.acq_state === ACQ_CMA && u_tb.u_top.cfg.adapt.decim_m1 === '0;
  endfunction

  task automatic toggle_window();
    longint symbols;
    longint outside;
    symbols = 0;
    outside = 0;

    // Wait for the phase and let it settle
    while (!(u_tb.u_top.dp_rst_n === 1'b1 && in_phase())) @(posedge u_tb.clk);
    $display("POWER: %s phase from cycle %0d", phase, u_tb.cycle);
    repeat (settle) @(posedge u_tb.clk);

    // Open the window between clock edges, so it holds every edge of the window
    $dumpfile(vcd);
    $dumpvars(0, u_tb.u_top);
    @(negedge u_tb.clk);
    window = 1'b1;
    $display("POWER: toggle window of %0d cycles from cycle %0d", window_cycles, u_tb.cycle);
    repeat (window_cycles) begin
      @(posedge u_tb.clk);
      if (u_tb.u_top.slot_start) symbols++;
      if (!in_phase()) outside++;
    end
    @(negedge u_tb.clk);
    window = 1'b0;
    $display("POWER: window ends at cycle %0d, %0d symbols, %0d cycles out of phase, trim %h",
             u_tb.cycle, symbols, outside, u_tb.u_top.trim);
  endtask

  initial begin
    string text;
    if ($value$plusargs("rain=%s", text)) rain_fade(text);
  end

  initial begin
    if (!$value$plusargs("vcd=%s", vcd)) vcd = "power.vcd";
    void'($value$plusargs("settle=%d", settle));
    void'($value$plusargs("window=%d", window_cycles));
    void'($value$plusargs("decim=%d", decim));
    gating = $test$plusargs("gating");
    if ($value$plusargs("toggle=%s", phase)) begin
      toggle_window();
    end else if (gating) begin
      // Dump from the start-up software reset on, because Verilator ignores $dumpoff and the check
      // judges every change by the enables recorded beside it
      while (u_tb.u_top.srst !== 1'b1) @(posedge u_tb.clk);
      $dumpfile(vcd);
      $dumpvars(0, u_tb.u_top);
      forever begin
        @(posedge u_tb.clk);
        while (!(u_tb.u_top.dp_rst_n === 1'b1 && u_tb.u_top.en_feq === 1'b0)) @(posedge u_tb.clk);
        $display("POWER: enables low from cycle %0d", u_tb.cycle);
        while (u_tb.u_top.idle === 1'b1 && u_tb.u_top.dp_rst_n === 1'b1) @(posedge u_tb.clk);
      end
    end else if ($test$plusargs("enable")) begin
      // Dump the traced enables over one window after the start-up software reset
      while (u_tb.u_top.srst !== 1'b1) @(posedge u_tb.clk);
      while (u_tb.u_top.dp_rst_n !== 1'b1) @(posedge u_tb.clk);
      repeat (settle) @(posedge u_tb.clk);
      $display("POWER: window of %0d cycles from cycle %0d", window_cycles, u_tb.cycle);
      $dumpfile(vcd);
      $dumpvars(0, u_tb.u_top);
      @(negedge u_tb.clk);
      window = 1'b1;
      repeat (window_cycles) @(posedge u_tb.clk);
      @(negedge u_tb.clk);
      window = 1'b0;
      $display("POWER: window ends at cycle %0d", u_tb.cycle);
    end
  end

endmodule
