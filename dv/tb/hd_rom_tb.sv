// Constant table testbench

module hd_rom_tb;

  logic [ 9:0] sine_addr;
  logic [15:0] sine_data;
  logic [ 6:0] log_addr;
  logic [11:0] log_data;

  hd_sincos_rom u_sine (
      .i_addr(sine_addr),
      .o_data(sine_data)
  );

  hd_mon_log_rom u_log (
      .i_addr(log_addr),
      .o_data(log_data)
  );

  // Read every address of both tables into the dump
  initial begin
    string dump;
    int fd;
    if (!$value$plusargs("dump=%s", dump)) $fatal(1, "no +dump given");
    fd = $fopen(dump, "w");
    if (fd == 0) $fatal(1, "cannot open %s", dump);
    sine_addr = '0;
    log_addr  = '0;
    for (int a = 0; a < 1024; a++) begin
      sine_addr = 10'(a);
      #1;
      $fwrite(fd, "SINE %0d %0d\n", a, sine_data);
    end
    for (int a = 0; a < 128; a++) begin
      log_addr = 7'(a);
      #1;
      $fwrite(fd, "LOG %0d %0d\n", a, log_data);
    end
    $fclose(fd);
    $display("TB PASSED");
    $finish;
  end

endmodule
