// Timing recovery testbench

`timescale 1ns / 1ps

module hd_timing_tb;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam int RESET_CYCLES = 10;
  localparam int DRAIN_CYCLES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic en = 1'b1;
  logic valid = 1'b0;
  logic track = 1'b0;
  cfg_timing_t cfg;
  cfg_timing_t cfg_next;
  cfg_timing_t cfg_last;
  cplx_t [NPOL-1:0] data_in;
  logic strobe;
  logic last;
  cplx_t [NPOL-1:0] data_out;
  logic [31:0] integ;
  logic sat_nco;
  logic sat_loop;
  logic [NPOL-1:0] sat_farrow;

  int in_fd;
  int out_fd;
  int cycle;
  int max_cycles;
  int change_at;
  int change2_at;
  int reset_at;
  int reset_len;
  int valid_at;
  int with_en;
  int track_on;
  int track_off;
  int strobes;
  int sat_nco_count;
  int sat_loop_count;
  logic [31:0] integ_prev;

  always #1 clk = ~clk;

  hd_timing u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_test_en   (1'b0),
      .i_en        (en),
      .i_cfg       (cfg),
      .i_track     (track),
      .i_valid     (valid),
      .i_data      (data_in),
      .o_strobe    (strobe),
      .o_last      (last),
      .o_data      (data_out),
      .o_integ     (integ),
      .o_sat_nco   (sat_nco),
      .o_sat_loop  (sat_loop),
      .o_sat_farrow(sat_farrow)
  );

  // Read one configuration set, fields named with a suffix
  task automatic read_fields(input string suffix, inout cfg_timing_t fields);
    longint value;
    if ($value$plusargs({"inc", suffix, "=%d"}, value)) fields.inc = 32'(value);
    if ($value$plusargs({"loop_en", suffix, "=%d"}, value)) fields.loop_en = value[0];
    if ($value$plusargs({"freeze", suffix, "=%d"}, value)) fields.freeze = value[0];
    if ($value$plusargs({"kp_mant", suffix, "=%d"}, value)) fields.kp.mant = 4'(value);
    if ($value$plusargs({"kp_shift", suffix, "=%d"}, value)) fields.kp.shift = 5'(value);
    if ($value$plusargs({"ki_mant", suffix, "=%d"}, value)) fields.ki.mant = 4'(value);
    if ($value$plusargs({"ki_shift", suffix, "=%d"}, value)) fields.ki.shift = 5'(value);
    if ($value$plusargs({"narrow_steps", suffix, "=%d"}, value)) fields.narrow_steps = 4'(value);
    if ($value$plusargs({"narrow_period", suffix, "=%d"}, value)) fields.narrow_period = 16'(value);
  endtask

  // Read the configuration, an optional change and an optional reset
  task automatic read_config();
    cfg = '0;
    if (!$test$plusargs("inc=")) $fatal(1, "hd_timing_tb: +inc missing");
    read_fields("", cfg);
    cfg_next = cfg;
    read_fields("2", cfg_next);
    cfg_last = cfg_next;
    read_fields("3", cfg_last);
    change_at  = -1;
    change2_at = -1;
    reset_at   = -1;
    reset_len  = 8;
    valid_at   = 0;
    with_en    = 0;
    track_on   = -1;
    track_off  = -1;
    void'($value$plusargs("track_on=%d", track_on));
    void'($value$plusargs("track_off=%d", track_off));
    void'($value$plusargs("valid_at=%d", valid_at));
    void'($value$plusargs("with_en=%d", with_en));
    max_cycles = 2_000_000;
    void'($value$plusargs("change_at=%d", change_at));
    void'($value$plusargs("change2_at=%d", change2_at));
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_len=%d", reset_len));
    void'($value$plusargs("max_cycles=%d", max_cycles));
  endtask

  // Open the input and output files
  task automatic open_files();
    in_fd  = open_arg("hd_timing_tb", "in", "r");
    out_fd = open_arg("hd_timing_tb", "out", "w");
  endtask

  // Fetch one input sample, false at the end of the file
  // A fifth column, when present, is the unit enable of that cycle.
  task automatic next_sample(output bit ok);
    longint values[];
    en = 1'b1;
    ok = read_ints(in_fd, with_en ? 5 : 4, values);
    if (!ok) begin
      data_in = '0;
      return;
    end
    for (int p = 0; p < NPOL; p++) begin
      data_in[p].re = smp_t'(values[2*p]);
      data_in[p].im = smp_t'(values[2*p+1]);
    end
    if (with_en != 0) en = values[4][0];
  endtask

  // Record the outputs of the current cycle
  task automatic record_cycle();
    if (strobe) begin
      longint fields[];
      fields = new[8];
      fields[0] = cycle;
      fields[1] = int'(last);
      for (int p = 0; p < NPOL; p++) begin
        fields[2+2*p] = int'(data_out[p].re);
        fields[3+2*p] = int'(data_out[p].im);
      end
      fields[6] = int'(signed'(integ));
      fields[7] = int'(sat_farrow);
      write_ints(out_fd, "S", fields);
      strobes++;
    end
    if (integ != integ_prev) begin
      write_ints(out_fd, "I", {cycle, int'(signed'(integ))});
      integ_prev = integ;
    end
    if (sat_nco) sat_nco_count++;
    if (sat_loop) begin
      write_ints(out_fd, "L", {cycle});
      sat_loop_count++;
    end
  endtask

  // Stop a run that does not end
  initial begin
    #1;
    wait (max_cycles > 0);
    repeat (max_cycles) @(posedge clk);
    $display("hd_timing_tb: watchdog expired after %0d cycles", max_cycles);
    $fatal(1, "hd_timing_tb: watchdog");
  end

  initial begin
    bit ok;
    int drain;
    read_config();
    open_files();
    data_in = '0;
    integ_prev = '0;

    // Hold reset
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    cycle = 0;

    // Drive every sample, then drain the pipeline
    drain = 0;
    while (drain < DRAIN_CYCLES) begin
      if (cycle == change_at) cfg = cfg_next;
      if (cycle == change2_at) cfg = cfg_last;
      if (cycle == reset_at) rst_n = 1'b0;
      if (cycle == reset_at + reset_len) rst_n = 1'b1;
      valid = (cycle >= valid_at);
      track = track_on >= 0 && cycle >= track_on && !(track_off >= 0 && cycle >= track_off);
      next_sample(ok);
      if (!ok) drain++;

      // Let the enable reach the outputs before they are recorded
      #0.5;
      record_cycle();
      @(negedge clk);
      cycle++;
      if (cycle % 100_000 == 0) $display("hd_timing_tb: cycle %0d, %0d strobes", cycle, strobes);
    end

    write_ints(out_fd, "C", {cycle, strobes, sat_nco_count, sat_loop_count});
    $fclose(out_fd);
    $display("hd_timing_tb: %0d cycles, %0d strobes", cycle, strobes);
    $finish;
  end

endmodule
