// Elastic buffer and stream master

module hd_out
  import hd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_srst,
    input  logic                      i_test_en,
    input  logic                      i_en,
    input  logic                      i_valid,
    input  llr_t [NLLR-1:0]           i_llr,
    input  order_t                    i_order,
    input  logic                      i_lock,
    input  meta_t                     i_meta,
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic [M_TDATA_W-1:0]      o_tdata,
    output logic [M_TUSER_W-1:0]      o_tuser,
    output logic                      o_overflow,
    output logic                      o_tag_done,
    output logic [OUT_ADDR_W:0]       o_level
);

endmodule
