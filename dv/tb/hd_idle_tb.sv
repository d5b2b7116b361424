// Idle mode recording wrapper

module hd_idle_tb;

  hd_tb u_tb ();

  int power_fd = 0;

  initial begin
    string dir;
    dir = ".";
    void'($value$plusargs("outdir=%s", dir));
    power_fd = $fopen({dir, "/power.txt"}, "w");
    if (power_fd == 0) $fatal(1, "cannot open the power record in %s", dir);
  end

  // Record the idle request, the source and the unit enables, one row per input row
  always @(posedge u_tb.clk) begin
    if (power_fd != 0 && u_tb.run)
      $fwrite(
          power_fd,
          "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
          u_tb.cycle,
          u_tb.u_top.idle,
          u_tb.u_top.src_open,
          u_tb.u_top.en_front,
          u_tb.u_top.en_timing,
          u_tb.u_top.en_feq,
          u_tb.u_top.en_adapt,
          u_tb.u_top.en_carrier,
          u_tb.u_top.en_slicer,
          u_tb.u_top.en_acq,
          u_tb.u_top.en_mon,
          u_tb.u_top.en_out
      );
  end

  final if (power_fd != 0) $fclose(power_fd);

endmodule
