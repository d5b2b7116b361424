// Front end conditioning

module hd_front
  import hd_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  cfg_front_t         i_cfg,
    input  logic               i_valid,
    input  logic [IN_W-1:0]    i_re,
    input  logic [IN_W-1:0]    i_im,
    output logic               o_valid,
    output cplx_t              o_data,
    output logic [15:0]        o_agc_gain,
    output logic [15:0]        o_iq_gain,
    output logic [15:0]        o_iq_phase,
    output logic [25:0]        o_power,
    output logic               o_sat_dc,
    output logic               o_sat_iq,
    output logic               o_sat_agc,
    output logic               o_in_gap
);

endmodule
