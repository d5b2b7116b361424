// Slicer and soft demapper

module hd_slicer
  import hd_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_test_en,
    input  logic                             i_en,
    input  cfg_slicer_t                      i_cfg,
    input  logic                             i_valid,
    input  cplx_t       [NPOL-1:0]           i_z,
    input  meta_t                            i_meta,
    output logic                             o_dec_valid,
    output cplx_t       [NPOL-1:0]           o_dec,
    output cplx_t       [NPOL-1:0]           o_dec_err,
    output meta_t                            o_dec_meta,
    output logic                             o_valid,
    output llr_t        [NPOL-1:0][NLLR-1:0] o_llr,
    output order_t                           o_order,
    output meta_t                            o_meta,
    output logic        [NPOL-1:0]           o_sat,
    output logic        [NPOL-1:0]           o_sat_err
);

  localparam int SLOT_CYCLES = 4;
  localparam int NAXES = 2 * NPOL;
  localparam int AXIS_W = $clog2(NAXES);
  localparam int DEC_STAGE = 5;
  localparam int LANE_STAGES = 4;
  localparam int STAGES = DEC_STAGE + NAXES + LANE_STAGES;
  localparam int AXIS_BITS = NLLR / 2;
  localparam int ADELTA_W = 11;
  localparam int WEIGHT_W = 16;
  localparam int SCALE_W = 16;

  function automatic order_t limit_order(input order_t order);
    return (order > order_t'(MAX_ORDER_CODE)) ? order_t'(MAX_ORDER_CODE) : order;
  endfunction

  // Active configuration
  logic load_cfg;
  order_t order_cfg;
  order_t order_act_r;
  logic [5:0][SCALE_W-1:0] scale_act_r;
  order_t order_sel;
  logic [SCALE_W-1:0] scale_sel;
  logic clk_cfg;

  assign load_cfg  = i_valid & i_meta.tag;
  assign order_cfg = limit_order(i_cfg.order);
  assign order_sel = load_cfg ? order_cfg : order_act_r;
  assign scale_sel = load_cfg ? i_cfg.llr_scale[order_cfg] : scale_act_r[order_act_r];

  hd_clock_gate u_gate_cfg (
      .i_clk    (i_clk),
      .i_en     ((i_en & load_cfg) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cfg)
  );

  always_ff @(posedge clk_cfg) begin
    if (!i_rst_n || load_cfg) begin
      order_act_r <= order_cfg;
      scale_act_r <= i_cfg.llr_scale;
    end
  end

  // Stage valids, clocks and the values that travel with the symbol
  typedef struct packed {
    order_t order;
    meta_t meta;
    logic [SCALE_W-1:0] scale;
  } carry_t;

  carry_t carry_in;
  logic [STAGES:1] valid_r;
  logic [STAGES:1][$bits(carry_t)-1:0] carry_r;
  logic [STAGES:1] clk_stage;
  order_t [STAGES:0] order_all;
  meta_t [STAGES:1] meta_all;
  logic [STAGES:1][SCALE_W-1:0] scale_all;

  assign carry_in = '{order: order_sel, meta: i_meta, scale: scale_sel};

  hd_pipe #(
      .WIDTH ($bits(carry_t)),
      .STAGES(STAGES)
  ) u_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_valid),
      .i_data   (carry_in),
      .o_valid  (valid_r),
      .o_data   (carry_r),
      .o_clk    (clk_stage)
  );

  assign order_all[0] = order_sel;

  for (genvar s = 1; s <= STAGES; s++) begin : g_carry
    carry_t carry;
    assign carry        = carry_t'(carry_r[s]);
    assign order_all[s] = carry.order;
    assign meta_all[s]  = carry.meta;
    assign scale_all[s] = carry.scale;
  end

  // Axis datapaths up to the decision
  logic [NAXES-1:0][AXIS_BITS-1:0] index_5;
  logic [NAXES-1:0][AXIS_BITS-1:0][ADELTA_W-1:0] adelta_5;
  logic [NAXES-1:0][AXIS_BITS-1:0][WEIGHT_W-1:0] weight_5;
  logic [NAXES-1:0][AXIS_BITS-1:0] weight_neg_5;
  logic [NAXES-1:0] sat_err_5;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    hd_slicer_axis #(
        .AXIS_BITS(AXIS_BITS)
    ) u_axis_re (
        .i_clk_stage (clk_stage[DEC_STAGE:1]),
        .i_order     (order_all[3:0]),
        .i_y         (i_z[p].re),
        .o_dec       (o_dec[p].re),
        .o_err       (o_dec_err[p].re),
        .o_sat_err   (sat_err_5[2*p]),
        .o_index     (index_5[2*p]),
        .o_adelta    (adelta_5[2*p]),
        .o_weight    (weight_5[2*p]),
        .o_weight_neg(weight_neg_5[2*p])
    );

    hd_slicer_axis #(
        .AXIS_BITS(AXIS_BITS)
    ) u_axis_im (
        .i_clk_stage (clk_stage[DEC_STAGE:1]),
        .i_order     (order_all[3:0]),
        .i_y         (i_z[p].im),
        .o_dec       (o_dec[p].im),
        .o_err       (o_dec_err[p].im),
        .o_sat_err   (sat_err_5[2*p+1]),
        .o_index     (index_5[2*p+1]),
        .o_adelta    (adelta_5[2*p+1]),
        .o_weight    (weight_5[2*p+1]),
        .o_weight_neg(weight_neg_5[2*p+1])
    );
  end

  // Feed one axis per cycle to the shared LLR lanes
  typedef struct packed {
    logic [AXIS_W-1:0] axis;
    order_t order;
    logic [SCALE_W-1:0] scale;
    logic [AXIS_BITS-1:0] index;
  } lane_t;

  logic [NAXES-1:0] lane_pick;
  lane_t lane_in;
  logic [AXIS_BITS-1:0][ADELTA_W-1:0] adelta_pick;
  logic [AXIS_BITS-1:0][WEIGHT_W-1:0] weight_pick;

  // The stage 5 registers of an axis hold until the next symbol, which is at least a slot later
  assign lane_pick = valid_r[DEC_STAGE+NAXES-1:DEC_STAGE];

  always_comb begin
    lane_in = '0;
    adelta_pick = '0;
    weight_pick = '0;
    for (int a = 0; a < NAXES; a++) begin
      lane_in.axis |= AXIS_W'(a) & {AXIS_W{lane_pick[a]}};
      lane_in.order |= order_all[DEC_STAGE+a] & {ORDER_W{lane_pick[a]}};
      lane_in.scale |= scale_all[DEC_STAGE+a] & {SCALE_W{lane_pick[a]}};
      lane_in.index |= index_5[a] & {AXIS_BITS{lane_pick[a]}};
      adelta_pick |= adelta_5[a] & {(AXIS_BITS * ADELTA_W) {lane_pick[a]}};
      weight_pick |= weight_5[a] & {(AXIS_BITS * WEIGHT_W) {lane_pick[a]}};
    end
  end

  // Lane stage valids and clocks
  logic [LANE_STAGES:1] lane_valid_r;
  logic [LANE_STAGES:1][$bits(lane_t)-1:0] lane_r;
  logic [LANE_STAGES:1] clk_lane;
  lane_t [LANE_STAGES:1] lane_all;

  hd_pipe #(
      .WIDTH ($bits(lane_t)),
      .STAGES(LANE_STAGES)
  ) u_lane_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (|lane_pick),
      .i_data   (lane_in),
      .o_valid  (lane_valid_r),
      .o_data   (lane_r),
      .o_clk    (clk_lane)
  );

  for (genvar s = 1; s <= LANE_STAGES; s++) begin : g_lane
    assign lane_all[s] = lane_t'(lane_r[s]);
  end

  // Shared LLR lanes
  llr_t [AXIS_BITS-1:0] llr_lane;
  logic [AXIS_BITS-1:0] sat_lane;

  hd_slicer_llr #(
      .AXIS_BITS(AXIS_BITS)
  ) u_llr (
      .i_clk_stage(clk_lane),
      .i_order    ({lane_all[4].order, lane_all[3].order}),
      .i_scale    (lane_all[2].scale),
      .i_index    (lane_all[4].index),
      .i_adelta   (adelta_pick),
      .i_weight   (weight_pick),
      .o_llr      (llr_lane),
      .o_sat      (sat_lane)
  );

  // Hold the earlier axes until the last one leaves the lanes
  logic clk_hold;
  llr_t [NAXES-2:0][AXIS_BITS-1:0] llr_hold_r;
  logic [NAXES-2:0][AXIS_BITS-1:0] sat_hold_r;
  logic [NAXES-2:0][AXIS_BITS-1:0] index_hold_r;

  hd_clock_gate u_gate_hold (
      .i_clk    (i_clk),
      .i_en     ((i_en & lane_valid_r[LANE_STAGES]) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_hold)
  );

  always_ff @(posedge clk_hold) begin
    for (int a = 0; a < NAXES - 2; a++) begin
      llr_hold_r[a]   <= llr_hold_r[a+1];
      sat_hold_r[a]   <= sat_hold_r[a+1];
      index_hold_r[a] <= index_hold_r[a+1];
    end
    llr_hold_r[NAXES-2]   <= llr_lane;
    sat_hold_r[NAXES-2]   <= sat_lane;
    index_hold_r[NAXES-2] <= lane_all[LANE_STAGES].index;
  end

  // Map label bits to LLR positions, MSB first, I before Q
  llr_t [NAXES-1:0][AXIS_BITS-1:0] llr_axis;
  logic [NAXES-1:0][AXIS_BITS-1:0] sat_axis;
  logic [NPOL-1:0][1:0][AXIS_BITS-1:0] index_axis;
  llr_t [NPOL-1:0][NLLR-1:0] llr_map;
  logic [NPOL-1:0] sat_map;

  assign llr_axis   = {llr_lane, llr_hold_r};
  assign sat_axis   = {sat_lane, sat_hold_r};
  assign index_axis = {lane_all[LANE_STAGES].index, index_hold_r};

  always_comb begin
    int bits;
    bits = int'(order_all[STAGES-1]) + 1;
    llr_map = '0;
    sat_map = '0;
    for (int p = 0; p < NPOL; p++) begin
      for (int k = 0; k < NLLR; k++) begin
        if (k < bits) begin
          llr_map[p][k] = llr_axis[2*p][bits-1-k];
          sat_map[p] = sat_map[p] | sat_axis[2*p][bits-1-k];
        end else if (k < 2 * bits) begin
          llr_map[p][k] = llr_axis[2*p+1][2*bits-1-k];
          sat_map[p] = sat_map[p] | sat_axis[2*p+1][2*bits-1-k];
        end
      end
    end
  end

  // Output stage
  llr_t [NPOL-1:0][NLLR-1:0] llr_r;
  logic [NPOL-1:0] sat_r;
  logic [NPOL-1:0][1:0][AXIS_BITS-1:0] index_r;

  always_ff @(posedge clk_stage[STAGES]) begin
    llr_r   <= llr_map;
    sat_r   <= sat_map;
    index_r <= index_axis;
  end

  assign o_llr = llr_r;
  assign o_dec_valid = valid_r[DEC_STAGE];
  assign o_dec_meta = meta_all[DEC_STAGE];
  assign o_valid = valid_r[STAGES];
  assign o_order = order_all[STAGES];
  assign o_meta = meta_all[STAGES];
  assign o_sat = sat_r & {NPOL{valid_r[STAGES]}};

  // Flag error clamps with the decision
  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      o_sat_err[p] = (sat_err_5[2*p] | sat_err_5[2*p+1]) & valid_r[DEC_STAGE];
    end
  end

`ifndef SYNTHESIS
  // Assertion helpers
  logic [CNT_W-1:0] dec_count_r;
  logic [CNT_W-1:0] out_count_r;
  logic dec_seen_r;
  logic out_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_seen_r <= 1'b0;
      out_seen_r <= 1'b0;
    end else begin
      if (o_dec_valid) begin
        dec_seen_r  <= 1'b1;
        dec_count_r <= o_dec_meta.count;
      end
      if (o_valid) begin
        out_seen_r  <= 1'b1;
        out_count_r <= o_meta.count;
      end
    end
  end

  function automatic logic llr_ok(input llr_t llr, input logic bit_one);
    return bit_one ? (llr < 0 && llr >= -llr_t'(LLR_MAX)) : (llr > 0 && llr <= llr_t'(LLR_MAX));
  endfunction

  // Take the LLRs flattened because the simulator mis-reads a whole packed array of llr_t
  function automatic logic symbol_ok(input logic [NLLR*LLR_W-1:0] llr_bits, input order_t order,
                                     input logic [2*AXIS_BITS-1:0] index);
    int bits;
    logic ok;
    logic [AXIS_BITS:0] label_re;
    logic [AXIS_BITS:0] label_im;
    bits = int'(order) + 1;
    label_re = {1'b0, index[AXIS_BITS-1:0]} ^ ({1'b0, index[AXIS_BITS-1:0]} >> 1);
    label_im = {1'b0, index[2*AXIS_BITS-1:AXIS_BITS]} ^ ({1'b0, index[2*AXIS_BITS-1:AXIS_BITS]} >> 1);
    ok = 1'b1;
    for (int k = 0; k < NLLR; k++) begin
      llr_t llr;
      llr = llr_t'(llr_bits[k*LLR_W+:LLR_W]);
      if (k < bits) begin
        ok &= llr_ok(llr, label_re[bits-1-k]);
      end else if (k < 2 * bits) begin
        ok &= llr_ok(llr, label_im[2*bits-1-k]);
      end else begin
        ok &= (llr == '0);
      end
    end
    return ok;
  endfunction

  logic [AXIS_BITS-1:0] used_5;

  always_comb begin
    for (int j = 0; j < AXIS_BITS; j++) begin
      used_5[j] = j <= int'(order_all[DEC_STAGE]);
    end
  end

  // LLR signs follow the decisions, magnitudes stay within range
  for (genvar p = 0; p < NPOL; p++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> symbol_ok(
        unsigned'(o_llr[p]), o_order, index_r[p]
    ))
    else $error("hd_slicer: LLR sign or range wrong, pol %0d", p);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[DEC_STAGE] |-> (weight_neg_5[2*p] & used_5) == '0 && (weight_neg_5[2*p+1] & used_5) == '0)
    else $error("hd_slicer: negative metric weight, pol %0d", p);
  end

  // Symbols keep a slot apart, so the lanes serve one symbol at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> valid_r[SLOT_CYCLES-1:1] == '0)
  else $error("hd_slicer: symbols closer than %0d cycles", SLOT_CYCLES);

  // The last axis leaves the lanes as its symbol reaches the output stage
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lane_valid_r[LANE_STAGES] && lane_all[LANE_STAGES].axis == AXIS_W'(NAXES - 1)) == valid_r[STAGES-1])
  else $error("hd_slicer: LLR lanes out of step with the symbol");

  // Symbols leave in arrival order
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_dec_valid && dec_seen_r) |-> o_dec_meta.count == dec_count_r + 1'b1)
  else $error("hd_slicer: decision order broken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_valid && out_seen_r) |-> o_meta.count == out_count_r + 1'b1)
  else $error("hd_slicer: output order broken");
`endif

endmodule
