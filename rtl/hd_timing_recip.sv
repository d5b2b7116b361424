// Timing NCO reciprocal

module hd_timing_recip #(
    parameter int RECIP_W = 23
) (
    input  logic               i_clk,
    input  logic [       31:0] i_inc,
    output logic [RECIP_W-1:0] o_recip
);

  localparam int STAGES = RECIP_W;
  localparam logic [31:0] DIV_MIN = 32'h0400_0000;
  localparam logic [31:0] DIV_MAX = 32'h8000_0000;
  localparam logic [31:0] REM_INIT = 32'h0200_0000;

  logic [31:0] divisor_r[STAGES+1];
  logic [31:0] remainder_r[STAGES+1];
  logic [RECIP_W-1:0] quotient_r[STAGES+1];

  // Clamp the divisor so the quotient fits
  always_ff @(posedge i_clk) begin
    if (i_inc < DIV_MIN) begin
      divisor_r[0] <= DIV_MIN;
    end else if (i_inc > DIV_MAX) begin
      divisor_r[0] <= DIV_MAX;
    end else begin
      divisor_r[0] <= i_inc;
    end
    remainder_r[0] <= REM_INIT;
    quotient_r[0]  <= '0;
  end

  // One restoring step per stage
  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    logic [32:0] shifted;
    logic [32:0] diff;

    assign shifted = {remainder_r[s-1], 1'b0};
    assign diff    = shifted - {1'b0, divisor_r[s-1]};

    always_ff @(posedge i_clk) begin
      divisor_r[s] <= divisor_r[s-1];
      if (!diff[32]) begin
        remainder_r[s] <= diff[31:0];
        quotient_r[s]  <= {quotient_r[s-1][RECIP_W-2:0], 1'b1};
      end else begin
        remainder_r[s] <= shifted[31:0];
        quotient_r[s]  <= {quotient_r[s-1][RECIP_W-2:0], 1'b0};
      end
    end
  end

  assign o_recip = quotient_r[STAGES];

endmodule
