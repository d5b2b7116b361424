// Slicer and soft demapper

module hd_slicer
  import hd_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_test_en,
    input  logic                          i_en,
    input  cfg_slicer_t                   i_cfg,
    input  logic                          i_valid,
    input  cplx_t [NPOL-1:0]              i_z,
    input  meta_t                         i_meta,
    output logic                          o_dec_valid,
    output cplx_t [NPOL-1:0]              o_dec,
    output cplx_t [NPOL-1:0]              o_dec_err,
    output meta_t                         o_dec_meta,
    output logic                          o_valid,
    output llr_t [NPOL-1:0][NLLR-1:0]     o_llr,
    output order_t                        o_order,
    output meta_t                         o_meta,
    output logic [NPOL-1:0]               o_sat
);

endmodule
