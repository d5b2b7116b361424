// ASAP7 sequential cells for Verilator

// Use these two cells in place of the PDK's models in Verilator builds. Verilator turns each UDP
// table of those models into processes triggered by every input of every instance, and the C++ of a
// whole netlist is then too large to compile. Icarus runs keep the PDK's models.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable;

  // Hold the enable while the clock is high
  always @(*) if (!CLK) enable = ENA | SE;

  assign GCLK = CLK & enable;

endmodule
