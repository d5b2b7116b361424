// Gate-level reset check

`timescale 1ns / 1ps

module hd_gate_tb;

  localparam real CLK_PERIOD = 2.083;
  localparam int RESET_CYCLES = 16;
  localparam int SETTLE_CYCLES = 64;

  int errors = 0;

  `include "gate_ports.vh"

  `GATE_TOP u_dut (.*);

  // Run the clock from the first instant, with every register left at X
  initial i_clk = 1'b0;
  always #(CLK_PERIOD / 2) i_clk = ~i_clk;

  initial begin
    $display("[gate] holding reset from X for %0d cycles", RESET_CYCLES);
    i_rst_n = 1'b0;
    drive_idle();
    repeat (RESET_CYCLES) @(posedge i_clk);

    $display("[gate] checking control outputs in reset");
    #(CLK_PERIOD / 4);
    check_known("in reset");

    @(negedge i_clk);
    i_rst_n = 1'b1;
    $display("[gate] reset released, idling for %0d cycles", SETTLE_CYCLES);
    for (int cycle = 0; cycle < SETTLE_CYCLES; cycle++) begin
      @(negedge i_clk);
      check_known($sformatf("cycle %0d after reset", cycle));
    end

    if (errors == 0) begin
      $display("[gate] PASS");
    end else begin
      $display("[gate] FAIL: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule
