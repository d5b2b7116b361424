// Clock gate

module hd_clock_gate (
    input  logic i_clk,
    input  logic i_en,
    input  logic i_test_en,
    output logic o_clk
);

  logic en_latched;

  // Hold the enable while the clock is high
  always_latch begin
    if (!i_clk) begin
      en_latched = i_en | i_test_en;
    end
  end

  assign o_clk = i_clk & en_latched;

endmodule
