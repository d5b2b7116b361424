// Acquisition leaky averages of the equalizer output

module hd_acq_avg
  import hd_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_test_en,
    input  logic                                               i_en,
    input  cfg_acq_t                                           i_cfg,
    input  logic                                               i_valid,
    input  logic        [$clog2(NPOL+1)-1:0]                   i_pol,
    input  meta_t                                              i_meta,
    input  order_t                                             i_order,
    input  logic        [    ACQ_TERM_W-1:0]                   i_pow,
    input  logic        [  ACQ_METRIC_W-1:0]                   i_kurt,
    input  logic        [  ACQ_METRIC_W-1:0]                   i_disp,
    input  logic signed [    ACQ_CORR_W-1:0]                   i_cr,
    input  logic signed [    ACQ_CORR_W-1:0]                   i_ci,
    output logic                                               o_done,
    output symcnt_t                                            o_count,
    output logic        [               3:0]                   o_k,
    output order_t                                             o_order,
    output logic        [              23:0]                   o_disp_open,
    output logic        [              15:0]                   o_kurt_frac,
    output logic        [              15:0]                   o_line_frac,
    output logic        [     ACQ_GEARS-2:0][            23:0] o_disp_gear,
    output logic        [          NPOL-1:0][  ACQ_TERM_W-1:0] o_pow,
    output logic        [          NPOL-1:0][ACQ_METRIC_W-1:0] o_kurt,
    output logic        [          NPOL-1:0][ACQ_METRIC_W-1:0] o_disp,
    output logic signed [          NPOL-1:0][  ACQ_CORR_W-1:0] o_cr,
    output logic signed [          NPOL-1:0][  ACQ_CORR_W-1:0] o_ci
);

  localparam int POL_W = $clog2(NPOL + 1);
  localparam int SUM_W = ACQ_METRIC_W + 16;
  localparam int CSUM_W = ACQ_CORR_W + 16;
  localparam int WIN_W = 15;

  typedef struct packed {
    logic [SUM_W-1:0] pow;
    logic [SUM_W-1:0] kurt;
    logic [SUM_W-1:0] disp;
    logic signed [CSUM_W-1:0] cr;
    logic signed [CSUM_W-1:0] ci;
  } sums_t;

  logic clk_avg;
  logic busy;
  logic load_cfg;
  logic [3:0] k_cfg;
  logic [3:0] k_sel;
  logic [3:0] k_act_r;
  logic [23:0] disp_open_act_r;
  logic [15:0] kurt_frac_act_r;
  logic [15:0] line_frac_act_r;
  logic [ACQ_GEARS-2:0][23:0] disp_gear_act_r;

  logic leak_vld_r;
  logic upd_vld_r;
  logic done_r;

  assign load_cfg = i_valid & i_meta.tag;
  assign k_cfg = (i_cfg.metric_win < 4'(ACQ_WIN_MIN)) ? 4'(ACQ_WIN_MIN) : i_cfg.metric_win;
  assign k_sel = (load_cfg || !i_rst_n) ? k_cfg : k_act_r;
  assign busy = i_valid | leak_vld_r | upd_vld_r | done_r;

  hd_clock_gate u_gate (
      .i_clk    (i_clk),
      .i_en     ((i_en & busy) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_avg)
  );

  // Take the comparison registers with the tagged symbol
  always_ff @(posedge clk_avg) begin
    if (!i_rst_n || load_cfg) begin
      k_act_r         <= k_sel;
      disp_open_act_r <= i_cfg.disp_open;
      kurt_frac_act_r <= i_cfg.kurt_frac;
      line_frac_act_r <= i_cfg.line_frac;
      disp_gear_act_r <= i_cfg.disp_gear;
    end
  end

  // Take the leak of the addressed polarization
  sums_t [NPOL-1:0] sum_r;
  sums_t leak_r;
  logic [POL_W-1:0] leak_pol_r;
  logic [3:0] leak_k_r;
  logic leak_end_r;
  logic leak_last_r;
  symcnt_t leak_count_r;
  order_t leak_order_r;
  logic [ACQ_TERM_W-1:0] x_pow_r;
  logic [ACQ_METRIC_W-1:0] x_kurt_r;
  logic [ACQ_METRIC_W-1:0] x_disp_r;
  logic signed [ACQ_CORR_W-1:0] x_cr_r;
  logic signed [ACQ_CORR_W-1:0] x_ci_r;

  logic [WIN_W-1:0] win_mask;
  logic window_end;
  sums_t sum_in;

  assign win_mask = ~({WIN_W{1'b1}} << k_sel);
  assign window_end = &(i_meta.count[WIN_W-1:0] | ~win_mask);
  assign sum_in = sum_r[i_pol];

  always_ff @(posedge clk_avg) begin
    if (!i_rst_n) begin
      leak_vld_r <= 1'b0;
    end else begin
      leak_vld_r <= i_valid;
    end
    leak_r.pow   <= sum_in.pow >> k_sel;
    leak_r.kurt  <= sum_in.kurt >> k_sel;
    leak_r.disp  <= sum_in.disp >> k_sel;
    leak_r.cr    <= sum_in.cr >>> k_sel;
    leak_r.ci    <= sum_in.ci >>> k_sel;
    leak_pol_r   <= i_pol;
    leak_k_r     <= k_sel;
    leak_end_r   <= window_end;
    leak_last_r  <= i_pol == POL_W'(NPOL - 1);
    leak_count_r <= i_meta.count;
    leak_order_r <= i_order;
    x_pow_r      <= i_pow;
    x_kurt_r     <= i_kurt;
    x_disp_r     <= i_disp;
    x_cr_r       <= i_cr;
    x_ci_r       <= i_ci;
  end

  // Update the sums
  logic [POL_W-1:0] upd_pol_r;
  logic [3:0] upd_k_r;
  logic upd_end_r;
  logic upd_last_r;
  symcnt_t count_upd_r;
  order_t order_upd_r;

  always_ff @(posedge clk_avg) begin
    if (!i_rst_n) begin
      sum_r     <= '0;
      upd_vld_r <= 1'b0;
    end else begin
      upd_vld_r <= leak_vld_r;
      if (leak_vld_r) begin
        sum_r[leak_pol_r].pow  <= sum_r[leak_pol_r].pow - leak_r.pow + SUM_W'(x_pow_r);
        sum_r[leak_pol_r].kurt <= sum_r[leak_pol_r].kurt - leak_r.kurt + SUM_W'(x_kurt_r);
        sum_r[leak_pol_r].disp <= sum_r[leak_pol_r].disp - leak_r.disp + SUM_W'(x_disp_r);
        sum_r[leak_pol_r].cr   <= sum_r[leak_pol_r].cr - leak_r.cr + CSUM_W'(x_cr_r);
        sum_r[leak_pol_r].ci   <= sum_r[leak_pol_r].ci - leak_r.ci + CSUM_W'(x_ci_r);
      end
    end
    upd_pol_r  <= leak_pol_r;
    upd_k_r    <= leak_k_r;
    upd_end_r  <= leak_end_r;
    upd_last_r <= leak_last_r;
    count_upd_r <= leak_count_r;
    order_upd_r <= leak_order_r;
  end

  // Latch the window result
  sums_t sum_upd;

  assign sum_upd = sum_r[upd_pol_r];

  always_ff @(posedge clk_avg) begin
    if (!i_rst_n) begin
      done_r  <= 1'b0;
      o_pow   <= '0;
      o_kurt  <= '0;
      o_disp  <= '0;
      o_cr    <= '0;
      o_ci    <= '0;
      o_count <= '0;
      o_k     <= '0;
      o_order <= '0;
    end else begin
      done_r <= upd_vld_r & upd_end_r & upd_last_r;
      if (upd_vld_r && upd_end_r) begin
        o_pow[upd_pol_r]  <= ACQ_TERM_W'(sum_upd.pow >> upd_k_r);
        o_kurt[upd_pol_r] <= ACQ_METRIC_W'(sum_upd.kurt >> upd_k_r);
        o_disp[upd_pol_r] <= ACQ_METRIC_W'(sum_upd.disp >> upd_k_r);
        o_cr[upd_pol_r]   <= ACQ_CORR_W'(sum_upd.cr >>> upd_k_r);
        o_ci[upd_pol_r]   <= ACQ_CORR_W'(sum_upd.ci >>> upd_k_r);
      end
      if (upd_vld_r && upd_end_r && upd_last_r) begin
        o_count <= count_upd_r;
        o_k     <= upd_k_r;
        o_order <= order_upd_r;
      end
    end
  end

  assign o_done = done_r;
  assign o_disp_open = disp_open_act_r;
  assign o_kurt_frac = kurt_frac_act_r;
  assign o_line_frac = line_frac_act_r;
  assign o_disp_gear = disp_gear_act_r;

`ifndef SYNTHESIS
  // Assertions
  a_one_pol_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && leak_vld_r) |-> i_pol != leak_pol_r);

  a_window_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) k_act_r >= 4'(ACQ_WIN_MIN));

  a_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_en |=> $stable({k_act_r, disp_open_act_r, kurt_frac_act_r, line_frac_act_r, disp_gear_act_r,
                         sum_r, o_pow, o_kurt, o_disp, o_cr, o_ci, o_count, o_k, o_order}))
  else $error("hd_acq_avg: state changed with the unit enable low");
`endif

endmodule
