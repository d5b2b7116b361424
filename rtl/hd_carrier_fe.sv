// Carrier fourth-power frequency estimator

module hd_carrier_fe
  import hd_pkg::*;
#(
    parameter int Z_STAGE    = 10,
    parameter int LOAD_STAGE = 2
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_test_en,
    input  logic                                    i_en,
    input  logic                                    i_valid,
    input  car_fe_ctl_t                             i_fe_ctl,
    input  logic                                    i_open_valid,
    input  cplx_t       [NPOL-1:0]                  i_z,
    output logic        [NPOL-1:0]                  o_sat,
    output logic                                    o_sat_valid,
    output logic signed [NPOL-1:0][CAR_PHASE_W-1:0] o_delta,
    output logic                                    o_busy
);

  // Frequency estimator schedule, shared by the polarizations
  logic clk_sq_first;
  logic clk_sq_second;
  logic sq_im;
  logic clk_u_first;
  logic clk_u_second;
  logic u_im;
  logic clk_s_re;
  logic clk_s_im;
  logic clk_s_keep;
  logic clk_sum_re;
  logic clk_sum_im;
  logic fe_open;
  logic clk_mean_re;
  logic clk_mean_im;
  logic mean_im;
  logic [CAR_FE_B_W-1:0] mean_b;
  logic clk_fe_sat;
  logic sat_block_end;
  logic clk_prod_first;
  logic clk_prod_second;
  logic [1:0] prod_sel;
  logic clk_pair_re;
  logic clk_pair_im;
  logic pair_zero;
  logic pair_sub;
  logic clk_prev;
  logic clk_mag;
  logic clk_shift;
  logic clk_cordic;
  logic cordic_start;
  logic [3:0] cordic_iter;
  logic clk_delta;
  logic [CAR_FE_B_W-1:0] delta_b;

  hd_carrier_fe_seq #(
      .Z_STAGE   (Z_STAGE),
      .LOAD_STAGE(LOAD_STAGE)
  ) u_fe_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_test_en        (i_test_en),
      .i_en             (i_en),
      .i_valid          (i_valid),
      .i_fe_ctl         (i_fe_ctl),
      .i_open_valid     (i_open_valid),
      .o_clk_sq_first   (clk_sq_first),
      .o_clk_sq_second  (clk_sq_second),
      .o_sq_im          (sq_im),
      .o_clk_u_first    (clk_u_first),
      .o_clk_u_second   (clk_u_second),
      .o_u_im           (u_im),
      .o_clk_s_re       (clk_s_re),
      .o_clk_s_im       (clk_s_im),
      .o_clk_s_keep     (clk_s_keep),
      .o_clk_sum_re     (clk_sum_re),
      .o_clk_sum_im     (clk_sum_im),
      .o_open           (fe_open),
      .o_clk_mean_re    (clk_mean_re),
      .o_clk_mean_im    (clk_mean_im),
      .o_mean_im        (mean_im),
      .o_mean_b         (mean_b),
      .o_clk_sat        (clk_fe_sat),
      .o_sat_block_end  (sat_block_end),
      .o_sat_valid      (o_sat_valid),
      .o_clk_prod_first (clk_prod_first),
      .o_clk_prod_second(clk_prod_second),
      .o_prod_sel       (prod_sel),
      .o_clk_pair_re    (clk_pair_re),
      .o_clk_pair_im    (clk_pair_im),
      .o_pair_zero      (pair_zero),
      .o_pair_sub       (pair_sub),
      .o_clk_prev       (clk_prev),
      .o_clk_mag        (clk_mag),
      .o_clk_shift      (clk_shift),
      .o_clk_cordic     (clk_cordic),
      .o_cordic_start   (cordic_start),
      .o_iter           (cordic_iter),
      .o_clk_delta      (clk_delta),
      .o_delta_b        (delta_b),
      .o_busy           (o_busy)
  );

  // One datapath per polarization
  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    hd_carrier_fe_pol u_pol (
        .i_rst_n          (i_rst_n),
        .i_clk_sq_first   (clk_sq_first),
        .i_clk_sq_second  (clk_sq_second),
        .i_sq_im          (sq_im),
        .i_clk_u_first    (clk_u_first),
        .i_clk_u_second   (clk_u_second),
        .i_u_im           (u_im),
        .i_clk_s_re       (clk_s_re),
        .i_clk_s_im       (clk_s_im),
        .i_clk_s_keep     (clk_s_keep),
        .i_clk_sum_re     (clk_sum_re),
        .i_clk_sum_im     (clk_sum_im),
        .i_open           (fe_open),
        .i_clk_mean_re    (clk_mean_re),
        .i_clk_mean_im    (clk_mean_im),
        .i_mean_im        (mean_im),
        .i_mean_b         (mean_b),
        .i_clk_sat        (clk_fe_sat),
        .i_sat_block_end  (sat_block_end),
        .i_clk_prod_first (clk_prod_first),
        .i_clk_prod_second(clk_prod_second),
        .i_prod_sel       (prod_sel),
        .i_clk_pair_re    (clk_pair_re),
        .i_clk_pair_im    (clk_pair_im),
        .i_pair_zero      (pair_zero),
        .i_pair_sub       (pair_sub),
        .i_clk_prev       (clk_prev),
        .i_clk_mag        (clk_mag),
        .i_clk_shift      (clk_shift),
        .i_clk_cordic     (clk_cordic),
        .i_cordic_start   (cordic_start),
        .i_iter           (cordic_iter),
        .i_clk_delta      (clk_delta),
        .i_delta_b        (delta_b),
        .i_z              (i_z[p]),
        .o_sat            (o_sat[p]),
        .o_delta          (o_delta[p])
    );
  end

`ifndef SYNTHESIS
  // The estimate only changes at the end of the angle steps of a stage
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy |=> $stable(o_delta))
  else $error("hd_carrier_fe: estimate changed outside the angle of a stage");
`endif

endmodule
