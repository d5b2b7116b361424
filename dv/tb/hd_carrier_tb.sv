// Carrier loop unit testbench

`timescale 1ns / 1ps

module hd_carrier_tb;
  import hd_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 60;
  localparam int STATE_DELAY = 5;
  localparam int CFG_FIELDS = 19;
  localparam int SLOT_FIELDS = 2;
  localparam int FE_FIELDS = 7;
  localparam int BASE_FIELDS = 2 + CFG_FIELDS + SLOT_FIELDS + 2 * NPOL;
  localparam int MAX_FIELDS = BASE_FIELDS + FE_FIELDS + NPOL;
  localparam int FE_SAT_DELAY = 18;
  localparam int FE_DELTA_DELAY = 43;
  localparam int SLOT_LEAD = 2;
  localparam int MAX_INJECT = 8192;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_carrier_t cfg_carrier;
  cfg_slicer_t cfg_slicer;
  logic in_valid;
  cplx_t [NPOL-1:0] in_y;
  meta_t in_meta;
  logic slot_start;
  symcnt_t slot_count;
  logic fd_mode;
  logic restart;
  car_fe_ctl_t fe_ctl;
  logic [NPOL-1:0] restart_keep;

  logic rot_valid;
  cplx_t [NPOL-1:0] rot_z;
  meta_t rot_meta;
  logic err_valid;
  cplx_t [NPOL-1:0] err;
  meta_t err_meta;
  logic [1:0][23:0] freq;
  logic [1:0][15:0] phase;
  logic [NPOL-1:0] sat_rot;
  logic [NPOL-1:0] sat_loop;
  logic [NPOL-1:0] sat_err;
  logic [NPOL-1:0] sat_fd;
  logic [NPOL-1:0] sat_fe;
  logic cma_y;
  int cma_y_arg;
  logic [NPOL-1:0] dfe_on;
  logic src_valid;
  cplx_t [NPOL-1:0] src;
  meta_t src_meta;

  logic dec_valid;
  cplx_t [NPOL-1:0] dec;
  cplx_t [NPOL-1:0] dec_err;
  cplx_t [NPOL-1:0] car_dec_err;
  meta_t dec_meta;
  logic llr_valid;
  llr_t [NPOL-1:0][NLLR-1:0] llr;
  order_t llr_order;
  meta_t llr_meta;
  logic [NPOL-1:0] sat_llr;
  logic [NPOL-1:0] sat_dec_err;

  string stim_path;
  string dump_path;
  string inject_path;
  int stim_fd;
  int dump_fd;
  int num_in;
  int num_z;
  int num_err;
  int num_llr;
  int num_push;
  int fd_ticks;
  int fe_ticks;
  int cycle;
  int max_cycles;
  logic [STATE_DELAY:0] in_history;
  logic [FE_DELTA_DELAY:0] fe_history;
  int state_count;
  int fe_sat_count;
  int fe_delta_count;
  int sat_loop_total[NPOL];
  logic inject_on;
  int inject_count;
  cplx_t [NPOL-1:0] inject_err[MAX_INJECT];

  always #1 clk = ~clk;

  hd_carrier u_carrier (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_test_en     (1'b0),
      .i_en          (1'b1),
      .i_cfg         (cfg_carrier),
      .i_order       (cfg_slicer.order),
      .i_slot_start  (slot_start),
      .i_slot_count  (slot_count),
      .i_fd_mode     (fd_mode),
      .i_car_set     (CAR_SET_HOST),
      .i_fe_ctl      (fe_ctl),
      .i_restart     (restart),
      .i_restart_keep(restart_keep),
      .i_cma_y       (cma_y),
      .i_valid       (in_valid),
      .i_y           (in_y),
      .i_meta        (in_meta),
      .o_valid       (rot_valid),
      .o_z           (rot_z),
      .o_meta        (rot_meta),
      .i_dfe_valid   (rot_valid),
      .i_dfe_z       (rot_z),
      .i_dfe_on      (dfe_on),
      .i_dfe_meta    (rot_meta),
      .i_dec_valid   (dec_valid),
      .i_dec         (dec),
      .i_dec_err     (car_dec_err),
      .i_dec_meta    (dec_meta),
      .o_err_valid   (err_valid),
      .o_err         (err),
      .o_err_meta    (err_meta),
      .o_src_valid   (src_valid),
      .o_src         (src),
      .o_src_meta    (src_meta),
      .o_freq        (freq),
      .o_phase       (phase),
      .o_sat_rot     (sat_rot),
      .o_sat_loop    (sat_loop),
      .o_sat_err     (sat_err),
      .o_sat_fd      (sat_fd),
      .o_sat_fe      (sat_fe)
  );

  hd_slicer u_slicer (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_en  (1'b0),
      .i_en       (1'b1),
      .i_cfg      (cfg_slicer),
      .i_valid    (rot_valid),
      .i_z        (rot_z),
      .i_meta     (rot_meta),
      .o_dec_valid(dec_valid),
      .o_dec      (dec),
      .o_dec_err  (dec_err),
      .o_dec_meta (dec_meta),
      .o_valid    (llr_valid),
      .o_llr      (llr),
      .o_order    (llr_order),
      .o_meta     (llr_meta),
      .o_sat      (sat_llr),
      .o_sat_err  (sat_dec_err)
  );

  // Mark the section of a polarization as running by a pattern of the symbol count
  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      dfe_on[p] = rot_meta.count[p] ^ rot_meta.count[2];
    end
  end

  // Take the carrier error from the slicer or from the injection file
  always_comb begin
    car_dec_err = dec_err;
    if (inject_on && dec_valid && dec_meta.count < symcnt_t'(inject_count)) begin
      car_dec_err = inject_err[dec_meta.count[$clog2(MAX_INJECT)-1:0]];
    end
  end

  // Read the injected errors, one symbol per line
  task automatic read_inject();
    int fd;
    int value;
    int count;
    cplx_t [NPOL-1:0] entry;
    fd = $fopen(inject_path, "r");
    if (fd == 0) $fatal(1, "hd_carrier_tb: cannot open %s", inject_path);
    inject_count = 0;
    forever begin
      count = 0;
      for (int f = 0; f < 2 * NPOL; f++) begin
        count += $fscanf(fd, "%d", value);
        if (f % 2 == 0) entry[f/2].re = smp_t'(value);
        else entry[f/2].im = smp_t'(value);
      end
      if (count != 2 * NPOL) break;
      if (inject_count == MAX_INJECT)
        $fatal(1, "hd_carrier_tb: more than %0d injected errors", MAX_INJECT);
      inject_err[inject_count] = entry;
      inject_count++;
    end
    $fclose(fd);
    $display("hd_carrier_tb: %0d injected errors", inject_count);
  endtask

  // Split a line into decimal integers, returning their count
  function automatic int parse_line(input string line, output int fields[MAX_FIELDS]);
    int count;
    int value;
    int sign;
    bit in_number;
    count = 0;
    value = 0;
    sign = 1;
    in_number = 0;
    for (int c = 0; c <= line.len(); c++) begin
      byte ch;
      ch = (c < line.len()) ? line.getc(c) : " ";
      if (ch == "-" && !in_number) begin
        sign = -1;
      end else if (ch >= "0" && ch <= "9") begin
        value = value * 10 + int'(ch - "0");
        in_number = 1;
      end else begin
        if (in_number) begin
          if (count < MAX_FIELDS) fields[count] = sign * value;
          count++;
        end
        value = 0;
        sign = 1;
        in_number = 0;
      end
    end
    return count;
  endfunction

  // Read one record, one line: gap, tag, carrier and slicer fields, mode, restart, then y per
  // polarization. An extended record then gives the estimator control of the slot (quiet, acc,
  // block_end, first_block, stage_end, b, load) and the restart keep flag per polarization, and a
  // record without them leaves both at zero.
  task automatic read_record(output int ok, output int gap, output logic tag,
                             output cfg_carrier_t record_carrier, output cfg_slicer_t record_slicer,
                             output logic record_mode, output logic record_restart,
                             output cplx_t [NPOL-1:0] record_y, output car_fe_ctl_t record_fe,
                             output logic [NPOL-1:0] record_keep);
    int fields[MAX_FIELDS];
    int count;
    string line;
    ok = 0;
    count = 0;
    while (count == 0) begin
      if ($fgets(line, stim_fd) == 0) return;
      count = parse_line(line, fields);
    end
    if (count != BASE_FIELDS && count != MAX_FIELDS)
      $fatal(
          1,
          "hd_carrier_tb: record of %0d fields, %0d or %0d expected",
          count,
          BASE_FIELDS,
          MAX_FIELDS
      );
    ok = 1;
    gap = fields[0];
    tag = fields[1][0];
    record_carrier = '0;
    record_carrier.loop_en = fields[2][0];
    record_carrier.freeze = fields[3][0];
    record_carrier.kp.mant = 4'(fields[4]);
    record_carrier.kp.shift = 5'(fields[5]);
    record_carrier.ki.mant = 4'(fields[6]);
    record_carrier.ki.shift = 5'(fields[7]);
    record_carrier.freq_init = 24'(fields[8]);
    record_slicer.order = order_t'(fields[9]);
    for (int s = 0; s < 6; s++) begin
      record_slicer.llr_scale[s] = 16'(fields[10+s]);
    end
    record_carrier.kf.mant = 4'(fields[16]);
    record_carrier.kf.shift = 5'(fields[17]);
    record_carrier.fd_span = 8'(fields[18]);
    record_carrier.fd_ring_tol = 8'(fields[19]);
    record_carrier.dd_weight = fields[20][0];
    record_mode = fields[2+CFG_FIELDS][0];
    record_restart = fields[3+CFG_FIELDS][0];
    for (int p = 0; p < NPOL; p++) begin
      record_y[p].re = smp_t'(fields[2+CFG_FIELDS+SLOT_FIELDS+2*p]);
      record_y[p].im = smp_t'(fields[3+CFG_FIELDS+SLOT_FIELDS+2*p]);
    end
    record_fe   = '0;
    record_keep = '0;
    if (count == MAX_FIELDS) begin
      record_fe.quiet = fields[BASE_FIELDS][0];
      record_fe.acc = fields[BASE_FIELDS+1][0];
      record_fe.block_end = fields[BASE_FIELDS+2][0];
      record_fe.first_block = fields[BASE_FIELDS+3][0];
      record_fe.stage_end = fields[BASE_FIELDS+4][0];
      record_fe.b = CAR_FE_B_W'(fields[BASE_FIELDS+5]);
      record_fe.load = fields[BASE_FIELDS+6][0];
      for (int p = 0; p < NPOL; p++) begin
        record_keep[p] = fields[BASE_FIELDS+FE_FIELDS+p][0];
      end
    end
  endtask

  // Drive one symbol after its idle gap, with its slot start two cycles ahead
  task automatic send_symbol(input int gap, input logic tag, input cfg_carrier_t symbol_carrier,
                             input cfg_slicer_t symbol_slicer, input logic symbol_mode,
                             input logic slot_restart, input cplx_t [NPOL-1:0] symbol_y,
                             input car_fe_ctl_t symbol_fe, input logic [NPOL-1:0] slot_keep);
    for (int c = 0; c < gap; c++) begin
      @(negedge clk);
      slot_start = (c == gap - 1 - SLOT_LEAD);
      restart = (c == gap - 1 - SLOT_LEAD) && slot_restart;
      restart_keep = (c == gap - 1 - SLOT_LEAD) ? slot_keep : '0;
      if (c == gap - 1 - SLOT_LEAD) begin
        slot_count = symcnt_t'(num_in);
        fd_mode = symbol_mode;
        fe_ctl = symbol_fe;
      end
    end
    slot_start = 1'b0;
    restart = 1'b0;
    restart_keep = '0;
    cfg_carrier = symbol_carrier;
    cfg_slicer = symbol_slicer;
    in_valid = 1'b1;
    in_y = symbol_y;
    in_meta.count = symcnt_t'(num_in);
    in_meta.tag = tag;
    @(negedge clk);
    in_valid = 1'b0;
    in_y = 'x;
    in_meta.tag = 1'b0;
    num_in++;
  endtask

  // Input history for the loop state samples
  always @(posedge clk) begin
    if (!rst_n) begin
      in_history <= '0;
      fe_history <= '0;
    end else begin
      in_history <= {in_history[STATE_DELAY-1:0], in_valid};
      fe_history <= {fe_history[FE_DELTA_DELAY-1:0], in_valid};
    end
  end

  // Record the estimator clamp of every symbol in the cycle of its pulse, and the estimate held
  // after the symbol, once a stage ending with it has been written
  always @(negedge clk) begin
    if (rst_n) begin
      if (fe_history[FE_SAT_DELAY]) begin
        for (int p = 0; p < NPOL; p++) begin
          $fdisplay(dump_fd, "X %0d %0d %0d", fe_sat_count, p, sat_fe[p]);
        end
        fe_sat_count++;
      end else if (sat_fe != '0) begin
        $fatal(1, "hd_carrier_tb: o_sat_fe outside the clamp cycle of a symbol");
      end
      if (fe_history[FE_DELTA_DELAY]) begin
        for (int p = 0; p < NPOL; p++) begin
          $fdisplay(dump_fd, "D %0d %0d %0d", fe_delta_count, p, int'($signed(u_carrier.delta[p])));
        end
        fe_delta_count++;
      end
    end
  end

  // Record rotator output, errors, loop state and slicer results
  always @(negedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NPOL; p++) begin
        sat_loop_total[p] += int'(sat_loop[p]);
      end
      if (!err_valid && sat_err != '0) begin
        $fatal(1, "hd_carrier_tb: o_sat_err without o_err_valid");
      end
      if (rot_valid) begin
        for (int p = 0; p < NPOL; p++) begin
          $fdisplay(dump_fd, "Z %0d %0d %0d %0d %0d", rot_meta.count, p, int'(rot_z[p].re),
                    int'(rot_z[p].im), sat_rot[p]);
        end
        num_z++;
      end
      if (src_valid) begin
        for (int p = 0; p < NPOL; p++) begin
          $fdisplay(dump_fd, "S %0d %0d %0d %0d", src_meta.count, p, int'(src[p].re),
                    int'(src[p].im));
        end
      end
      if (err_valid) begin
        for (int p = 0; p < NPOL; p++) begin
          $fdisplay(dump_fd, "E %0d %0d %0d %0d %0d", err_meta.count, p, int'(err[p].re),
                    int'(err[p].im), sat_err[p]);
        end
        num_err++;
      end
      if (in_history[STATE_DELAY]) begin
        for (int p = 0; p < 2; p++) begin
          $fdisplay(dump_fd, "F %0d %0d %0d %0d %0d", state_count, p, freq[p], phase[p],
                    (p < NPOL) ? sat_loop_total[p%NPOL] : 0);
        end
        state_count++;
      end
      if (llr_valid) begin
        for (int p = 0; p < NPOL; p++) begin
          $fwrite(dump_fd, "L %0d %0d %0d %0d", llr_meta.count, llr_order, p, sat_llr[p]);
          for (int k = 0; k < NLLR; k++) begin
            $fwrite(dump_fd, " %0d", int'(llr[p][k]));
          end
          $fwrite(dump_fd, "\n");
        end
        num_llr++;
      end
    end
  end

  // Record the loop entry of every symbol with the detector clamp
  int push_u[NPOL];
  int push_f[NPOL];

  for (genvar p = 0; p < NPOL; p++) begin : g_push
    assign push_u[p] = int'(u_carrier.g_pol[p].u_loop.push_u);
    assign push_f[p] = int'(u_carrier.g_pol[p].u_loop.push_f);
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (u_carrier.queue_push) begin
        for (int p = 0; p < NPOL; p++) begin
          $fdisplay(dump_fd, "Q %0d %0d %0d %0d %0d", num_push, p, push_u[p], push_f[p], sat_fd[p]);
        end
        num_push++;
      end else if (sat_fd != '0) begin
        $fatal(1, "hd_carrier_tb: o_sat_fd without a push");
      end
    end
  end

  // Count ticks of the last frequency detector stage clock, which only FD symbols may open
  always @(posedge u_carrier.clk_fd[CAR_FD_PUSH]) begin
    if (rst_n) fd_ticks++;
  end

  // Count ticks of the estimator's clamp stage clock, which only symbols with acc may open
  always @(posedge u_carrier.u_fe.clk_fe_sat) begin
    if (rst_n) fe_ticks++;
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "hd_carrier_tb: watchdog expired after %0d cycles", cycle);
    end
  end

  initial begin
    int ok;
    int gap;
    logic tag;
    logic record_mode;
    logic record_restart;
    car_fe_ctl_t record_fe;
    logic [NPOL-1:0] record_keep;
    cfg_carrier_t record_carrier;
    cfg_slicer_t record_slicer;
    cplx_t [NPOL-1:0] record_y;

    cycle = 0;
    num_in = 0;
    num_z = 0;
    num_err = 0;
    num_llr = 0;
    state_count = 0;
    fe_sat_count = 0;
    fe_delta_count = 0;
    fe_ctl = '0;
    restart_keep = '0;
    for (int p = 0; p < NPOL; p++) sat_loop_total[p] = 0;
    in_valid = 1'b0;
    in_y = '0;
    in_meta = '0;
    slot_start = 1'b0;
    slot_count = '0;
    fd_mode = 1'b0;
    restart = 1'b0;
    num_push = 0;
    fd_ticks = 0;
    fe_ticks = 0;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "hd_carrier_tb: +stim missing");
    if (!$value$plusargs("dump=%s", dump_path)) $fatal(1, "hd_carrier_tb: +dump missing");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    if (!$value$plusargs("cma_y=%d", cma_y_arg)) cma_y_arg = 0;
    cma_y = cma_y_arg != 0;
    inject_on = 1'b0;
    inject_count = 0;
    if ($value$plusargs("inject=%s", inject_path)) begin
      read_inject();
      inject_on = 1'b1;
    end
    stim_fd = $fopen(stim_path, "r");
    dump_fd = $fopen(dump_path, "w");
    if (stim_fd == 0 || dump_fd == 0) $fatal(1, "hd_carrier_tb: cannot open files");

    // Reset with the configuration of the first record
    read_record(ok, gap, tag, record_carrier, record_slicer, record_mode, record_restart, record_y,
                record_fe, record_keep);
    if (ok == 0) $fatal(1, "hd_carrier_tb: empty stimulus");
    cfg_carrier = record_carrier;
    cfg_slicer  = record_slicer;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Symbols
    forever begin
      read_record(ok, gap, tag, record_carrier, record_slicer, record_mode, record_restart,
                  record_y, record_fe, record_keep);
      if (ok == 0) break;
      if (gap < SLOT_LEAD + 1)
        $fatal(1, "hd_carrier_tb: gap %0d leaves no room for the slot start", gap);
      send_symbol(gap, tag, record_carrier, record_slicer, record_mode, record_restart, record_y,
                  record_fe, record_keep);
    end

    repeat (DRAIN_CYCLES) @(negedge clk);
    $fdisplay(dump_fd, "G %0d %0d", fd_ticks, fe_ticks);
    $display("hd_carrier_tb: %0d symbols in, %0d rotated, %0d errors, %0d LLR records", num_in,
             num_z, num_err, num_llr);
    if (num_z != num_in || num_err != num_in || num_llr != num_in || state_count != num_in
        || num_push != num_in || fe_sat_count != num_in || fe_delta_count != num_in) begin
      $fatal(1, "hd_carrier_tb: symbol count mismatch");
    end
    $fclose(dump_fd);
    $finish;
  end

endmodule
