// Slicer unit testbench

`timescale 1ns / 1ps

module hd_slicer_tb;
  import hd_pkg::*;
  import hd_tb_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int DRAIN_CYCLES = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  cfg_slicer_t cfg;
  logic in_valid;
  cplx_t [NPOL-1:0] in_z;
  meta_t in_meta;
  logic dec_valid;
  cplx_t [NPOL-1:0] dec;
  cplx_t [NPOL-1:0] dec_err;
  meta_t dec_meta;
  logic out_valid;
  llr_t [NPOL-1:0][NLLR-1:0] llr;
  order_t out_order;
  meta_t out_meta;
  logic [NPOL-1:0] sat;
  logic [NPOL-1:0] sat_err;

  int stim_fd;
  int dump_fd;
  int num_in;
  int num_dec;
  int num_out;
  int cycle;
  int max_cycles;

  always #1 clk = ~clk;

  hd_slicer u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_en  (1'b0),
      .i_en       (1'b1),
      .i_cfg      (cfg),
      .i_valid    (in_valid),
      .i_z        (in_z),
      .i_meta     (in_meta),
      .o_dec_valid(dec_valid),
      .o_dec      (dec),
      .o_dec_err  (dec_err),
      .o_dec_meta (dec_meta),
      .o_valid    (out_valid),
      .o_llr      (llr),
      .o_order    (out_order),
      .o_meta     (out_meta),
      .o_sat      (sat),
      .o_sat_err  (sat_err)
  );

  // Read one record: gap, tag, order, six scales, then re and im per polarization
  task automatic read_record(output int ok, output int gap, output logic tag,
                             output cfg_slicer_t record_cfg, output cplx_t [NPOL-1:0] record_z);
    longint fields[];
    ok = int'(read_ints(stim_fd, 9 + 2 * NPOL, fields));
    if (ok == 0) return;
    gap = fields[0];
    tag = fields[1][0];
    record_cfg.order = order_t'(fields[2]);
    for (int s = 0; s < 6; s++) begin
      record_cfg.llr_scale[s] = 16'(fields[3+s]);
    end
    for (int p = 0; p < NPOL; p++) begin
      record_z[p].re = smp_t'(fields[9+2*p]);
      record_z[p].im = smp_t'(fields[10+2*p]);
    end
  endtask

  // Drive one symbol after its idle gap
  task automatic send_symbol(input int gap, input logic tag, input cfg_slicer_t symbol_cfg,
                             input cplx_t [NPOL-1:0] symbol_z);
    repeat (gap) @(negedge clk);
    cfg = symbol_cfg;
    in_valid = 1'b1;
    in_z = symbol_z;
    in_meta.count = symcnt_t'(num_in);
    in_meta.tag = tag;
    @(negedge clk);
    in_valid = 1'b0;
    in_z = 'x;
    in_meta.tag = 1'b0;
    num_in++;
  endtask

  // Record decisions and LLRs
  always @(negedge clk) begin
    if (rst_n && !dec_valid && sat_err != '0) begin
      $fatal(1, "hd_slicer_tb: o_sat_err without o_dec_valid");
    end
    if (rst_n && dec_valid) begin
      for (int p = 0; p < NPOL; p++) begin
        write_ints(dump_fd, "D", {
                   longint'(dec_meta.count),
                   p,
                   int'(dec[p].re),
                   int'(dec[p].im),
                   int'(dec_err[p].re),
                   int'(dec_err[p].im),
                   int'(sat_err[p])
                   });
      end
      num_dec++;
    end
    if (rst_n && out_valid) begin
      for (int p = 0; p < NPOL; p++) begin
        longint fields[];
        fields = new[4 + NLLR];
        fields[0] = longint'(out_meta.count);
        fields[1] = int'(out_order);
        fields[2] = p;
        fields[3] = int'(sat[p]);
        for (int k = 0; k < NLLR; k++) begin
          fields[4+k] = int'(llr[p][k]);
        end
        write_ints(dump_fd, "L", fields);
      end
      num_out++;
    end
  end

  // Cycle watchdog
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > max_cycles) begin
      $fatal(1, "hd_slicer_tb: watchdog expired after %0d cycles", cycle);
    end
  end

  initial begin
    int ok;
    int gap;
    logic tag;
    cfg_slicer_t record_cfg;
    cplx_t [NPOL-1:0] record_z;

    cycle = 0;
    num_in = 0;
    num_dec = 0;
    num_out = 0;
    in_valid = 1'b0;
    in_z = '0;
    in_meta = '0;
    max_cycles = arg_int("max_cycles", 1000000);
    stim_fd = open_arg("hd_slicer_tb", "stim", "r");
    dump_fd = open_arg("hd_slicer_tb", "dump", "w");

    // Reset with the configuration of the first record
    read_record(ok, gap, tag, record_cfg, record_z);
    if (ok == 0) $fatal(1, "hd_slicer_tb: empty stimulus");
    cfg = record_cfg;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Symbols
    forever begin
      read_record(ok, gap, tag, record_cfg, record_z);
      if (ok == 0) break;
      send_symbol(gap, tag, record_cfg, record_z);
    end

    repeat (DRAIN_CYCLES) @(negedge clk);
    $display("hd_slicer_tb: %0d symbols in, %0d decisions, %0d LLR records", num_in, num_dec,
             num_out);
    if (num_dec != num_in || num_out != num_in) begin
      $fatal(1, "hd_slicer_tb: symbol count mismatch");
    end
    $fclose(dump_fd);
    $finish;
  end

endmodule
