// Indirect tap window

module hd_regs_tap
  import hd_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_decide,
    input  logic                   i_access,
    input  logic                   i_write,
    input  logic                   i_pwrite,
    input  logic  [           3:0] i_pstrb,
    input  logic  [APB_ADDR_W-1:0] i_offset,
    input  logic  [          31:0] i_wdata,
    input  logic  [          31:0] i_wmask,
    input  logic                   i_error,
    input  logic                   i_error_r,
    input  logic                   i_running,
    input  logic  [           3:0] i_freeze,
    input  logic                   i_fetch,
    output logic                   o_wait,
    output logic                   o_refused,
    output logic  [          31:0] o_addr_word,
    output logic  [BANK_IDX_W-1:0] o_bank,
    output logic  [PATH_IDX_W-1:0] o_path,
    output tap_t                   o_hold_im,
    output logic                   o_tap_we,
    output logic  [PATH_IDX_W-1:0] o_tap_path,
    output logic  [ TAP_IDX_W-1:0] o_tap_idx,
    output ctap_t                  o_tap_wdata,
    input  tap_t                   i_tap_rdata_im
);

  // TAP_ADDR fields
  localparam int TAP_ADDR_INDEX_LSB = 0;
  localparam int TAP_ADDR_PATH_LSB = 8;
  localparam int TAP_ADDR_AUTO_INC_LSB = 16;

  logic [TAP_IDX_W-1:0] index_r;
  logic [TAP_IDX_W-1:0] index_nxt;
  logic [PATH_IDX_W-1:0] path_r;
  logic [PATH_IDX_W-1:0] path_nxt;
  logic auto_r;
  logic auto_nxt;
  tap_t stage_re_r;
  tap_t stage_im_r;
  tap_t hold_im_r;
  logic wait_r;
  tap_t write_im;
  logic [31:0] wbits;
  logic refused;

  assign wbits   = i_wdata & i_wmask;
  assign refused = i_running & ~i_freeze[path_r];

  // TAP_ADDR word
  always_comb begin
    o_addr_word = '0;
    o_addr_word[TAP_ADDR_INDEX_LSB+:TAP_IDX_W] = index_r;
    o_addr_word[TAP_ADDR_PATH_LSB+:PATH_IDX_W] = path_r;
    o_addr_word[TAP_ADDR_AUTO_INC_LSB] = auto_r;
  end

  logic addr_hit;
  logic q_hit;
  logic [31:0] addr_written;
  logic [TAP_IDX_W-1:0] index_step;
  logic [PATH_IDX_W-1:0] path_step;
  logic we_r;
  logic move_r;
  logic [TAP_IDX_W-1:0] index_move_r;
  logic [PATH_IDX_W-1:0] path_move_r;
  logic auto_move_r;

  // Issue the tap write in the setup phase, so the address can move on in the access phase
  // and the next tap read already sees the new tap
  assign write_im = (stage_im_r & ~i_wmask[TAP_W-1:0]) | wbits[TAP_W-1:0];
  assign o_tap_we = i_decide & i_pwrite & (i_offset == REG_TAP_DATA_Q) & ~refused & (i_pstrb != '0);
  assign o_tap_wdata = '{re: stage_re_r, im: write_im};

  // Prepare the next tap address in the setup phase. The APB signals are stable into the access
  // phase, which then only selects it, so the path into the address flops stays short.
  assign addr_hit = i_pwrite & ~i_error & (i_offset == REG_TAP_ADDR);
  assign q_hit = (i_offset == REG_TAP_DATA_Q) & (~i_pwrite | (~i_error & (i_pstrb != '0)));
  assign addr_written = (o_addr_word & ~i_wmask) | wbits;
  assign index_step = index_r + 1'b1;

  always_comb begin
    path_step = path_r;
    if (index_r == TAP_IDX_W'(NTAPS - 1)) begin
      path_step = (path_r == PATH_IDX_W'(NPATH - 1)) ? '0 : path_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_r <= 1'b0;
      index_move_r <= '0;
      path_move_r <= '0;
      auto_move_r <= 1'b0;
    end else if (i_decide) begin
      move_r <= addr_hit | (auto_r & q_hit);
      if (addr_hit) begin
        index_move_r <= addr_written[TAP_ADDR_INDEX_LSB+:TAP_IDX_W];
        path_move_r  <= (NPATH > 1) ? addr_written[TAP_ADDR_PATH_LSB+:PATH_IDX_W] : '0;
        auto_move_r  <= addr_written[TAP_ADDR_AUTO_INC_LSB];
      end else begin
        index_move_r <= index_step;
        path_move_r  <= path_step;
        auto_move_r  <= auto_r;
      end
    end
  end

  // Move the address when the access phase completes
  always_comb begin
    index_nxt = index_r;
    path_nxt  = path_r;
    auto_nxt  = auto_r;
    if (i_access && move_r) begin
      index_nxt = index_move_r;
      path_nxt  = path_move_r;
      auto_nxt  = auto_move_r;
    end
  end

  // Drive the tap store from the address flops, because the read multiplexer behind them is wide
  assign o_tap_idx  = index_r;
  assign o_tap_path = (NPATH > 1) ? path_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      path_r <= '0;
      auto_r <= 1'b0;
      stage_re_r <= '0;
      stage_im_r <= '0;
      we_r <= 1'b0;
      hold_im_r <= '0;
      wait_r <= 1'b0;
    end else begin
      index_r <= index_nxt;
      path_r  <= path_nxt;
      auto_r  <= auto_nxt;

      if (i_write && i_offset == REG_TAP_DATA_I) begin
        stage_re_r <= (stage_re_r & ~i_wmask[TAP_W-1:0]) | wbits[TAP_W-1:0];
      end

      // Stage the written imaginary part in the access phase, where the APB data are still
      // stable, so that no flop enable hangs on the combinational o_tap_we port
      we_r <= o_tap_we;
      if (we_r) begin
        stage_im_r <= write_im;
      end

      // Wait one cycle for the tap store to register the addressed tap, then keep the imaginary
      // part of the pair whose real part is being read
      wait_r <= i_fetch;
      if (wait_r) begin
        hold_im_r <= i_tap_rdata_im;
      end
    end
  end

  assign o_refused = refused;
  assign o_bank = index_r[TAP_IDX_W-1-:BANK_IDX_W];
  assign o_path = path_r;
  assign o_hold_im = hold_im_r;
  assign o_wait = wait_r;

`ifndef SYNTHESIS
  a_tap_write_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_we |-> (!i_running || i_freeze[o_tap_path]));

  a_tap_fetch_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch |-> i_decide && !i_pwrite && i_offset == REG_TAP_DATA_I);

  a_tap_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r |-> !i_fetch && !o_tap_we);

  a_tap_write_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_we |-> i_decide && i_pwrite);

  a_tap_stage_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) we_r |-> i_access && i_pwrite);

  a_tap_move_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_access |-> move_r == ((i_pwrite && !i_error_r && i_offset == REG_TAP_ADDR)
                         || (auto_r && i_offset == REG_TAP_DATA_Q
                             && (!i_pwrite || (!i_error_r && i_pstrb != '0)))));

  if (NPATH == 1) begin : g_small_checks
    a_tap_path_small :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_path == '0);
  end
`endif

endmodule
