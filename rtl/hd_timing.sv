// Timing recovery

module hd_timing
  import hd_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_test_en,
    input  logic                i_en,
    input  cfg_timing_t         i_cfg,
    input  logic                i_valid,
    input  cplx_t [NPOL-1:0]    i_data,
    output logic                o_strobe,
    output logic                o_last,
    output cplx_t [NPOL-1:0]    o_data,
    output logic [31:0]         o_integ,
    output logic                o_sat_nco,
    output logic                o_sat_loop,
    output logic [NPOL-1:0]     o_sat_farrow
);

endmodule
