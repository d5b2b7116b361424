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

`ifndef SYNTHESIS
  logic started_r;
  logic en_rise_r;

  // Skip a falling edge that comes before the first rising edge
  initial started_r = 1'b0;

  always @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Sample the enable as the latch closes
  always_ff @(posedge i_clk) begin
    en_rise_r <= i_en | i_test_en;
  end

  // The gated clock stays low while the clock is low
  assert property (@(posedge i_clk) !o_clk)
  else $error("hd_clock_gate: gated clock high while the clock is low");

  // A high phase passes exactly when the enable was high at its rising edge
  assert property (@(negedge i_clk) started_r |-> o_clk == en_rise_r)
  else $error("hd_clock_gate: gated clock does not follow the latched enable");
`endif

endmodule
