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
    input  logic                   i_srst,
    input  logic  [           3:0] i_freeze,
    input  logic  [           1:0] i_dfe_freeze,
    input  logic                   i_fetch,
    output logic                   o_wait,
    output logic                   o_refused,
    output logic  [          31:0] o_addr_word,
    output logic  [BANK_IDX_W-1:0] o_bank,
    output logic  [TAP_PATH_W-1:0] o_path,
    output tap_t                   o_hold_im,
    output logic                   o_tap_we,
    output logic                   o_dfe_tap_we,
    output logic  [TAP_PATH_W-1:0] o_tap_path,
    output logic  [ TAP_IDX_W-1:0] o_tap_idx,
    output ctap_t                  o_tap_wdata,
    input  tap_t                   i_tap_rdata_im
);

  // TAP_ADDR fields
  localparam int TAP_ADDR_INDEX_LSB = 0;
  localparam int TAP_ADDR_PATH_LSB = 8;
  localparam int TAP_ADDR_AUTO_INC_LSB = 16;
  localparam int FEEDBACK_BIT = TAP_PATH_W - 1;
  localparam logic [TAP_IDX_W-1:0] FEEDBACK_INDEX_MASK = TAP_IDX_W'(DFE_TAPS - 1);

  // Keep only paths that exist: 0 to NPATH - 1 and the feedback paths of each polarization
  function automatic logic [TAP_PATH_W-1:0] kept_path(input logic [TAP_PATH_W-1:0] path);
    logic [TAP_PATH_W-1:0] kept;
    if (path[FEEDBACK_BIT]) begin
      kept = (NPOL > 1 && path[0]) ? TAP_PATH_DFE_V : TAP_PATH_DFE_H;
    end else begin
      kept = (NPATH > 1) ? {1'b0, path[PATH_IDX_W-1:0]} : '0;
    end
    return kept;
  endfunction

  // Feedback paths hold DFE_TAPS taps
  function automatic logic [TAP_IDX_W-1:0] kept_index(input logic [TAP_PATH_W-1:0] path,
                                                      input logic [TAP_IDX_W-1:0] index);
    return path[FEEDBACK_BIT] ? (index & FEEDBACK_INDEX_MASK) : index;
  endfunction

  logic [TAP_IDX_W-1:0] index_r;
  logic [TAP_IDX_W-1:0] index_nxt;
  logic [TAP_PATH_W-1:0] path_r;
  logic [TAP_PATH_W-1:0] path_nxt;
  logic auto_r;
  logic auto_nxt;
  tap_t stage_re_r;
  tap_t stage_im_r;
  tap_t hold_im_r;
  logic wait_r;
  tap_t write_im;
  logic [31:0] wbits;
  logic refused;
  logic frozen;
  logic feedback;

  // Refuse writes to a path that adapts while the sequencer runs, and every write while the
  // software reset holds the tap store, which drops host writes in reset
  assign wbits = i_wdata & i_wmask;
  assign feedback = path_r[FEEDBACK_BIT];
  assign frozen = feedback ? i_dfe_freeze[path_r[0]] : i_freeze[path_r[PATH_IDX_W-1:0]];
  assign refused = i_srst | (i_running & ~frozen);

  // TAP_ADDR word
  always_comb begin
    o_addr_word = '0;
    o_addr_word[TAP_ADDR_INDEX_LSB+:TAP_IDX_W] = index_r;
    o_addr_word[TAP_ADDR_PATH_LSB+:TAP_PATH_W] = path_r;
    o_addr_word[TAP_ADDR_AUTO_INC_LSB] = auto_r;
  end

  logic addr_hit;
  logic q_hit;
  logic [31:0] addr_written;
  logic [TAP_IDX_W-1:0] index_step;
  logic [TAP_PATH_W-1:0] path_step;
  logic tap_we_r;
  logic dfe_tap_we_r;
  logic move_r;
  logic [TAP_IDX_W-1:0] index_move_r;
  logic [TAP_PATH_W-1:0] path_move_r;
  logic [TAP_PATH_W-1:0] path_written;
  logic write_hit;
  logic auto_move_r;
  logic stage_select_r;

  // Decide the tap write in the setup phase and issue it from flops in the access phase. The
  // address flops move only at the end of the access phase, so they still hold the written tap
  // then, and a tap read in the next setup phase sees the new value.
  assign write_im = (stage_im_r & ~i_wmask[TAP_W-1:0]) | wbits[TAP_W-1:0];
  assign write_hit = i_decide & i_pwrite & (i_offset == REG_TAP_DATA_Q) & ~refused & (i_pstrb != '0);
  assign o_tap_we = tap_we_r;
  assign o_dfe_tap_we = dfe_tap_we_r;
  assign o_tap_wdata = '{re: stage_re_r, im: stage_im_r};

  // Prepare the next tap address in the setup phase. The APB signals are stable into the access
  // phase, which then only selects it, so the path into the address flops stays short.
  assign addr_hit = i_pwrite & ~i_error & (i_offset == REG_TAP_ADDR);
  assign q_hit = (i_offset == REG_TAP_DATA_Q) & (~i_pwrite | (~i_error & (i_pstrb != '0)));
  assign addr_written = (o_addr_word & ~i_wmask) | wbits;
  assign path_written = kept_path(addr_written[TAP_ADDR_PATH_LSB+:TAP_PATH_W]);
  assign index_step = kept_index(path_r, index_r + 1'b1);

  // Step to the next path at the last tap, the equalizer paths and the feedback paths in
  // separate rings
  always_comb begin
    path_step = path_r;
    if (feedback) begin
      if (index_r == FEEDBACK_INDEX_MASK) begin
        path_step = kept_path(path_r ^ TAP_PATH_W'(1));
      end
    end else if (index_r == TAP_IDX_W'(NTAPS - 1)) begin
      path_step = (path_r == TAP_PATH_W'(NPATH - 1)) ? '0 : path_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      move_r <= 1'b0;
      index_move_r <= '0;
      path_move_r <= '0;
      auto_move_r <= 1'b0;
      stage_select_r <= 1'b0;
    end else if (i_decide) begin
      move_r <= addr_hit | (auto_r & q_hit);
      stage_select_r <= (i_offset == REG_TAP_DATA_I);
      if (addr_hit) begin
        index_move_r <= kept_index(path_written, addr_written[TAP_ADDR_INDEX_LSB+:TAP_IDX_W]);
        path_move_r  <= path_written;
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
  assign o_tap_path = path_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      index_r <= '0;
      path_r <= '0;
      auto_r <= 1'b0;
      stage_re_r <= '0;
      stage_im_r <= '0;
      tap_we_r <= 1'b0;
      dfe_tap_we_r <= 1'b0;
      hold_im_r <= '0;
      wait_r <= 1'b0;
    end else begin
      index_r <= index_nxt;
      path_r  <= path_nxt;
      auto_r  <= auto_nxt;

      if (i_write && stage_select_r) begin
        stage_re_r <= (stage_re_r & ~i_wmask[TAP_W-1:0]) | wbits[TAP_W-1:0];
      end

      // Stage the imaginary part together with the write enable
      tap_we_r <= write_hit & ~feedback;
      dfe_tap_we_r <= write_hit & feedback;
      if (write_hit) begin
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
  // Write permission in the setup phase
  logic allowed_r;
  logic dfe_allowed_r;

  always_ff @(posedge i_clk) begin
    allowed_r <= !i_srst && (!i_running || i_freeze[o_tap_path[PATH_IDX_W-1:0]]);
    dfe_allowed_r <= !i_srst && (!i_running || i_dfe_freeze[o_tap_path[0]]);
  end

  a_tap_write_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_we |-> allowed_r);

  a_dfe_tap_write_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dfe_tap_we |-> dfe_allowed_r);

  a_tap_path_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tap_path == kept_path(o_tap_path));

  a_feedback_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tap_path[FEEDBACK_BIT] |-> o_tap_idx <= FEEDBACK_INDEX_MASK);

  a_tap_fetch_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fetch |-> i_decide && !i_pwrite && i_offset == REG_TAP_DATA_I);

  a_tap_wait_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wait_r |-> !i_fetch && !o_tap_we);

  a_tap_write_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tap_we || o_dfe_tap_we) |-> i_access && i_pwrite && !i_error_r
                                   && i_offset == REG_TAP_DATA_Q);

  a_tap_write_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tap_we || o_dfe_tap_we) |-> $stable(o_tap_idx) && $stable(o_tap_path));

  a_tap_move_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_access |-> move_r == ((i_pwrite && !i_error_r && i_offset == REG_TAP_ADDR)
                         || (auto_r && i_offset == REG_TAP_DATA_Q
                             && (!i_pwrite || (!i_error_r && i_pstrb != '0)))));

  if (NPATH == 1) begin : g_small_checks
    a_tap_path_small :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tap_path == '0 || o_tap_path == TAP_PATH_DFE_H);
  end
`endif

endmodule
