// Tap store testbench

module hd_adapt_tb;
  import hd_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int EXTRA_W = TAP_ACC_W - TAP_W;

  logic clk = 1'b0;
  logic rst_n;
  logic en;
  cfg_adapt_t cfg;
  logic slot_start;
  logic slot_valid;
  logic [1:0] slot_phase;
  logic restart;
  logic tap_we;
  logic [PATH_IDX_W-1:0] tap_path;
  logic [TAP_IDX_W-1:0] tap_idx;
  ctap_t tap_wdata;
  ctap_t tap_rdata;
  ctap_t [NPATH-1:0][NTAPS-1:0] taps;
  ctap_t [NPATH-1:0][NTAPS-1:0] taps_prev;
  logic [NPATH-1:0] sat;
  logic [NPATH-1:0][NTAPS-1:0][EXTRA_W-1:0] extra_re;
  logic [NPATH-1:0][NTAPS-1:0][EXTRA_W-1:0] extra_im;

  int unsigned cycle = 0;
  int unsigned slots = 0;
  int gap_max = 0;
  int gap_left = 0;
  logic restart_req = 1'b0;
  logic prev_valid;
  logic [1:0] prev_phase;
  int stim_fd;
  int dump_fd;

  hd_adapt u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_test_en   (1'b0),
      .i_en        (en),
      .i_bank_en   ('1),
      .i_cfg       (cfg),
      .i_slot_start(slot_start),
      .i_slot_valid(slot_valid),
      .i_slot_phase(slot_phase),
      .i_reg_x     ('0),
      .i_err_valid (1'b0),
      .i_err       ('0),
      .i_err_meta  ('0),
      .i_restart   (restart),
      .i_tap_we    (tap_we),
      .i_tap_path  (tap_path),
      .i_tap_idx   (tap_idx),
      .i_tap_wdata (tap_wdata),
      .o_tap_rdata (tap_rdata),
      .o_taps      (taps),
      .o_sat       (sat)
  );

  // Extra fraction bits, seen through the hierarchy
  for (genvar path = 0; path < NPATH; path++) begin : g_extra
    for (genvar k = 0; k < NTAPS; k++) begin : g_tap
      assign extra_re[path][k] = u_dut.g_store[path].re_r[k][EXTRA_W-1:0];
      assign extra_im[path][k] = u_dut.g_store[path].im_r[k][EXTRA_W-1:0];
    end
  end

  always #1 clk = ~clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Generate slots of four cycles with random gaps, restart at a slot start on request
  always @(negedge clk) begin
    if (!rst_n) begin
      slot_valid <= 1'b0;
      slot_start <= 1'b0;
      slot_phase <= 2'd0;
      restart    <= 1'b0;
      gap_left   <= 0;
    end else if (slot_valid && slot_phase != 2'd3) begin
      slot_phase <= slot_phase + 2'd1;
      slot_start <= 1'b0;
      restart    <= 1'b0;
    end else if (slot_valid && gap_max > 0) begin
      slot_valid <= 1'b0;
      slot_start <= 1'b0;
      restart    <= 1'b0;
      gap_left   <= $urandom_range(gap_max);
    end else if (gap_left > 0) begin
      gap_left <= gap_left - 1;
    end else begin
      slot_valid  <= 1'b1;
      slot_start  <= 1'b1;
      slot_phase  <= 2'd0;
      restart     <= restart_req;
      restart_req <= 1'b0;
      slots       <= slots + 1;
    end
  end

  // Dump tap changes, restarts and saturation in the cycle ending at this edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (restart) begin
        $fdisplay(dump_fd, "I %0d", cycle);
      end
      if (taps != taps_prev) begin
        $fdisplay(dump_fd, "U %0d %0d %0d", cycle, prev_valid, prev_phase);
      end
      if (sat != '0) begin
        $fdisplay(dump_fd, "O %0d %b", cycle, sat);
      end
    end
    taps_prev  <= taps;
    prev_valid <= slot_valid;
    prev_phase <= slot_phase;
  end

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_slots(int count);
    int unsigned target;
    target = slots + count;
    while (slots < target) @(negedge clk);
  endtask

  task automatic host_write(int path, int index, int re, int im);
    tap_we       = 1'b1;
    tap_path     = PATH_IDX_W'(path);
    tap_idx      = TAP_IDX_W'(index);
    tap_wdata.re = tap_t'(re);
    tap_wdata.im = tap_t'(im);
    @(negedge clk);
    tap_we = 1'b0;
  endtask

  // Write and read the same tap, sampling the read register one and two cycles after the write
  task automatic host_write_read(int path, int index, int re, int im);
    logic [2*TAP_W-1:0] word;
    host_write(path, index, re, im);
    word = tap_rdata;
    $fdisplay(dump_fd, "D %0d %0d %h", path, index, word);
    @(negedge clk);
    word = tap_rdata;
    $fdisplay(dump_fd, "D %0d %0d %h", path, index, word);
  endtask

  task automatic host_read(int path, int index);
    logic [2*TAP_W-1:0] word;
    tap_path = PATH_IDX_W'(path);
    tap_idx  = TAP_IDX_W'(index);
    @(negedge clk);
    word = tap_rdata;
    $fdisplay(dump_fd, "D %0d %0d %h", path, index, word);
  endtask

  // Request a restart and wait until its slot has ended
  task automatic do_restart();
    restart_req = 1'b1;
    while (restart_req) @(negedge clk);
    idle(6);
  endtask

  task automatic dump_taps();
    logic [  2*TAP_W-1:0] word;
    logic [2*EXTRA_W-1:0] extra;
    for (int path = 0; path < NPATH; path++) begin
      for (int k = 0; k < NTAPS; k++) begin
        word  = taps[path][k];
        extra = {extra_re[path][k], extra_im[path][k]};
        $fdisplay(dump_fd, "T %0d %0d %h %h", path, k, word, extra);
      end
    end
  endtask

  // Read the stimulus file and play it
  task automatic play();
    string code;
    int path;
    int index;
    int re;
    int im;
    int mode;
    int center;
    int freeze;
    int enable;
    int count;
    while ($fscanf(
        stim_fd, "%s", code
    ) == 1) begin
      case (code)
        "C": begin
          void'($fscanf(stim_fd, "%d %d %d", mode, center, freeze));
          cfg.init_mode = init_mode_e'(mode);
          cfg.center    = TAP_IDX_W'(center);
          cfg.freeze    = 4'(freeze);
        end
        "P": begin
          void'($fscanf(stim_fd, "%d", gap_max));
        end
        "E": begin
          void'($fscanf(stim_fd, "%d", enable));
          en = enable[0];
        end
        "W": begin
          void'($fscanf(stim_fd, "%d %d %d %d", path, index, re, im));
          host_write(path, index, re, im);
        end
        "K": begin
          void'($fscanf(stim_fd, "%d %d %d %d", path, index, re, im));
          host_write_read(path, index, re, im);
        end
        "R": begin
          void'($fscanf(stim_fd, "%d %d", path, index));
          host_read(path, index);
        end
        "I": begin
          $fdisplay(dump_fd, "M %0d %0d", cfg.init_mode, cfg.center);
          do_restart();
        end
        "Q": begin
          void'($fscanf(stim_fd, "%d", count));
          wait_slots(count);
        end
        "G": begin
          void'($fscanf(stim_fd, "%d", count));
          idle(count);
        end
        "Z": begin
          dump_taps();
        end
        "X": begin
          void'($fscanf(stim_fd, "%d", count));
          rst_n = 1'b0;
          idle(count);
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
    string stim_name;
    string dump_name;
    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("dump=%s", dump_name)) begin
      $fatal(1, "need +stim= and +dump=");
    end
    stim_fd = $fopen(stim_name, "r");
    dump_fd = $fopen(dump_name, "w");
    if (stim_fd == 0 || dump_fd == 0) begin
      $fatal(1, "cannot open stimulus or dump file");
    end

    // Reset
    cfg = '0;
    en = 1'b1;
    rst_n = 1'b0;
    tap_we = 1'b0;
    tap_path = '0;
    tap_idx = '0;
    tap_wdata = '0;
    idle(6);
    rst_n = 1'b1;
    idle(3);

    play();
    idle(10);
    $fclose(dump_fd);
    $display("PASS end of stimulus at cycle %0d", cycle);
    $finish;
  end

endmodule
