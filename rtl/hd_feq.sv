// Butterfly equalizer filter

module hd_feq
  import hd_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_test_en,
    input  logic                                  i_en,
    input  logic [NPATH-1:0][NBANK-1:0]           i_bank_en,
    input  logic                                  i_hs_strobe,
    input  logic                                  i_hs_last,
    input  cplx_t [NPOL-1:0]                      i_hs_data,
    input  ctap_t [NPATH-1:0][NTAPS-1:0]          i_taps,
    input  logic                                  i_commit_arm,
    output logic                                  o_slot_start,
    output logic                                  o_slot_valid,
    output logic [1:0]                            o_slot_phase,
    output symcnt_t                               o_slot_count,
    output cplx_t [NPOL-1:0][NBANK-1:0]           o_reg_x,
    output logic                                  o_valid,
    output cplx_t [NPOL-1:0]                      o_y,
    output meta_t                                 o_meta,
    output logic [NPOL-1:0]                       o_sat
);

endmodule
