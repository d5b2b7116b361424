// Clock enables

module hd_pwr
  import hd_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cfg_pwr_t                      i_cfg,
    input  logic                          i_idle,
    output logic                          o_en_timing,
    output logic                          o_en_feq,
    output logic                          o_en_adapt,
    output logic                          o_en_carrier,
    output logic                          o_en_slicer,
    output logic                          o_en_out,
    output logic [NPATH-1:0][NBANK-1:0]   o_bank_en
);

endmodule
