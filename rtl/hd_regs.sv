// Register block

module hd_regs
  import hd_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_psel,
    input  logic                     i_penable,
    input  logic                     i_pwrite,
    input  logic [APB_ADDR_W-1:0]    i_paddr,
    input  logic [31:0]              i_pwdata,
    input  logic [3:0]               i_pstrb,
    input  logic [2:0]               i_pprot,
    output logic                     o_pready,
    output logic [31:0]              o_prdata,
    output logic                     o_pslverr,
    output logic                     o_irq,
    output logic                     o_dp_rst_n,
    output logic                     o_srst,
    output logic                     o_idle,
    output cfg_t                     o_cfg,
    input  logic                     i_slot_start,
    input  symcnt_t                  i_slot_count,
    output logic                     o_commit_arm,
    input  logic                     i_tag_done,
    output logic                     o_restart,
    input  status_t                  i_status,
    input  logic [NSAT-1:0]          i_sat,
    output logic                     o_tap_we,
    output logic [PATH_IDX_W-1:0]    o_tap_path,
    output logic [TAP_IDX_W-1:0]     o_tap_idx,
    output ctap_t                    o_tap_wdata,
    input  ctap_t                    i_tap_rdata
);

endmodule
