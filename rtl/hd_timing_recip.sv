// Timing NCO reciprocal

module hd_timing_recip #(
    parameter int RECIP_W = 23
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [       31:0] i_inc,
    output logic [RECIP_W-1:0] o_recip
);

  localparam int STEPS = RECIP_W;
  localparam int COUNT_W = $clog2(STEPS + 1);
  localparam logic [31:0] DIV_MIN = 32'h0400_0000;
  localparam logic [31:0] DIV_MAX = 32'h8000_0000;
  localparam logic [31:0] REM_INIT = 32'h0200_0000;

  // Clamp the divisor so the quotient fits
  logic [31:0] inc_clamped;

  always_comb begin
    if (i_inc < DIV_MIN) begin
      inc_clamped = DIV_MIN;
    end else if (i_inc > DIV_MAX) begin
      inc_clamped = DIV_MAX;
    end else begin
      inc_clamped = i_inc;
    end
  end

  // Start a division when idle and the increment has moved
  logic [COUNT_W-1:0] count_r;
  logic stale_r;
  logic busy;
  logic start;
  logic [31:0] divisor_r;

  assign busy  = count_r != '0;
  assign start = !busy && (stale_r || inc_clamped != divisor_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      stale_r <= 1'b1;
    end else if (start) begin
      count_r <= COUNT_W'(STEPS);
      stale_r <= 1'b0;
    end else if (busy) begin
      count_r <= count_r - 1'b1;
    end
  end

  // One restoring step per cycle
  logic [31:0] remainder_r;
  logic [RECIP_W-2:0] quotient_r;
  logic [32:0] shifted;
  logic [32:0] diff;

  assign shifted = {remainder_r, 1'b0};
  assign diff    = shifted - {1'b0, divisor_r};

  always_ff @(posedge i_clk) begin
    if (start) begin
      divisor_r   <= inc_clamped;
      remainder_r <= REM_INIT;
      quotient_r  <= '0;
    end else if (busy) begin
      remainder_r <= diff[32] ? shifted[31:0] : diff[31:0];
      quotient_r  <= {quotient_r[RECIP_W-3:0], ~diff[32]};
    end
  end

  // Publish the quotient after the last step
  logic [RECIP_W-1:0] recip_r;
  logic [RECIP_W-1:0] quotient_last;

  assign quotient_last = {quotient_r, ~diff[32]};

  always_ff @(posedge i_clk) begin
    if (count_r == COUNT_W'(1)) begin
      recip_r <= quotient_last;
    end
  end

  assign o_recip = recip_r;

`ifndef SYNTHESIS
  // A division runs for exactly STEPS cycles
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |=> count_r == COUNT_W'(STEPS))
  else $error("hd_timing_recip: division did not start");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(STEPS))
  else $error("hd_timing_recip: step count out of range");

  // The divisor stays in range, so the quotient fits
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !stale_r |-> divisor_r >= DIV_MIN && divisor_r <= DIV_MAX)
  else $error("hd_timing_recip: divisor out of range");

  // The published value is the quotient of the last divisor
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == COUNT_W'(1) |=> 48'(recip_r) == 48'(64'h1_0000_0000_0000 / 64'(divisor_r)))
  else $error("hd_timing_recip: quotient wrong");

  assert property (@(posedge i_clk) !i_rst_n |=> stale_r && !busy)
  else $error("hd_timing_recip: reset did not request a division");
`endif

endmodule
