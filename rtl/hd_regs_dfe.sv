// Decision-feedback registers

module hd_regs_dfe
  import hd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_decide,
    input  logic     [APB_ADDR_W-1:0] i_addr,
    input  logic                      i_write,
    input  logic     [          31:0] i_wdata,
    input  logic     [           3:0] i_wstrb,
    input  logic                      i_apply,
    output logic                      o_hit,
    output logic     [          31:0] o_rdata,
    output cfg_dfe_t                  o_cfg
);

  // Register slots
  localparam int SH_DFE_CTRL = 0;
  localparam int SH_DFE_STEP_SOFT = 1;
  localparam int SH_DFE_STEP_HARD = 2;
  localparam int SH_DFE_STEP_TRACK = 3;
  localparam int SH_DFE_GUARD = 4;
  localparam int SH_DFE_DWELL = 5;
  localparam int NSHADOW = 6;

  // Field positions
  localparam int DFE_CTRL_MODE_HOLD_LSB = 0;
  localparam int DFE_CTRL_MODE_CMA_LSB = 2;
  localparam int DFE_CTRL_MODE_SAG_LSB = 4;
  localparam int DFE_CTRL_MODE_DD_LSB = 6;
  localparam int DFE_CTRL_MODE_TRACK_LSB = 8;
  localparam int DFE_CTRL_FALLBACK_LSB = 10;
  localparam int DFE_CTRL_FREEZE_LSB = 12;

  localparam int DFE_GUARD_EN_LSB = 0;
  localparam int DFE_GUARD_WIN_LSB = 4;
  localparam int DFE_GUARD_LOSS_LSB = 8;
  localparam int DFE_GUARD_TRIP_LSB = 16;

  localparam int DFE_DWELL_W = 24;
  localparam int STEP_MANT_LSB = 0;
  localparam int STEP_SHIFT_LSB = 4;
  localparam int STEP_MANT_W = 4;
  localparam int STEP_SHIFT_W = 5;
  localparam logic [31:0] DFE_CTRL_MASK = (NPOL > 1) ? 32'h0000_3FFF : 32'h0000_1FFF;

  // Register table, steps reset as the equalizer's CMA, DD and tracking steps
  typedef reg_entry_t [NSHADOW-1:0] table_t;

  function automatic table_t register_table();
    table_t t;
    t[SH_DFE_CTRL] = '{REG_DFE_CTRL, DFE_CTRL_MASK, 32'h0000_0000};
    t[SH_DFE_STEP_SOFT] = '{REG_DFE_STEP_SOFT, 32'h0000_01FF, 32'h0000_00E1};
    t[SH_DFE_STEP_HARD] = '{REG_DFE_STEP_HARD, 32'h0000_01FF, 32'h0000_0101};
    t[SH_DFE_STEP_TRACK] = '{REG_DFE_STEP_TRACK, 32'h0000_01FF, 32'h0000_0121};
    t[SH_DFE_GUARD] = '{REG_DFE_GUARD, 32'hFFFF_0FF1, 32'h0010_0080};
    t[SH_DFE_DWELL] = '{REG_DFE_DWELL, 32'h00FF_FFFF, 32'h0000_1000};
    return t;
  endfunction

  localparam table_t TABLE = register_table();

  // Shadow and committed words
  logic [NSHADOW-1:0][31:0] words;

  hd_regs_shadow #(
      .NREG (NSHADOW),
      .TABLE(TABLE)
  ) u_shadow (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_decide(i_decide),
      .i_addr  (i_addr),
      .i_write (i_write),
      .i_wdata (i_wdata),
      .i_wstrb (i_wstrb),
      .i_apply (i_apply),
      .o_hit   (o_hit),
      .o_rdata (o_rdata),
      .o_words (words)
  );

  // Committed fields by name
  function automatic step_t step_at(input logic [STEP_SHIFT_LSB+STEP_SHIFT_W-1:0] word);
    step_t step;
    step.mant  = word[STEP_MANT_LSB+:STEP_MANT_W];
    step.shift = word[STEP_SHIFT_LSB+:STEP_SHIFT_W];
    return step;
  endfunction

  always_comb begin
    o_cfg = '0;
    o_cfg.mode_hold = words[SH_DFE_CTRL][DFE_CTRL_MODE_HOLD_LSB+:2];
    o_cfg.mode_cma = words[SH_DFE_CTRL][DFE_CTRL_MODE_CMA_LSB+:2];
    o_cfg.mode_sag = words[SH_DFE_CTRL][DFE_CTRL_MODE_SAG_LSB+:2];
    o_cfg.mode_dd = words[SH_DFE_CTRL][DFE_CTRL_MODE_DD_LSB+:2];
    o_cfg.mode_track = words[SH_DFE_CTRL][DFE_CTRL_MODE_TRACK_LSB+:2];
    o_cfg.fallback = words[SH_DFE_CTRL][DFE_CTRL_FALLBACK_LSB+:2];
    o_cfg.freeze = words[SH_DFE_CTRL][DFE_CTRL_FREEZE_LSB+:2];
    o_cfg.step_soft = step_at(words[SH_DFE_STEP_SOFT][STEP_SHIFT_LSB+STEP_SHIFT_W-1:0]);
    o_cfg.step_hard = step_at(words[SH_DFE_STEP_HARD][STEP_SHIFT_LSB+STEP_SHIFT_W-1:0]);
    o_cfg.step_track = step_at(words[SH_DFE_STEP_TRACK][STEP_SHIFT_LSB+STEP_SHIFT_W-1:0]);
    o_cfg.guard_en = words[SH_DFE_GUARD][DFE_GUARD_EN_LSB];
    o_cfg.guard_win = words[SH_DFE_GUARD][DFE_GUARD_WIN_LSB+:4];
    o_cfg.guard_loss = words[SH_DFE_GUARD][DFE_GUARD_LOSS_LSB+:4];
    o_cfg.guard_trip = words[SH_DFE_GUARD][DFE_GUARD_TRIP_LSB+:16];
    o_cfg.guard_dwell = words[SH_DFE_DWELL][DFE_DWELL_W-1:0];
  end

  // Bits outside the fields
  logic unused;
  assign unused = ^words;

endmodule
