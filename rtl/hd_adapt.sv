// Tap store and adaptation

module hd_adapt
  import hd_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_test_en,
    input  logic                                  i_en,
    input  logic [NPATH-1:0][NBANK-1:0]           i_bank_en,
    input  cfg_adapt_t                            i_cfg,
    input  logic                                  i_slot_start,
    input  logic                                  i_slot_valid,
    input  logic [1:0]                            i_slot_phase,
    input  cplx_t [NPOL-1:0][NBANK-1:0]           i_reg_x,
    input  logic                                  i_err_valid,
    input  cplx_t [NPOL-1:0]                      i_err,
    input  meta_t                                 i_err_meta,
    input  logic                                  i_restart,
    input  logic                                  i_tap_we,
    input  logic [PATH_IDX_W-1:0]                 i_tap_path,
    input  logic [TAP_IDX_W-1:0]                  i_tap_idx,
    input  ctap_t                                 i_tap_wdata,
    output ctap_t                                 o_tap_rdata,
    output ctap_t [NPATH-1:0][NTAPS-1:0]          o_taps,
    output logic [NPATH-1:0]                      o_sat
);

endmodule
