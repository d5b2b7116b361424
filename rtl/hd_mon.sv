// Monitor: MER, capture and tap snapshot

module hd_mon
  import hd_pkg::*;
(
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_test_en,
    input  logic                                      i_en,
    input  cfg_mon_t                                  i_cfg,
    input  logic                                      i_slot_valid,
    input  logic     [           1:0]                 i_slot_phase,
    input  symcnt_t                                   i_slot_count,
    input  ctap_t    [     NPATH-1:0][     NTAPS-1:0] i_taps,
    input  ctap_t    [      NPOL-1:0][  DFE_TAPS-1:0] i_dfe_taps,
    input  logic                                      i_eq_valid,
    input  cplx_t    [      NPOL-1:0]                 i_eq_y,
    input  symcnt_t                                   i_eq_count,
    input  logic                                      i_rot_valid,
    input  cplx_t    [      NPOL-1:0]                 i_rot_z,
    input  symcnt_t                                   i_rot_count,
    input  logic                                      i_dec_valid,
    input  cplx_t    [      NPOL-1:0]                 i_dec,
    input  cplx_t    [      NPOL-1:0]                 i_dec_err,
    input  meta_t                                     i_dec_meta,
    input  logic                                      i_capture,
    input  logic                                      i_snapshot,
    input  logic                                      i_cap_rd,
    input  logic     [CAP_ADDR_W-1:0]                 i_cap_addr,
    output logic     [CAP_WORD_W-1:0]                 o_cap_rdata,
    output logic                                      o_cap_rvalid,
    output logic                                      o_cap_busy,
    output logic                                      o_snap_hold,
    output logic     [      NPOL-1:0][     MER_W-1:0] o_mer,
    output logic     [      NPOL-1:0][MER_MEAN_W-1:0] o_mer_err,
    output logic     [      NPOL-1:0][MER_MEAN_W-1:0] o_mer_sig,
    output logic                                      o_capture_done,
    output logic                                      o_snapshot_done,
    output logic     [      NPOL-1:0]                 o_sat
);

  localparam int SNAP_IDX_W = $clog2(SNAP_WORDS);
  localparam int POL_IDX_W = (NPOL > 1) ? $clog2(NPOL) : 1;
  localparam int WIN_MASK_W = 1 << MER_WIN_W;

  // Active MER window
  logic [MER_WIN_W-1:0] win_r;
  logic [MER_WIN_W-1:0] win_now;
  logic [WIN_MASK_W-1:0] win_mask;
  logic mer_close;

  // Capture control
  logic cap_go;
  logic cap_active_r;
  symcnt_t cap_start_r;
  logic [POL_IDX_W-1:0] cap_pol_r;
  logic [1:0] cap_point_r;
  logic point_valid;
  cplx_t point_value;
  symcnt_t point_count;
  symcnt_t point_offset;
  logic cap_take;
  logic cap_done_r;

  // Snapshot control
  logic snap_go;
  logic snap_armed_r;
  logic snap_hold_r;
  logic [SNAP_SLOT_W-1:0] snap_slot_r;
  logic snap_end_r;
  logic snap_busy_r;
  logic snap_done_r;
  logic snap_take;
  logic [SNAP_IDX_W-1:0] snap_idx;
  ctap_t [SNAP_WORDS-1:0] taps_flat;

  // RAM port
  logic clk_write;
  logic clk_read;
  logic wr_vld_r;
  logic wr_last_r;
  logic [CAP_ADDR_W-1:0] wr_addr_r;
  logic [CAP_WORD_W-1:0] wr_word_r;
  logic rd_pend_r;
  logic [CAP_ADDR_W-1:0] rd_addr_r;
  logic rd_serve;
  logic rd_out_r;
  logic rd_vld_r;
  logic [CAP_WORD_W-1:0] rd_data_r;
  logic ram_ce;
  logic [CAP_ADDR_W-1:0] ram_addr;
  logic [CAP_WORD_W-1:0] ram_rdata;

  // Select the window length of each symbol
  // The tagged symbol already uses the newly committed window, like every symbol-rate unit.
  assign win_now   = (i_dec_valid && i_dec_meta.tag) ? i_cfg.mer_win : win_r;
  assign win_mask  = WIN_MASK_W'((WIN_MASK_W + 1)'(1) << win_now) - WIN_MASK_W'(1);
  assign mer_close = (i_dec_meta.count[WIN_MASK_W-1:0] & win_mask) == win_mask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_dec_valid && i_dec_meta.tag)) begin
      win_r <= i_cfg.mer_win;
    end
  end

  // MER per polarization
  for (genvar p = 0; p < NPOL; p++) begin : g_mer
    hd_mon_mer u_mer (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_en     (i_en),
        .i_valid  (i_dec_valid),
        .i_close  (mer_close),
        .i_win    (win_now),
        .i_dec    (i_dec[p]),
        .i_err    (i_dec_err[p]),
        .o_mer    (o_mer[p]),
        .o_err    (o_mer_err[p]),
        .o_sig    (o_mer_sig[p]),
        .o_sat    (o_sat[p])
    );
  end

  // Accept actions
  assign snap_go = i_snapshot && !snap_armed_r && !snap_hold_r;
  assign cap_go  = i_capture && !i_snapshot && !o_cap_busy;

  // Capture state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_active_r <= 1'b0;
      cap_done_r   <= 1'b0;
      cap_start_r  <= '0;
      cap_pol_r    <= '0;
      cap_point_r  <= '0;
    end else begin
      cap_done_r <= wr_vld_r && wr_last_r && cap_active_r;
      if (snap_go || (wr_vld_r && wr_last_r)) begin
        cap_active_r <= 1'b0;
      end else if (cap_go) begin
        cap_active_r <= 1'b1;
      end
      if (cap_go) begin
        cap_start_r <= i_slot_count + 1'b1;
        cap_pol_r   <= (NPOL > 1) ? POL_IDX_W'(i_cfg.cap_pol) : '0;
        cap_point_r <= i_cfg.cap_point;
      end
    end
  end

  // Pick the captured point
  always_comb begin
    case (cap_point_r)
      2'(CAP_POINT_EQ): begin
        point_valid = i_eq_valid;
        point_value = i_eq_y[cap_pol_r];
        point_count = i_eq_count;
      end
      2'(CAP_POINT_ROT): begin
        point_valid = i_rot_valid;
        point_value = i_rot_z[cap_pol_r];
        point_count = i_rot_count;
      end
      2'(CAP_POINT_ERR): begin
        point_valid = i_dec_valid;
        point_value = i_dec_err[cap_pol_r];
        point_count = i_dec_meta.count;
      end
      default: begin
        point_valid = i_dec_valid;
        point_value = i_dec[cap_pol_r];
        point_count = i_dec_meta.count;
      end
    endcase
  end

  assign point_offset = point_count - cap_start_r;
  assign cap_take = cap_active_r && point_valid && (point_offset[CNT_W-1:CAP_ADDR_W] == '0);

  // Snapshot state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_armed_r <= 1'b0;
      snap_hold_r  <= 1'b0;
      snap_slot_r  <= '0;
      snap_end_r   <= 1'b0;
      snap_busy_r  <= 1'b0;
      snap_done_r  <= 1'b0;
    end else begin
      snap_end_r  <= 1'b0;
      snap_done_r <= snap_end_r;
      if (snap_go) begin
        snap_armed_r <= 1'b1;
        snap_busy_r  <= 1'b1;
      end else if (snap_end_r) begin
        snap_busy_r <= 1'b0;
      end
      if (i_slot_valid && (i_slot_phase == 2'd3)) begin
        if (snap_armed_r) begin
          snap_armed_r <= 1'b0;
          snap_hold_r  <= 1'b1;
          snap_slot_r  <= '0;
        end else if (snap_hold_r) begin
          if (snap_slot_r == SNAP_SLOT_W'(SNAP_SLOTS - 1)) begin
            snap_hold_r <= 1'b0;
            snap_end_r  <= 1'b1;
          end else begin
            snap_slot_r <= snap_slot_r + 1'b1;
          end
        end
      end
    end
  end

  // Copy four taps per held slot, the feedback taps after the equalizer taps
  assign taps_flat = {i_dfe_taps, i_taps};
  assign snap_idx = SNAP_IDX_W'({snap_slot_r, i_slot_phase});
  assign snap_take = snap_hold_r && i_slot_valid &&
      ((SNAP_SLOT_W + 1)'(snap_slot_r) < (SNAP_SLOT_W + 1)'(SNAP_COPY_SLOTS));

  // Register the RAM write
  hd_clock_gate u_gate_write (
      .i_clk    (i_clk),
      .i_en     ((i_en & (cap_take | snap_take)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_write)
  );

  always_ff @(posedge clk_write) begin
    if (snap_take) begin
      wr_addr_r <= CAP_ADDR_W'(snap_idx);
      wr_word_r <= taps_flat[snap_idx];
    end else begin
      wr_addr_r <= point_offset[CAP_ADDR_W-1:0];
      wr_word_r <= {point_count[CAP_COUNT_W-1:0], point_value};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_vld_r  <= 1'b0;
      wr_last_r <= 1'b0;
    end else begin
      wr_vld_r  <= cap_take | snap_take;
      wr_last_r <= cap_take && (point_offset[CAP_ADDR_W-1:0] == '1);
    end
  end

  // Hold the host read until the port is free
  // Writes win the port. A capture writes once per slot and a snapshot starts writing five
  // cycles after its action at the earliest, so a read waits at most one cycle.
  assign rd_serve = rd_pend_r && !wr_vld_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pend_r <= 1'b0;
      rd_out_r  <= 1'b0;
      rd_vld_r  <= 1'b0;
      rd_addr_r <= '0;
    end else begin
      rd_out_r <= rd_serve;
      rd_vld_r <= rd_out_r;
      if (i_cap_rd) begin
        rd_pend_r <= 1'b1;
        rd_addr_r <= i_cap_addr;
      end else if (rd_serve) begin
        rd_pend_r <= 1'b0;
      end
    end
  end

  // Register the read data
  // This gate ignores i_en so that host reads are answered in idle mode.
  hd_clock_gate u_gate_read (
      .i_clk    (i_clk),
      .i_en     (rd_out_r | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_read)
  );

  always_ff @(posedge clk_read) begin
    rd_data_r <= ram_rdata;
  end

  // Capture RAM
  assign ram_ce   = wr_vld_r | rd_serve;
  assign ram_addr = wr_vld_r ? wr_addr_r : rd_addr_r;

  hd_ram_sp #(
      .DEPTH(CAP_DEPTH),
      .WIDTH(CAP_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_ce   (ram_ce),
      .i_we   (wr_vld_r),
      .i_addr (ram_addr),
      .i_wdata(wr_word_r),
      .o_rdata(ram_rdata)
  );

  assign o_cap_rdata     = rd_data_r;
  assign o_cap_rvalid    = rd_vld_r;
  assign o_cap_busy      = cap_active_r | snap_busy_r;
  assign o_snap_hold     = snap_hold_r;
  assign o_capture_done  = cap_done_r;
  assign o_snapshot_done = snap_done_r;

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cap_take && snap_take));

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_rd |-> !rd_pend_r);

  a_read_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pend_r && $past(
      rd_pend_r
  ) |-> rd_serve);

  a_hold_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
      snap_hold_r
  ) |-> $past(
      snap_slot_r
  ) == SNAP_SLOT_W'(SNAP_SLOTS - 1));

  a_hold_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap_hold_r |-> snap_busy_r);

  a_done_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(cap_done_r && snap_done_r));

endmodule
