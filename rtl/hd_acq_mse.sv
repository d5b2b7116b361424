// Acquisition MSE of the slicer error

module hd_acq_mse
  import hd_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_test_en,
    input  logic                                  i_en,
    input  cfg_acq_t                              i_cfg,
    input  order_t                                i_order,
    input  logic                                  i_valid,
    input  cplx_t    [NPOL-1:0]                   i_err,
    input  meta_t                                 i_meta,
    output logic                                  o_valid,
    output symcnt_t                               o_count,
    output logic     [NPOL-1:0][ACQ_METRIC_W-1:0] o_mse,
    output logic     [NPOL-1:0]                   o_good,
    output logic     [NPOL-1:0]                   o_bad,
    output logic     [NPOL-1:0]                   o_high,
    output logic     [NPOL-1:0]                   o_sat
);

  localparam int SUM_W = ACQ_METRIC_W + 16;
  localparam int SQ_W = 2 * SMP_W;
  localparam int WIN_W = 15;
  localparam logic [ACQ_METRIC_W-1:0] METRIC_MAX = '1;
  localparam int VALUE_W = 24;
  localparam int THR_W = VALUE_W + ACQ_MSE_SCALE_W - 16;
  localparam int PROD_W = VALUE_W + ACQ_MSE_SCALE_W + 2;

  logic clk_mse;
  logic [4:1] vld_r;
  logic valid_r;
  logic busy;
  logic load_cfg;
  logic [3:0] k_cfg;
  logic [3:0] k_sel;
  logic [3:0] k_act_r;
  logic [23:0] lock_act_r;
  logic [23:0] loss_act_r;
  logic [23:0] dd_act_r;
  order_t order_act_r;
  logic [WIN_W-1:0] win_mask;

  assign load_cfg = i_valid & i_meta.tag;
  assign k_cfg = (i_cfg.metric_win < 4'(ACQ_WIN_MIN)) ? 4'(ACQ_WIN_MIN) : i_cfg.metric_win;
  assign k_sel = (load_cfg || !i_rst_n) ? k_cfg : k_act_r;
  assign busy = i_valid | (|vld_r) | valid_r;
  assign win_mask = ~({WIN_W{1'b1}} << k_sel);

  hd_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     ((i_en & busy) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_mse)
  );

  // Take the thresholds with the tagged symbol
  always_ff @(posedge clk_mse) begin
    if (!i_rst_n || load_cfg) begin
      k_act_r    <= k_sel;
      lock_act_r <= i_cfg.mse_lock;
      loss_act_r <= i_cfg.mse_loss;
      dd_act_r   <= i_cfg.mse_dd;
      order_act_r <= (i_order > order_t'(MAX_ORDER_CODE)) ? order_t'(MAX_ORDER_CODE) : i_order;
    end
  end

  // Scale the thresholds to the order
  // The products settle two cycles after the tagged symbol, and the first comparison that needs
  // them is made four cycles after it.
  logic [ACQ_MSE_SCALE_W:0] scale;
  logic signed [2:0][PROD_W-1:0] thr_prod;
  logic [2:0][VALUE_W-1:0] thr_value;
  logic [THR_W-1:0] lock_thr;
  logic [THR_W-1:0] loss_thr;
  logic [THR_W-1:0] dd_thr;

  assign scale = (ACQ_MSE_SCALE_W + 1)'(ACQ_MSE_SCALE[order_act_r]);
  assign thr_value = {dd_act_r, loss_act_r, lock_act_r};

  for (genvar t = 0; t < 3; t++) begin : g_scale
    hd_acq_mul #(
        .A_W(VALUE_W + 1),
        .B_W(ACQ_MSE_SCALE_W + 1)
    ) u_mul (
        .i_clk(clk_mse),
        .i_a  ({1'b0, thr_value[t]}),
        .i_b  (scale),
        .o_p  (thr_prod[t])
    );
  end

  assign lock_thr = thr_prod[0][16+:THR_W];
  assign loss_thr = thr_prod[1][16+:THR_W];
  assign dd_thr   = thr_prod[2][16+:THR_W];

  // Carry the stage valids and side information
  logic [4:1][3:0] k_r;
  logic [4:1] end_r;
  symcnt_t [4:1] count_r;

  always_ff @(posedge clk_mse) begin
    if (!i_rst_n) begin
      vld_r <= '0;
    end else begin
      vld_r <= {vld_r[3:1], i_valid};
    end
    k_r     <= {k_r[3:1], k_sel};
    end_r   <= {end_r[3:1], &(i_meta.count[WIN_W-1:0] | ~win_mask)};
    count_r <= {count_r[3:1], i_meta.count};
  end

  // Square the error, stages 1 and 2
  logic signed [NPOL-1:0][SQ_W-1:0] sq_re;
  logic signed [NPOL-1:0][SQ_W-1:0] sq_im;

  for (genvar p = 0; p < NPOL; p++) begin : g_square
    hd_acq_mul #(
        .A_W(SMP_W),
        .B_W(SMP_W)
    ) u_mul_re (
        .i_clk(clk_mse),
        .i_a  (i_err[p].re),
        .i_b  (i_err[p].re),
        .o_p  (sq_re[p])
    );

    hd_acq_mul #(
        .A_W(SMP_W),
        .B_W(SMP_W)
    ) u_mul_im (
        .i_clk(clk_mse),
        .i_a  (i_err[p].im),
        .i_b  (i_err[p].im),
        .o_p  (sq_im[p])
    );
  end

  // Clamp the term and take the leak, stage 3
  logic [NPOL-1:0][ACQ_METRIC_W-1:0] x_r;
  logic [NPOL-1:0][SUM_W-1:0] leak_r;
  logic [NPOL-1:0][SUM_W-1:0] sum_r;
  logic [NPOL-1:0] clip_r;
  logic [NPOL-1:0][SQ_W-1:0] energy;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      energy[p] = SQ_W'(unsigned'(sq_re[p])) + SQ_W'(unsigned'(sq_im[p]));
    end
  end

  always_ff @(posedge clk_mse) begin
    for (int p = 0; p < NPOL; p++) begin
      clip_r[p] <= energy[p] > SQ_W'(METRIC_MAX);
      x_r[p]    <= (energy[p] > SQ_W'(METRIC_MAX)) ? METRIC_MAX : ACQ_METRIC_W'(energy[p]);
      leak_r[p] <= sum_r[p] >> k_r[2];
    end
  end

  // Update the sums, stage 4
  always_ff @(posedge clk_mse) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else if (vld_r[3]) begin
      for (int p = 0; p < NPOL; p++) begin
        sum_r[p] <= sum_r[p] - leak_r[p] + SUM_W'(x_r[p]);
      end
    end
  end

  // Latch and compare the window, stage 5
  logic [NPOL-1:0][ACQ_METRIC_W-1:0] mean;

  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      mean[p] = ACQ_METRIC_W'(sum_r[p] >> k_r[4]);
    end
  end

  always_ff @(posedge clk_mse) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      o_mse   <= '0;
      o_good  <= '0;
      o_bad   <= '0;
      o_high  <= '0;
      o_count <= '0;
      o_sat   <= '0;
    end else begin
      valid_r <= vld_r[4] & end_r[4];
      o_sat   <= vld_r[3] ? clip_r : '0;
      if (vld_r[4] && end_r[4]) begin
        for (int p = 0; p < NPOL; p++) begin
          o_mse[p]  <= mean[p];
          o_good[p] <= THR_W'(mean[p]) < lock_thr;
          o_bad[p]  <= THR_W'(mean[p]) > loss_thr;
          o_high[p] <= THR_W'(mean[p]) > dd_thr;
        end
        o_count <= count_r[4];
      end
    end
  end

  assign o_valid = valid_r;

`ifndef SYNTHESIS
  // Assertions
  a_symbol_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !(|vld_r[3:1]));

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_en |=> $stable({k_act_r, lock_act_r, loss_act_r, dd_act_r, order_act_r, sum_r, o_mse, o_good,
                         o_bad, o_high, o_count}))
  else $error("hd_acq_mse: state changed with the unit enable low");
`endif

endmodule
