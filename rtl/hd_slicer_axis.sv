// Slicer axis datapath

module hd_slicer_axis
  import hd_pkg::*;
#(
    parameter int STAGES    = 9,
    parameter int AXIS_BITS = NLLR / 2
) (
    input  logic   [     STAGES:1] i_clk_stage,
    input  order_t [     STAGES:0] i_order,
    input  smp_t                   i_y,
    input  logic   [         15:0] i_scale,
    output smp_t                   o_dec,
    output smp_t                   o_err,
    output logic                   o_sat_err,
    output logic   [AXIS_BITS-1:0] o_index,
    output logic   [AXIS_BITS-1:0] o_weight_neg,
    output llr_t   [AXIS_BITS-1:0] o_llr,
    output logic   [AXIS_BITS-1:0] o_sat
);

  localparam int INDEX_W = AXIS_BITS;
  localparam int SPAN_W = 18;
  localparam int UC_W = 13;
  localparam int RECIP_W = 10;
  localparam int RECIP_SHIFT = 16;
  localparam int PROD_W = UC_W + RECIP_W;
  localparam int QUOT_W = PROD_W - RECIP_SHIFT;
  localparam int A_W = 12;
  localparam int LEVEL_W = 8;
  localparam int DELTA_W = 7;
  localparam int ADELTA_W = 11;
  localparam int ERROR_W = SMP_W + 1;
  localparam int WEIGHT_W = 18;
  localparam int WEIGHT_USED_W = 16;
  localparam int METRIC_W = ADELTA_W + WEIGHT_USED_W;
  localparam int SCALE_W = 16;
  localparam int SCALE_LO_W = 8;
  localparam int PART_W = METRIC_W + SCALE_LO_W;
  localparam int SUM_W = METRIC_W + SCALE_W + 1;
  localparam int MAG_W = 5;

  // Per-order constants
  function automatic int reciprocal(input int a);
    return ((1 << RECIP_SHIFT) + 2 * a - 1) / (2 * a);
  endfunction

  localparam int RECIP[6] = '{
      reciprocal(LEVEL_A[0]),
      reciprocal(LEVEL_A[1]),
      reciprocal(LEVEL_A[2]),
      reciprocal(LEVEL_A[3]),
      reciprocal(LEVEL_A[4]),
      reciprocal(LEVEL_A[5])
  };

  function automatic logic [A_W-1:0] level_a(input order_t order);
    return (order > ORDER_4096) ? A_W'(LEVEL_A[5]) : A_W'(LEVEL_A[order]);
  endfunction

  function automatic logic [RECIP_W-1:0] recip(input order_t order);
    return (order > ORDER_4096) ? RECIP_W'(RECIP[5]) : RECIP_W'(RECIP[order]);
  endfunction

  function automatic logic [INDEX_W:0] level_count(input order_t order);
    return (INDEX_W + 1)'(2) << order;
  endfunction

  // Shift after the scale multiply, S - 2 = 30 - 2o
  function automatic logic [5:0] scale_shift(input order_t order);
    return 6'd30 - {2'b00, order, 1'b0};
  endfunction

  // Stage 0: offset and clamp
  logic signed [SPAN_W-1:0] half_span_0;
  logic signed [SPAN_W-1:0] shifted_0;
  logic signed [SPAN_W-1:0] top_0;
  logic [UC_W-1:0] offset_0;
  smp_t y_r1;
  logic [UC_W-1:0] offset_r1;

  assign half_span_0 = SPAN_W'(level_count(i_order[0])) * SPAN_W'(level_a(i_order[0]));
  assign shifted_0 = SPAN_W'(i_y) + half_span_0;
  assign top_0 = (half_span_0 <<< 1) - SPAN_W'(1);

  always_comb begin
    if (shifted_0 < 0) begin
      offset_0 = '0;
    end else if (shifted_0 > top_0) begin
      offset_0 = top_0[UC_W-1:0];
    end else begin
      offset_0 = shifted_0[UC_W-1:0];
    end
  end

  always_ff @(posedge i_clk_stage[1]) begin
    y_r1 <= i_y;
    offset_r1 <= offset_0;
  end

  // Stage 1: reciprocal multiply
  smp_t y_r2;
  logic [UC_W-1:0] offset_r2;
  logic [QUOT_W-1:0] quot_r2;

  always_ff @(posedge i_clk_stage[2]) begin
    y_r2 <= y_r1;
    offset_r2 <= offset_r1;
    quot_r2 <= QUOT_W'((PROD_W'(offset_r1) * PROD_W'(recip(i_order[1]))) >> RECIP_SHIFT);
  end

  // Stage 2: correction against the exact threshold
  logic [QUOT_W-1:0] quot_2;
  logic [UC_W+QUOT_W-1:0] thresh_2;
  logic [QUOT_W-1:0] index_2;
  smp_t y_r3;
  logic [INDEX_W-1:0] index_r3;

  assign quot_2   = quot_r2;
  assign thresh_2 = (UC_W + QUOT_W)'(quot_2) * (UC_W + QUOT_W)'({level_a(i_order[2]), 1'b0});
  assign index_2  = ((UC_W + QUOT_W)'(offset_r2) < thresh_2) ? quot_2 - QUOT_W'(1) : quot_2;

  always_ff @(posedge i_clk_stage[3]) begin
    y_r3 <= y_r2;
    index_r3 <= index_2[INDEX_W-1:0];
  end

  // Stage 3: level value and distance to every competing level
  logic signed [LEVEL_W-1:0] level_3;
  logic signed [LEVEL_W+A_W:0] dec_3;
  logic [AXIS_BITS-1:0][ADELTA_W-1:0] adelta_3;
  smp_t y_r4;
  smp_t dec_r4;
  logic [INDEX_W-1:0] index_r4;
  logic [AXIS_BITS-1:0][ADELTA_W-1:0] adelta_r4;

  assign level_3 = $signed({1'b0, index_r3, 1'b1}) - $signed({1'b0, level_count(i_order[3])});
  assign dec_3   = (LEVEL_W + A_W + 1)'(level_3) * $signed({1'b0, level_a(i_order[3])});

  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      logic [DELTA_W-1:0] low;
      logic [DELTA_W-1:0] delta;
      low = DELTA_W'(index_r3) & ((DELTA_W'(1) << j) - DELTA_W'(1));
      delta = index_r3[j] ? low + DELTA_W'(1) : (DELTA_W'(1) << j) - low;
      adelta_3[j] = ADELTA_W'(delta * level_a(i_order[3]));
    end
  end

  always_ff @(posedge i_clk_stage[4]) begin
    y_r4 <= y_r3;
    dec_r4 <= smp_t'(dec_3);
    index_r4 <= index_r3;
    adelta_r4 <= adelta_3;
  end

  // Stage 4: slicer error and metric weight
  logic signed [ERROR_W-1:0] error_4;
  smp_t error_sat_4;
  logic error_clamp_4;
  logic [AXIS_BITS-1:0][WEIGHT_W-1:0] weight_4;
  logic [INDEX_W-1:0] index_r5;
  logic [AXIS_BITS-1:0][ADELTA_W-1:0] adelta_r5;
  logic [AXIS_BITS-1:0][WEIGHT_W-1:0] weight_r5;

  assign error_4 = ERROR_W'(y_r4) - ERROR_W'(dec_r4);

  // The clamp cannot act while d is the nearest level, but it stays counted like every other clamp
  always_comb begin
    error_clamp_4 = 1'b1;
    if (error_4 > ERROR_W'(32767)) begin
      error_sat_4 = smp_t'(32767);
    end else if (error_4 < -ERROR_W'(32768)) begin
      error_sat_4 = smp_t'(-32768);
    end else begin
      error_sat_4   = smp_t'(error_4);
      error_clamp_4 = 1'b0;
    end
  end

  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      logic signed [WEIGHT_W-1:0] term;
      term = index_r4[j] ? WEIGHT_W'(error_4) : -WEIGHT_W'(error_4);
      weight_4[j] = WEIGHT_W'($signed({1'b0, adelta_r4[j]})) + term;
    end
  end

  always_ff @(posedge i_clk_stage[5]) begin
    o_dec <= dec_r4;
    o_err <= error_sat_4;
    o_sat_err <= error_clamp_4;
    index_r5 <= index_r4;
    adelta_r5 <= adelta_r4;
    weight_r5 <= weight_4;
  end

  // Stages 5 and 6: metric
  logic [AXIS_BITS-1:0][METRIC_W-1:0] metric_r7;
  logic [INDEX_W-1:0] index_r6;
  logic [INDEX_W-1:0] index_r7;

  for (genvar j = 0; j < AXIS_BITS; j++) begin : g_metric
    hd_slicer_mul #(
        .A_W (ADELTA_W),
        .B_W (WEIGHT_USED_W),
        .LO_W(8)
    ) u_mul (
        .i_clk_first (i_clk_stage[6]),
        .i_clk_second(i_clk_stage[7]),
        .i_a         (adelta_r5[j]),
        .i_b         (weight_r5[j][WEIGHT_USED_W-1:0]),
        .o_p         (metric_r7[j])
    );
  end

  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      o_weight_neg[j] = weight_r5[j][WEIGHT_W-1] || (weight_r5[j][WEIGHT_W-2:WEIGHT_USED_W] != '0);
    end
  end

  always_ff @(posedge i_clk_stage[6]) begin
    index_r6 <= index_r5;
  end

  always_ff @(posedge i_clk_stage[7]) begin
    index_r7 <= index_r6;
  end

  // Stage 7: scale partial products
  logic [AXIS_BITS-1:0][PART_W-1:0] scale_low_r8;
  logic [AXIS_BITS-1:0][PART_W-1:0] scale_high_r8;
  logic [INDEX_W-1:0] index_r8;

  always_ff @(posedge i_clk_stage[8]) begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      scale_low_r8[j]  <= PART_W'(metric_r7[j]) * PART_W'(i_scale[SCALE_LO_W-1:0]);
      scale_high_r8[j] <= PART_W'(metric_r7[j]) * PART_W'(i_scale[SCALE_W-1:SCALE_LO_W]);
    end
    index_r8 <= index_r7;
  end

  // Stage 8: sum and rounding constant
  logic [SUM_W-1:0] round_8;
  logic [AXIS_BITS-1:0][SUM_W-1:0] sum_r9;
  logic [INDEX_W-1:0] index_r9;

  assign round_8 = SUM_W'(1) << (scale_shift(i_order[8]) - 6'd1);

  always_ff @(posedge i_clk_stage[9]) begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      sum_r9[j] <= SUM_W'(scale_low_r8[j]) + (SUM_W'(scale_high_r8[j]) << SCALE_LO_W) + round_8;
    end
    index_r9 <= index_r8;
  end

  // Collect unused bits
  logic unused_bits;

  assign unused_bits = ^{i_order[STAGES-2:4], index_2[QUOT_W-1], dec_3[LEVEL_W+A_W:SMP_W]};

  // Output stage: shift, saturate, zero rule and sign
  logic [5:0] shift_9;

  assign shift_9 = scale_shift(i_order[9]);
  assign o_index = index_r9;

  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      logic [SUM_W-1:0] rounded;
      logic [MAG_W-1:0] mag;
      logic bit_one;
      rounded = sum_r9[j] >> shift_9;
      o_sat[j] = (rounded >> MAG_W) != '0;
      mag = o_sat[j] ? MAG_W'(LLR_MAX) : rounded[MAG_W-1:0];
      if (mag == '0) begin
        mag = MAG_W'(1);
      end
      bit_one  = index_r9[j] ^ ((j + 1 < INDEX_W) ? index_r9[(j+1)%INDEX_W] : 1'b0);
      o_llr[j] = bit_one ? -llr_t'({1'b0, mag}) : llr_t'({1'b0, mag});
    end
  end

endmodule
