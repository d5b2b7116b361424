// Power measurement wrapper

module hd_power_tb;

  longint settle = 2000;
  longint window = 100000;
  string vcd;
  bit gating;

  hd_tb u_tb ();

  initial begin
    if (!$value$plusargs("vcd=%s", vcd)) vcd = "power.vcd";
    void'($value$plusargs("settle=%d", settle));
    void'($value$plusargs("window=%d", window));
    gating = $test$plusargs("gating");
    if (gating) begin
      // Dump every signal, but only while the datapath enables are low
      $dumpfile(vcd);
      $dumpvars(0, u_tb.u_top);
      $dumpoff;
      while (u_tb.u_top.srst !== 1'b1) @(posedge u_tb.clk);
      forever begin
        @(posedge u_tb.clk);
        while (!(u_tb.u_top.dp_rst_n === 1'b1 && u_tb.u_top.en_feq === 1'b0)) @(posedge u_tb.clk);
        $dumpon;
        $display("POWER: enables low from cycle %0d", u_tb.cycle);
        // Stop as soon as the exit is requested, before the enables rise
        while (u_tb.u_top.idle === 1'b1 && u_tb.u_top.dp_rst_n === 1'b1) @(posedge u_tb.clk);
        $dumpoff;
      end
    end else begin
      // Dump the traced enables over one window after the start-up software reset
      while (u_tb.u_top.srst !== 1'b1) @(posedge u_tb.clk);
      while (u_tb.u_top.dp_rst_n !== 1'b1) @(posedge u_tb.clk);
      repeat (settle) @(posedge u_tb.clk);
      $display("POWER: window of %0d cycles from cycle %0d", window, u_tb.cycle);
      $dumpfile(vcd);
      $dumpvars(0, u_tb.u_top);
      repeat (window) @(posedge u_tb.clk);
      $dumpoff;
      $display("POWER: window ends at cycle %0d", u_tb.cycle);
    end
  end

endmodule
