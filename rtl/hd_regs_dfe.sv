// Decision-feedback registers

module hd_regs_dfe
  import hd_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic     [APB_ADDR_W-1:0] i_addr,
    input  logic                      i_write,
    input  logic     [          31:0] i_wdata,
    input  logic     [          31:0] i_wmask,
    input  logic                      i_apply,
    output logic                      o_hit,
    output logic     [          31:0] o_rdata,
    output cfg_dfe_t                  o_cfg
);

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
  localparam logic [1:0] FREEZE_PRESENT = (NPOL > 1) ? 2'b11 : 2'b01;

  // Reset values, steps as the equalizer's CMA, DD and tracking steps
  function automatic cfg_dfe_t reset_config();
    cfg_dfe_t c;
    c = '0;
    c.step_soft.mant = 4'd1;
    c.step_soft.shift = 5'd14;
    c.step_hard.mant = 4'd1;
    c.step_hard.shift = 5'd16;
    c.step_track.mant = 4'd1;
    c.step_track.shift = 5'd18;
    c.guard_win = 4'd8;
    c.guard_trip = 16'd16;
    c.guard_dwell = 24'd4096;
    return c;
  endfunction

  localparam cfg_dfe_t CFG_RESET = reset_config();

  function automatic logic [31:0] step_word(input step_t step);
    logic [31:0] w;
    w = '0;
    w[STEP_MANT_LSB+:STEP_MANT_W] = step.mant;
    w[STEP_SHIFT_LSB+:STEP_SHIFT_W] = step.shift;
    return w;
  endfunction

  function automatic step_t word_step(input logic [STEP_SHIFT_LSB+STEP_SHIFT_W-1:0] w);
    step_t step;
    step.mant  = w[STEP_MANT_LSB+:STEP_MANT_W];
    step.shift = w[STEP_SHIFT_LSB+:STEP_SHIFT_W];
    return step;
  endfunction

  // Register word of the addressed shadow
  cfg_dfe_t shadow_r;
  cfg_dfe_t shadow_nxt;
  cfg_dfe_t committed_r;
  logic [31:0] word;
  logic [31:0] merged;

  always_comb begin
    o_hit = 1'b1;
    word  = '0;
    case (i_addr)
      REG_DFE_CTRL: begin
        word[DFE_CTRL_MODE_HOLD_LSB+:2] = shadow_r.mode_hold;
        word[DFE_CTRL_MODE_CMA_LSB+:2] = shadow_r.mode_cma;
        word[DFE_CTRL_MODE_SAG_LSB+:2] = shadow_r.mode_sag;
        word[DFE_CTRL_MODE_DD_LSB+:2] = shadow_r.mode_dd;
        word[DFE_CTRL_MODE_TRACK_LSB+:2] = shadow_r.mode_track;
        word[DFE_CTRL_FALLBACK_LSB+:2] = shadow_r.fallback;
        word[DFE_CTRL_FREEZE_LSB+:2] = shadow_r.freeze;
      end
      REG_DFE_STEP_SOFT: word = step_word(shadow_r.step_soft);
      REG_DFE_STEP_HARD: word = step_word(shadow_r.step_hard);
      REG_DFE_STEP_TRACK: word = step_word(shadow_r.step_track);
      REG_DFE_GUARD: begin
        word[DFE_GUARD_EN_LSB] = shadow_r.guard_en;
        word[DFE_GUARD_WIN_LSB+:4] = shadow_r.guard_win;
        word[DFE_GUARD_LOSS_LSB+:4] = shadow_r.guard_loss;
        word[DFE_GUARD_TRIP_LSB+:16] = shadow_r.guard_trip;
      end
      REG_DFE_DWELL: word[DFE_DWELL_W-1:0] = shadow_r.guard_dwell;
      default: o_hit = 1'b0;
    endcase
  end

  assign o_rdata = word;

  // Byte-merged write into the shadow
  assign merged  = (word & ~i_wmask) | (i_wdata & i_wmask);

  always_comb begin
    shadow_nxt = shadow_r;
    if (i_write) begin
      case (i_addr)
        REG_DFE_CTRL: begin
          shadow_nxt.mode_hold = merged[DFE_CTRL_MODE_HOLD_LSB+:2];
          shadow_nxt.mode_cma = merged[DFE_CTRL_MODE_CMA_LSB+:2];
          shadow_nxt.mode_sag = merged[DFE_CTRL_MODE_SAG_LSB+:2];
          shadow_nxt.mode_dd = merged[DFE_CTRL_MODE_DD_LSB+:2];
          shadow_nxt.mode_track = merged[DFE_CTRL_MODE_TRACK_LSB+:2];
          shadow_nxt.fallback = merged[DFE_CTRL_FALLBACK_LSB+:2];
          shadow_nxt.freeze = merged[DFE_CTRL_FREEZE_LSB+:2] & FREEZE_PRESENT;
        end
        REG_DFE_STEP_SOFT:
        shadow_nxt.step_soft = word_step(merged[STEP_SHIFT_LSB+STEP_SHIFT_W-1:0]);
        REG_DFE_STEP_HARD:
        shadow_nxt.step_hard = word_step(merged[STEP_SHIFT_LSB+STEP_SHIFT_W-1:0]);
        REG_DFE_STEP_TRACK:
        shadow_nxt.step_track = word_step(merged[STEP_SHIFT_LSB+STEP_SHIFT_W-1:0]);
        REG_DFE_GUARD: begin
          shadow_nxt.guard_en   = merged[DFE_GUARD_EN_LSB];
          shadow_nxt.guard_win  = merged[DFE_GUARD_WIN_LSB+:4];
          shadow_nxt.guard_loss = merged[DFE_GUARD_LOSS_LSB+:4];
          shadow_nxt.guard_trip = merged[DFE_GUARD_TRIP_LSB+:16];
        end
        REG_DFE_DWELL: shadow_nxt.guard_dwell = merged[DFE_DWELL_W-1:0];
        default: shadow_nxt = shadow_r;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_r <= CFG_RESET;
    end else begin
      shadow_r <= shadow_nxt;
    end
  end

  // Committed set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      committed_r <= CFG_RESET;
    end else if (i_apply) begin
      committed_r <= shadow_r;
    end
  end

  assign o_cfg = committed_r;

`ifndef SYNTHESIS
  a_dfe_write_only_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_write && o_hit) |=> $stable(
      shadow_r
  ));

  a_dfe_committed_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_apply |=> $stable(committed_r));

  a_dfe_reset_state :
  assert property (@(posedge i_clk) !i_rst_n |=> (shadow_r == CFG_RESET && committed_r == CFG_RESET));

  a_dfe_freeze_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (committed_r.freeze & ~FREEZE_PRESENT) == '0);
`endif

endmodule
