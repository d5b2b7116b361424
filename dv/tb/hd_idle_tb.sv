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

  // Record the idle request, the unit enables and the source, one row per input row
  always @(posedge u_tb.clk) begin
    if (power_fd != 0 && u_tb.run)
      $fwrite(power_fd, "%0d %0d %0d %0d %0d\n", u_tb.cycle, u_tb.u_top.idle, u_tb.u_top.en_front,
              u_tb.u_top.en_feq, u_tb.u_top.src_open);
  end

  final if (power_fd != 0) $fclose(power_fd);

endmodule
