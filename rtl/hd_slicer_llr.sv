// Slicer LLR lanes

module hd_slicer_llr
  import hd_pkg::*;
#(
    parameter int AXIS_BITS = NLLR / 2
) (
    input  logic   [          4:1]       i_clk_stage,
    input  order_t [          4:3]       i_order,
    input  logic   [         15:0]       i_scale,
    input  logic   [AXIS_BITS-1:0]       i_index,
    input  logic   [AXIS_BITS-1:0][10:0] i_adelta,
    input  logic   [AXIS_BITS-1:0][15:0] i_weight,
    output llr_t   [AXIS_BITS-1:0]       o_llr,
    output logic   [AXIS_BITS-1:0]       o_sat
);

  localparam int INDEX_W = AXIS_BITS;
  localparam int ADELTA_W = 11;
  localparam int WEIGHT_W = 16;
  localparam int METRIC_W = ADELTA_W + WEIGHT_W;
  localparam int SCALE_W = 16;
  localparam int SCALE_LO_W = 8;
  localparam int PART_W = METRIC_W + SCALE_LO_W;
  localparam int SUM_W = METRIC_W + SCALE_W + 1;
  localparam int MAG_W = 5;

  // Shift after the scale multiply, S - 2 = 30 - 2o
  function automatic logic [5:0] scale_shift(input order_t order);
    return 6'd30 - {2'b00, order, 1'b0};
  endfunction

  // Stages 1 and 2: metric
  logic [AXIS_BITS-1:0][METRIC_W-1:0] metric_s2;

  for (genvar j = 0; j < AXIS_BITS; j++) begin : g_metric
    hd_slicer_mul #(
        .A_W (ADELTA_W),
        .B_W (WEIGHT_W),
        .LO_W(8)
    ) u_mul (
        .i_clk_first (i_clk_stage[1]),
        .i_clk_second(i_clk_stage[2]),
        .i_a         (i_adelta[j]),
        .i_b         (i_weight[j]),
        .o_p         (metric_s2[j])
    );
  end

  // Stage 3: scale partial products
  logic [AXIS_BITS-1:0][PART_W-1:0] scale_low_s3_r;
  logic [AXIS_BITS-1:0][PART_W-1:0] scale_high_s3_r;

  always_ff @(posedge i_clk_stage[3]) begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      scale_low_s3_r[j]  <= PART_W'(metric_s2[j]) * PART_W'(i_scale[SCALE_LO_W-1:0]);
      scale_high_s3_r[j] <= PART_W'(metric_s2[j]) * PART_W'(i_scale[SCALE_W-1:SCALE_LO_W]);
    end
  end

  // Stage 4: sum and rounding constant
  logic [SUM_W-1:0] round_3;
  logic [AXIS_BITS-1:0][SUM_W-1:0] sum_s4_r;

  assign round_3 = SUM_W'(1) << (scale_shift(i_order[3]) - 6'd1);

  always_ff @(posedge i_clk_stage[4]) begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      sum_s4_r[j] <= SUM_W'(scale_low_s3_r[j]) + (SUM_W'(scale_high_s3_r[j]) << SCALE_LO_W) + round_3;
    end
  end

  // Shift, saturate, zero rule and sign
  logic [5:0] shift_4;

  assign shift_4 = scale_shift(i_order[4]);

  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      logic [SUM_W-1:0] rounded;
      logic [MAG_W-1:0] mag;
      logic bit_one;
      rounded = sum_s4_r[j] >> shift_4;
      o_sat[j] = (rounded >> MAG_W) != '0;
      mag = o_sat[j] ? MAG_W'(LLR_MAX) : rounded[MAG_W-1:0];
      if (mag == '0) begin
        mag = MAG_W'(1);
      end
      bit_one  = i_index[j] ^ ((j + 1 < INDEX_W) ? i_index[(j+1)%INDEX_W] : 1'b0);
      o_llr[j] = bit_one ? -llr_t'({1'b0, mag}) : llr_t'({1'b0, mag});
    end
  end

endmodule
