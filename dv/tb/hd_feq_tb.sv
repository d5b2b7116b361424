// Equalizer filter testbench

module hd_feq_tb;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n;
  logic [NPATH-1:0][NBANK-1:0] bank_en;
  logic hs_strobe;
  logic hs_last;
  cplx_t [NPOL-1:0] hs_data;
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;
  logic commit_arm;
  logic slot_start;
  logic slot_valid;
  logic [1:0] slot_phase;
  symcnt_t slot_count;
  cplx_t [NPOL-1:0][NBANK-1:0] reg_x;
  logic valid;
  cplx_t [NPOL-1:0] y;
  meta_t meta;
  logic [NPOL-1:0] sat;

  int unsigned cycle = 0;
  int stim_fd;
  int dump_fd;
  int arm_percent = 25;

  hd_feq u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_test_en   (1'b0),
      .i_en        (1'b1),
      .i_bank_en   (bank_en),
      .i_hs_strobe (hs_strobe),
      .i_hs_last   (hs_last),
      .i_hs_data   (hs_data),
      .i_taps      (taps),
      .i_commit_arm(commit_arm),
      .o_slot_start(slot_start),
      .o_slot_valid(slot_valid),
      .o_slot_phase(slot_phase),
      .o_slot_count(slot_count),
      .o_reg_x     (reg_x),
      .o_valid     (valid),
      .o_y         (y),
      .o_meta      (meta),
      .o_sat       (sat)
  );

  always #1 clk = ~clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Drive a random commit arm every cycle
  always @(negedge clk) begin
    commit_arm <= ($urandom_range(99) < arm_percent);
  end

  // Dump what the filter shows in the cycle ending at this edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (slot_start) begin
        write_ints(dump_fd, "S", {longint'(cycle), longint'(slot_count), longint'(commit_arm)});
      end
      if (slot_valid) begin
        $fdisplay(dump_fd, "R %0d %0d %0d %h", cycle, slot_count, slot_phase, reg_x);
      end
      if (valid) begin
        $fdisplay(dump_fd, "Y %0d %0d %0d %b %h", cycle, meta.count, meta.tag, sat, y);
      end else if (sat != '0) begin
        $fdisplay(dump_fd, "E %0d sat without valid", cycle);
      end
    end
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // Send one half-symbol sample after a gap
  task automatic send(int gap, logic last, cplx_t [NPOL-1:0] data);
    hs_strobe = 1'b0;
    idle(gap);
    hs_strobe = 1'b1;
    hs_last   = last;
    hs_data   = data;
    @(negedge clk);
    hs_strobe = 1'b0;
    hs_data   = 'x;
  endtask

  // Read the stimulus file and play it
  task automatic play();
    string code;
    longint fields[];
    int path;
    logic [NBANK-1:0] mask;
    cplx_t [NPOL-1:0] data;
    while ($fscanf(
        stim_fd, "%s", code
    ) == 1) begin
      case (code)
        "W": begin
          need_ints("hd_feq_tb", stim_fd, 4, fields);
          taps[fields[0]][fields[1]].re = tap_t'(fields[2]);
          taps[fields[0]][fields[1]].im = tap_t'(fields[3]);
        end
        "B": begin
          void'($fscanf(stim_fd, "%d %h", path, mask));
          bank_en[path] = mask;
        end
        "A": begin
          need_ints("hd_feq_tb", stim_fd, 1, fields);
          arm_percent = int'(fields[0]);
        end
        "X": begin
          need_ints("hd_feq_tb", stim_fd, 2 + 2 * NPOL, fields);
          for (int pol = 0; pol < NPOL; pol++) begin
            data[pol].re = smp_t'(fields[2+2*pol]);
            data[pol].im = smp_t'(fields[3+2*pol]);
          end
          send(int'(fields[0]), fields[1][0], data);
        end
        "G": begin
          need_ints("hd_feq_tb", stim_fd, 1, fields);
          idle(int'(fields[0]));
        end
        "Z": begin
          need_ints("hd_feq_tb", stim_fd, 1, fields);
          rst_n = 1'b0;
          idle(int'(fields[0]));
          rst_n = 1'b1;
        end
        default: begin
          $display("FAIL unknown stimulus record %s", code);
          $fatal(1, "stimulus");
        end
      endcase
    end
  endtask

  initial begin
    stim_fd = open_arg("hd_feq_tb", "stim", "r");
    dump_fd = open_arg("hd_feq_tb", "dump", "w");

    // Reset
    rst_n = 1'b0;
    hs_strobe = 1'b0;
    hs_last = 1'b0;
    hs_data = '0;
    bank_en = '1;
    taps = '0;
    idle(6);
    rst_n = 1'b1;
    idle(3);

    play();
    idle(60);
    $fclose(dump_fd);
    $display("PASS end of stimulus at cycle %0d", cycle);
    $finish;
  end

endmodule
