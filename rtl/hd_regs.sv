// Register block

module hd_regs
  import hd_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_psel,
    input  logic                       i_penable,
    input  logic                       i_pwrite,
    input  logic      [APB_ADDR_W-1:0] i_paddr,
    input  logic      [          31:0] i_pwdata,
    input  logic      [           3:0] i_pstrb,
    input  logic      [           2:0] i_pprot,
    output logic                       o_pready,
    output logic      [          31:0] o_prdata,
    output logic                       o_pslverr,
    output logic                       o_irq,
    output logic                       o_dp_rst_n,
    output logic                       o_srst,
    output logic                       o_idle,
    output logic                       o_run,
    output cfg_t                       o_cfg,
    input  logic                       i_slot_start,
    input  logic                       i_slot_valid,
    input  logic      [           1:0] i_slot_phase,
    input  symcnt_t                    i_slot_count,
    output logic                       o_commit_arm,
    input  logic                       i_tag_done,
    output logic                       o_restart,
    output logic                       o_capture,
    output logic                       o_snapshot,
    input  status_t                    i_status,
    input  hw_event_t                  i_hw_event,
    input  logic      [      NSAT-1:0] i_sat,
    output logic                       o_tap_we,
    output logic                       o_dfe_tap_we,
    output logic      [TAP_PATH_W-1:0] o_tap_path,
    output logic      [ TAP_IDX_W-1:0] o_tap_idx,
    output ctap_t                      o_tap_wdata,
    input  ctap_t                      i_tap_rdata,
    input  ctap_t                      i_dfe_tap_rdata,
    output logic                       o_cap_rd,
    output logic      [CAP_ADDR_W-1:0] o_cap_addr,
    input  logic      [CAP_WORD_W-1:0] i_cap_rdata,
    input  logic                       i_cap_rvalid
);

  localparam logic [APB_ADDR_W-1:0] SAT_BLOCK_END = REG_SAT_COUNT + 12'(4 * NSAT);
  localparam int SAT_INDEX_W = $clog2(NSAT);
  localparam int CAP_HIGH_W = CAP_WORD_W - 32;

  // APB phases
  logic ready_r;
  logic cap_wait;
  logic tap_wait;
  logic decide;
  logic access;
  logic [APB_ADDR_W-1:0] offset;
  logic [31:0] wmask;
  logic [31:0] wbits;

  assign o_pready = ready_r & ~cap_wait & ~tap_wait & i_rst_n;
  assign decide = i_psel & (~i_penable | ~ready_r) & i_rst_n;
  assign access = i_psel & i_penable & o_pready;
  assign offset = {i_paddr[APB_ADDR_W-1:2], 2'b00};
  assign wmask = {{8{i_pstrb[3]}}, {8{i_pstrb[2]}}, {8{i_pstrb[1]}}, {8{i_pstrb[0]}}};
  assign wbits = i_pwdata & wmask;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= 1'b1;
    end
  end

  // Write strobes of the access phase
  logic [31:0] rdata_r;
  logic error_r;
  logic write;

  assign write = access & i_pwrite & ~error_r;

  // Decode the written register in the setup phase. The address holds into the access phase,
  // so the write strobes there come from flops and not from the address comparators.
  logic ctrl_select_r;
  logic commit_select_r;
  logic count_select_r;
  logic irq_status_select_r;
  logic irq_enable_select_r;
  logic cap_addr_select_r;
  logic cap_high_select_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_select_r <= 1'b0;
      commit_select_r <= 1'b0;
      count_select_r <= 1'b0;
      irq_status_select_r <= 1'b0;
      irq_enable_select_r <= 1'b0;
      cap_addr_select_r <= 1'b0;
      cap_high_select_r <= 1'b0;
    end else if (decide) begin
      ctrl_select_r <= (offset == REG_CTRL);
      commit_select_r <= (offset == REG_COMMIT);
      count_select_r <= (offset == REG_COMMIT_COUNT);
      irq_status_select_r <= (offset == REG_IRQ_STATUS);
      irq_enable_select_r <= (offset == REG_IRQ_ENABLE);
      cap_addr_select_r <= (offset == REG_CAP_ADDR);
      cap_high_select_r <= (offset == REG_CAP_DATA_HI);
    end
  end

  // Shadow and committed configuration
  logic shadow_hit;
  logic [31:0] shadow_rdata;
  logic commit_apply;
  cfg_t committed_main;
  cfg_t committed;

  hd_regs_config u_config (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_decide(decide),
      .i_addr  (offset),
      .i_write (write),
      .i_wdata (i_pwdata),
      .i_wstrb (i_pstrb),
      .i_apply (commit_apply),
      .o_hit   (shadow_hit),
      .o_rdata (shadow_rdata),
      .o_cfg   (committed_main)
  );

  // Decision-feedback registers, committed with the same commit
  logic dfe_hit;
  logic [31:0] dfe_rdata;
  cfg_dfe_t committed_dfe;

  hd_regs_dfe u_dfe (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_decide(decide),
      .i_addr  (offset),
      .i_write (write),
      .i_wdata (i_pwdata),
      .i_wstrb (i_pstrb),
      .i_apply (commit_apply),
      .o_hit   (dfe_hit),
      .o_rdata (dfe_rdata),
      .o_cfg   (committed_dfe)
  );

  always_comb begin
    committed = committed_main;
    committed.dfe = committed_dfe;
  end

  assign o_cfg = committed;

  // Saturation counters
  logic sat_hit;
  logic sat_read;
  logic [SAT_INDEX_W-1:0] sat_index;
  logic [NSAT-1:0] sat_clear;
  logic [CNT_W-1:0] sat_count;
  logic [NSAT-1:0] sat_nonzero;

  assign sat_hit   = (offset >= REG_SAT_COUNT) && (offset < SAT_BLOCK_END);
  assign sat_index = offset[2+:SAT_INDEX_W];

  // Steer the shared counter multiplexer with the top address bits only, which arrive early
  assign sat_read  = i_psel & (~i_penable | ~ready_r) & (offset[APB_ADDR_W-1-:2] == 2'b01);

  // Register the clear decode in the setup phase and clear in the access phase. A counter
  // write always completes in the cycle after its setup phase, so the clear and an event of the
  // access phase still meet as before, while the APB address reaches only a few flops.
  logic sat_clear_r;
  logic [SAT_INDEX_W-1:0] sat_clear_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_clear_r <= 1'b0;
      sat_clear_index_r <= '0;
    end else begin
      sat_clear_r <= decide & i_pwrite & sat_hit & (i_pstrb != '0);
      sat_clear_index_r <= sat_index;
    end
  end

  always_comb begin
    sat_clear = '0;
    if (sat_clear_r && !error_r) begin
      sat_clear[sat_clear_index_r] = 1'b1;
    end
  end

  hd_regs_sat u_sat (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_event  (i_sat),
      .i_clear  (sat_clear),
      .i_read   (sat_read),
      .i_index  (sat_index),
      .o_count  (sat_count),
      .o_nonzero(sat_nonzero)
  );

  // Control actions
  logic running;
  logic idle;
  logic restart_pending;
  logic capture_pending;
  logic snapshot_pending;
  logic srst_request;
  logic srst_nxt;
  logic srst;
  symcnt_t action_count;

  hd_regs_ctrl u_ctrl (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_write           (write && ctrl_select_r),
      .i_wdata           (i_pwdata),
      .i_wmask           (wmask),
      .i_slot_start      (i_slot_start),
      .i_slot_count      (i_slot_count),
      .o_running         (running),
      .o_idle            (idle),
      .o_restart_pending (restart_pending),
      .o_capture_pending (capture_pending),
      .o_snapshot_pending(snapshot_pending),
      .o_srst_request    (srst_request),
      .o_srst_nxt        (srst_nxt),
      .o_srst            (srst),
      .o_restart         (o_restart),
      .o_capture         (o_capture),
      .o_snapshot        (o_snapshot),
      .o_action_count    (action_count)
  );

  assign o_srst = srst;
  assign o_dp_rst_n = i_rst_n & ~srst;
  assign o_idle = idle;
  assign o_run = running;

  // Commit
  logic commit_done;
  logic commit_late;
  logic commit_pending;
  logic [31:0] commit_word;
  symcnt_t commit_count;
  symcnt_t commit_done_count;

  hd_regs_commit u_commit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_commit_write(write && commit_select_r),
      .i_count_write (write && count_select_r),
      .i_wdata       (i_pwdata),
      .i_wmask       (wmask),
      .i_slot_start  (i_slot_start),
      .i_slot_valid  (i_slot_valid),
      .i_slot_phase  (i_slot_phase),
      .i_slot_count  (i_slot_count),
      .i_tag_done    (i_tag_done),
      .i_srst        (srst),
      .i_srst_request(srst_request),
      .i_srst_nxt    (srst_nxt),
      .o_apply       (commit_apply),
      .o_arm         (o_commit_arm),
      .o_done        (commit_done),
      .o_late        (commit_late),
      .o_pending     (commit_pending),
      .o_word        (commit_word),
      .o_count       (commit_count),
      .o_done_count  (commit_done_count)
  );

  // Interrupts
  logic [1:0] lock;
  logic [NIRQ-1:0] irq_status;
  logic [NIRQ-1:0] irq_enable;

  assign lock = (NPOL > 1) ? i_status.lock : {1'b0, i_status.lock[POL_H]};

  hd_regs_irq u_irq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_status_write(write && irq_status_select_r),
      .i_enable_write(write && irq_enable_select_r),
      .i_wdata       (i_pwdata),
      .i_wmask       (wmask),
      .i_sat         (i_sat),
      .i_commit_done (commit_done),
      .i_commit_late (commit_late),
      .i_lock        (lock),
      .i_hw_event    (i_hw_event),
      .o_status      (irq_status),
      .o_enable      (irq_enable),
      .o_irq         (o_irq)
  );

  // Tap window
  logic error;
  logic tap_refused;
  logic [31:0] tap_addr_word;
  logic [BANK_IDX_W-1:0] tap_bank;
  logic [TAP_PATH_W-1:0] tap_path;
  tap_t tap_hold_im;
  logic tap_fetch;
  ctap_t tap_rdata;

  // Take the feedback taps from the section and the others from the tap store
  assign tap_rdata = tap_path[TAP_PATH_W-1] ? i_dfe_tap_rdata : i_tap_rdata;

  // Fetch the addressed tap in the setup phase of a TAP_DATA_I read
  assign tap_fetch = decide & ~i_pwrite & ~error & (offset == REG_TAP_DATA_I);

  hd_regs_tap u_tap (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_decide      (decide),
      .i_access      (access),
      .i_write       (write),
      .i_pwrite      (i_pwrite),
      .i_pstrb       (i_pstrb),
      .i_offset      (offset),
      .i_wdata       (i_pwdata),
      .i_wmask       (wmask),
      .i_error       (error),
      .i_error_r     (error_r),
      .i_running     (running),
      .i_srst        (srst),
      .i_freeze      (committed.adapt.freeze),
      .i_dfe_freeze  (committed.dfe.freeze),
      .i_fetch       (tap_fetch),
      .o_wait        (tap_wait),
      .o_refused     (tap_refused),
      .o_addr_word   (tap_addr_word),
      .o_bank        (tap_bank),
      .o_path        (tap_path),
      .o_hold_im     (tap_hold_im),
      .o_tap_we      (o_tap_we),
      .o_dfe_tap_we  (o_dfe_tap_we),
      .o_tap_path    (o_tap_path),
      .o_tap_idx     (o_tap_idx),
      .o_tap_wdata   (o_tap_wdata),
      .i_tap_rdata_im(tap_rdata.im)
  );

  // Capture window
  logic cap_fetch;
  logic [31:0] cap_addr_word;
  logic [CAP_HIGH_W-1:0] cap_hold_hi;

  // Start a capture word fetch in the setup phase of a CAP_DATA_LO read
  assign cap_fetch = decide & ~i_pwrite & ~error & (offset == REG_CAP_DATA_LO);

  hd_regs_cap u_cap (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_addr_write(write && cap_addr_select_r),
      .i_wdata     (i_pwdata),
      .i_wmask     (wmask),
      .i_advance   (access && !i_pwrite && !error_r && cap_high_select_r),
      .i_fetch     (cap_fetch),
      .o_wait      (cap_wait),
      .o_addr_word (cap_addr_word),
      .o_hold_hi   (cap_hold_hi),
      .o_cap_rd    (o_cap_rd),
      .o_cap_addr  (o_cap_addr),
      .i_cap_rdata (i_cap_rdata),
      .i_cap_rvalid(i_cap_rvalid)
  );

  // Address decode and read data
  logic [31:0] read_data;

  hd_regs_map u_map (
      .i_offset          (offset),
      .i_pwrite          (i_pwrite),
      .i_status          (i_status),
      .i_lock            (lock),
      .i_running         (running),
      .i_idle            (idle),
      .i_srst            (srst),
      .i_restart_pending (restart_pending),
      .i_capture_pending (capture_pending),
      .i_snapshot_pending(snapshot_pending),
      .i_action_count    (action_count),
      .i_slot_count      (i_slot_count),
      .i_commit_word     (commit_word),
      .i_commit_count    (commit_count),
      .i_commit_done     (commit_done_count),
      .i_commit_pending  (commit_pending),
      .i_irq_status      (irq_status),
      .i_irq_enable      (irq_enable),
      .i_sat_nonzero     (sat_nonzero),
      .i_sat_hit         (sat_hit),
      .i_sat_count       (sat_count),
      .i_shadow_hit      (shadow_hit),
      .i_shadow_rdata    (shadow_rdata),
      .i_dfe_hit         (dfe_hit),
      .i_dfe_rdata       (dfe_rdata),
      .i_tap_addr_word   (tap_addr_word),
      .i_tap_bank        (tap_bank),
      .i_tap_path        (tap_path),
      .i_tap_hold_im     (tap_hold_im),
      .i_tap_refused     (tap_refused),
      .i_cap_addr_word   (cap_addr_word),
      .i_cap_hold_hi     (cap_hold_hi),
      .o_rdata           (read_data),
      .o_error           (error)
  );

  // Register the response in the setup phase
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rdata_r <= '0;
      error_r <= 1'b0;
    end else if (decide) begin
      rdata_r <= (i_pwrite || error) ? '0 : read_data;
      error_r <= error;
    end else if (i_cap_rvalid) begin
      rdata_r <= i_cap_rdata[31:0];
    end else if (tap_wait) begin
      rdata_r <= 32'(tap_rdata.re);
    end
  end

  assign o_prdata  = rdata_r;
  assign o_pslverr = error_r & access;

  // Inputs read only in part
  logic unused;
  assign unused = ^{i_pprot, i_paddr[1:0], wbits};

`ifndef SYNTHESIS
  // Setup phase of the previous cycle
  logic setup_prev_r;
  logic [APB_ADDR_W-1:0] paddr_prev_r;
  logic pwrite_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_prev_r <= 1'b0;
    end else begin
      setup_prev_r <= i_psel && !i_penable;
    end
    paddr_prev_r  <= i_paddr;
    pwrite_prev_r <= i_pwrite;
  end

  a_pready_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);

  a_dp_reset_hard :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_dp_rst_n);

  a_srst_dp_reset :
  assert property (@(posedge i_clk) o_srst |-> !o_dp_rst_n);

  a_pslverr_access :
  assert property (@(posedge i_clk) o_pslverr |-> (i_psel && i_penable && o_pready));

  a_apb_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    setup_prev_r |-> (i_psel && i_penable && i_paddr == paddr_prev_r && i_pwrite == pwrite_prev_r));

  a_sat_clear_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    sat_clear_r |-> access && i_pwrite && sat_hit && sat_index == sat_clear_index_r);

  a_write_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access |-> ctrl_select_r == (offset == REG_CTRL) && commit_select_r == (offset == REG_COMMIT)
               && count_select_r == (offset == REG_COMMIT_COUNT)
               && irq_status_select_r == (offset == REG_IRQ_STATUS)
               && irq_enable_select_r == (offset == REG_IRQ_ENABLE)
               && cap_addr_select_r == (offset == REG_CAP_ADDR)
               && cap_high_select_r == (offset == REG_CAP_DATA_HI));

  a_cap_rd_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_cap_rd |-> i_psel && i_penable && !i_pwrite && offset == REG_CAP_DATA_LO && cap_wait);

  // Nothing awaited from or written into the datapath while the software reset holds it
  a_srst_window_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    srst |-> !cap_fetch && !tap_fetch && !cap_wait && !tap_wait && !o_tap_we && !o_dfe_tap_we);

  a_srst_window_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    decide && srst && (i_pwrite ? offset == REG_TAP_DATA_Q
                                : offset inside {REG_CAP_DATA_LO, REG_CAP_DATA_HI, REG_TAP_DATA_I})
    |-> error);
`endif

endmodule
