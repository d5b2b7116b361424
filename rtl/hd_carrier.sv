// Carrier recovery

module hd_carrier
  import hd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_test_en,
    input  logic                   i_en,
    input  cfg_carrier_t           i_cfg,
    input  logic                   i_valid,
    input  cplx_t [NPOL-1:0]       i_y,
    input  meta_t                  i_meta,
    output logic                   o_valid,
    output cplx_t [NPOL-1:0]       o_z,
    output meta_t                  o_meta,
    input  logic                   i_dec_valid,
    input  cplx_t [NPOL-1:0]       i_dec,
    input  cplx_t [NPOL-1:0]       i_dec_err,
    input  meta_t                  i_dec_meta,
    output logic                   o_err_valid,
    output cplx_t [NPOL-1:0]       o_err,
    output meta_t                  o_err_meta,
    output logic [1:0][23:0]       o_freq,
    output logic [1:0][15:0]       o_phase,
    output logic [NPOL-1:0]        o_sat_rot,
    output logic [NPOL-1:0]        o_sat_loop
);

endmodule
