// Slicer axis datapath

module hd_slicer_axis
  import hd_pkg::*;
#(
    parameter int AXIS_BITS = NLLR / 2
) (
    input  logic   [          5:1]       i_clk_stage,
    input  order_t [          3:0]       i_order,
    input  smp_t                         i_y,
    output smp_t                         o_dec,
    output smp_t                         o_err,
    output logic                         o_sat_err,
    output logic   [AXIS_BITS-1:0]       o_index,
    output logic   [AXIS_BITS-1:0][10:0] o_adelta,
    output logic   [AXIS_BITS-1:0][15:0] o_weight,
    output logic   [AXIS_BITS-1:0]       o_weight_neg
);

  localparam int INDEX_W = AXIS_BITS;
  localparam int DELTA_W = 7;
  localparam int ADELTA_W = 11;
  localparam int ERROR_W = SMP_W + 1;
  localparam int WEIGHT_W = 18;
  localparam int WEIGHT_USED_W = 16;

  // Stage 0: offset and clamp
  dec_offset_t offset_0;
  smp_t y_s1_r;
  dec_offset_t offset_s1_r;

  assign offset_0 = dec_offset(i_y, i_order[0]);

  always_ff @(posedge i_clk_stage[1]) begin
    y_s1_r <= i_y;
    offset_s1_r <= offset_0;
  end

  // Stage 1: reciprocal multiply
  smp_t y_s2_r;
  dec_offset_t offset_s2_r;
  dec_quot_t quot_s2_r;

  always_ff @(posedge i_clk_stage[2]) begin
    y_s2_r <= y_s1_r;
    offset_s2_r <= offset_s1_r;
    quot_s2_r <= dec_quotient(offset_s1_r, i_order[1]);
  end

  // Stage 2: correction against the exact threshold
  dec_t pick_2;
  smp_t y_s3_r;
  logic [INDEX_W-1:0] index_s3_r;
  smp_t dec_s3_r;

  assign pick_2 = dec_pick(offset_s2_r, quot_s2_r, i_order[2]);

  always_ff @(posedge i_clk_stage[3]) begin
    y_s3_r <= y_s2_r;
    index_s3_r <= pick_2.index[INDEX_W-1:0];
    dec_s3_r <= pick_2.value;
  end

  // Stage 3: level value and distance to every competing level
  logic [AXIS_BITS-1:0][ADELTA_W-1:0] adelta_3;
  smp_t y_s4_r;
  smp_t dec_s4_r;
  logic [INDEX_W-1:0] index_s4_r;
  logic [AXIS_BITS-1:0][ADELTA_W-1:0] adelta_s4_r;

  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      logic [DELTA_W-1:0] low;
      logic [DELTA_W-1:0] delta;
      low = DELTA_W'(index_s3_r) & ((DELTA_W'(1) << j) - DELTA_W'(1));
      delta = index_s3_r[j] ? low + DELTA_W'(1) : (DELTA_W'(1) << j) - low;
      adelta_3[j] = ADELTA_W'(delta * dec_level_a(i_order[3]));
    end
  end

  always_ff @(posedge i_clk_stage[4]) begin
    y_s4_r <= y_s3_r;
    dec_s4_r <= dec_s3_r;
    index_s4_r <= index_s3_r;
    adelta_s4_r <= adelta_3;
  end

  // Stage 4: slicer error and metric weight
  logic signed [ERROR_W-1:0] error_4;
  smp_t error_sat_4;
  logic error_clamp_4;
  logic [AXIS_BITS-1:0][WEIGHT_W-1:0] weight_4;
  logic [INDEX_W-1:0] index_s5_r;
  logic [AXIS_BITS-1:0][ADELTA_W-1:0] adelta_s5_r;
  logic [AXIS_BITS-1:0][WEIGHT_W-1:0] weight_s5_r;

  assign error_4 = ERROR_W'(y_s4_r) - ERROR_W'(dec_s4_r);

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
      term = index_s4_r[j] ? WEIGHT_W'(error_4) : -WEIGHT_W'(error_4);
      weight_4[j] = WEIGHT_W'($signed({1'b0, adelta_s4_r[j]})) + term;
    end
  end

  smp_t dec_s5_r;
  smp_t error_s5_r;
  logic error_clamp_s5_r;

  always_ff @(posedge i_clk_stage[5]) begin
    dec_s5_r <= dec_s4_r;
    error_s5_r <= error_sat_4;
    error_clamp_s5_r <= error_clamp_4;
    index_s5_r <= index_s4_r;
    adelta_s5_r <= adelta_s4_r;
    weight_s5_r <= weight_4;
  end

  // Split the weight into used bits and overflow flag
  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      o_weight[j] = weight_s5_r[j][WEIGHT_USED_W-1:0];
      o_weight_neg[j] = weight_s5_r[j][WEIGHT_W-1] || (weight_s5_r[j][WEIGHT_W-2:WEIGHT_USED_W] != '0);
    end
  end

  assign o_dec = dec_s5_r;
  assign o_err = error_s5_r;
  assign o_sat_err = error_clamp_s5_r;
  assign o_index = index_s5_r;
  assign o_adelta = adelta_s5_r;

  // Collect unused bits
  logic unused_bits;

  assign unused_bits = ^pick_2.level;

endmodule
