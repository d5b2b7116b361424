// Decision-feedback section

module hd_dfe
  import hd_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_test_en,
    input  logic                                    i_en,
    input  cfg_dfe_t                                i_cfg,
    input  order_t                                  i_order,
    input  logic      [          3:0]               i_leak_shift,
    input  logic      [          5:0]               i_decim_m1,
    input  logic                                    i_slot_start,
    input  logic                                    i_slot_valid,
    input  logic      [          1:0]               i_slot_phase,
    input  symcnt_t                                 i_slot_count,
    input  eq_mode_e                                i_mode,
    input  logic                                    i_track,
    input  logic                                    i_restart,
    input  logic                                    i_snap_hold,
    input  logic                                    i_valid,
    input  cplx_t     [     NPOL-1:0]               i_r,
    input  meta_t                                   i_meta,
    output logic                                    o_valid,
    output cplx_t     [     NPOL-1:0]               o_z,
    output meta_t                                   o_meta,
    output logic      [     NPOL-1:0]               o_on,
    input  logic                                    i_tap_we,
    input  logic                                    i_tap_pol,
    input  logic      [DFE_IDX_W-1:0]               i_tap_idx,
    input  ctap_t                                   i_tap_wdata,
    output ctap_t                                   o_tap_rdata,
    output ctap_t     [     NPOL-1:0][DFE_TAPS-1:0] o_taps,
    output dfe_mode_e [     NPOL-1:0]               o_mode,
    output logic      [     NPOL-1:0]               o_fallback,
    output logic      [     NPOL-1:0][         3:0] o_trips,
    output logic      [     NPOL-1:0]               o_guard_trip,
    output logic      [     NPOL-1:0]               o_guard_loss,
    output logic      [     NPOL-1:0]               o_sat,
    output logic      [     NPOL-1:0]               o_sat_tap
);

  localparam int SLOT_CYCLES = 4;
  localparam int STAGES = DFE_LATENCY;
  localparam int SUM_STAGE = STAGES - 1;
  localparam int QUEUE_W = 3;
  localparam int QUEUE_DEPTH = 1 << QUEUE_W;
  localparam int BLANK_W = $clog2(D_DFE + 1);

  function automatic order_t limit_order(input order_t order);
    return (order > order_t'(MAX_ORDER_CODE)) ? order_t'(MAX_ORDER_CODE) : order;
  endfunction

  // Active configuration, loaded at a tagged symbol
  logic load_cfg;
  cfg_dfe_t cfg_act_r;
  order_t order_act_r;
  logic [3:0] leak_act_r;
  logic [5:0] decim_act_r;
  cfg_dfe_t cfg_sel;
  order_t order_sel;
  logic [3:0] leak_sel;
  logic [5:0] decim_sel;
  logic clk_cfg;

  assign load_cfg  = i_valid & i_meta.tag;
  assign cfg_sel   = load_cfg ? i_cfg : cfg_act_r;
  assign order_sel = load_cfg ? limit_order(i_order) : order_act_r;
  assign leak_sel  = load_cfg ? i_leak_shift : leak_act_r;
  assign decim_sel = load_cfg ? i_decim_m1 : decim_act_r;

  hd_clock_gate u_gate_cfg (
      .i_clk    (i_clk),
      .i_en     ((i_en & load_cfg) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_cfg)
  );

  always_ff @(posedge clk_cfg) begin
    if (!i_rst_n || load_cfg) begin
      cfg_act_r   <= i_cfg;
      order_act_r <= limit_order(i_order);
      leak_act_r  <= i_leak_shift;
      decim_act_r <= i_decim_m1;
    end
  end

  // Slot inputs, kept by count until the symbol reaches the section
  typedef struct packed {
    eq_mode_e mode;
    logic track;
    logic snap_hold;
    logic restart;
  } slot_t;

  slot_t [QUEUE_DEPTH-1:0] slot_q_r;
  logic restart_r;
  logic slot_write;
  logic clk_slot;

  assign slot_write = i_slot_valid & (i_slot_phase == 2'd1);

  hd_clock_gate u_gate_slot (
      .i_clk    (i_clk),
      .i_en     ((i_en & (i_slot_start | slot_write)) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_slot)
  );

  always_ff @(posedge clk_slot) begin
    if (!i_rst_n) begin
      restart_r <= 1'b0;
      slot_q_r  <= '0;
    end else begin
      if (i_slot_start) begin
        restart_r <= i_restart;
      end
      if (slot_write) begin
        slot_q_r[i_slot_count[QUEUE_W-1:0]] <= '{
            mode: i_mode,
            track: i_track,
            snap_hold: i_snap_hold,
            restart: restart_r
        };
      end
    end
  end

  // Count of the next symbol, so that its queue entries are read from registers
  logic [DFE_HIST_W-1:0] count_r;
  logic clk_next;

  hd_clock_gate u_gate_next (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_next)
  );

  always_ff @(posedge clk_next) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= i_meta.count[DFE_HIST_W-1:0] + DFE_HIST_W'(1);
    end
  end

  // Scheduled mode of the symbol
  slot_t slot_0;
  dfe_mode_e sched_0;

  assign slot_0 = slot_q_r[count_r[QUEUE_W-1:0]];

  function automatic dfe_mode_e mode_class(input logic [1:0] code);
    return (code >= 2'd2) ? DFE_HARD : dfe_mode_e'(code);
  endfunction

  always_comb begin
    if (slot_0.track) begin
      sched_0 = mode_class(cfg_sel.mode_track);
    end else begin
      case (slot_0.mode)
        EQ_HOLD: sched_0 = mode_class(cfg_sel.mode_hold);
        EQ_CMA:  sched_0 = mode_class(cfg_sel.mode_cma);
        EQ_SAG:  sched_0 = mode_class(cfg_sel.mode_sag);
        EQ_DD:   sched_0 = mode_class(cfg_sel.mode_dd);
        default: sched_0 = DFE_OFF;
      endcase
    end
  end

  // Blanking and decimation of the update after the symbol
  logic [BLANK_W-1:0] blank_r;
  logic [5:0] decim_r;
  logic blanked_0;
  logic update_0;
  logic clk_count;

  assign blanked_0 = blank_r != '0;
  assign update_0  = ~blanked_0 & (decim_r == '0) & ~slot_0.snap_hold;

  hd_clock_gate u_gate_count (
      .i_clk    (i_clk),
      .i_en     ((i_en & i_valid) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_count)
  );

  always_ff @(posedge clk_count) begin
    if (!i_rst_n) begin
      blank_r <= BLANK_W'(D_DFE);
      decim_r <= '0;
    end else if (slot_0.restart) begin
      blank_r <= BLANK_W'(D_DFE);
      decim_r <= '0;
    end else if (blanked_0) begin
      blank_r <= blank_r - BLANK_W'(1);
      decim_r <= '0;
    end else begin
      decim_r <= (decim_r >= decim_sel) ? '0 : decim_r + 6'd1;
    end
  end

  // Symbol carry
  // The settings that only SOFT and HARD read take their own pipe, which an OFF symbol leaves
  // stopped. Every stage reads them as zero for an OFF symbol.
  typedef struct packed {
    logic [DFE_HIST_W-1:0] count;
    logic track;
    logic restart;
    dfe_mode_e sched;
    logic guard_en;
    logic [3:0] guard_loss;
  } head_t;

  typedef struct packed {
    meta_t meta;
    head_t head;
    cplx_t [NPOL-1:0] r;
  } carry_t;

  typedef struct packed {
    order_t order;
    logic [3:0] leak_shift;
    logic hold;
    cfg_dfe_t cfg;
  } setting_t;

  function automatic dfe_sym_t join_sym(input head_t head, input setting_t setting);
    dfe_sym_t sym;
    sym = '0;
    if (head.sched != DFE_OFF) begin
      sym.order = setting.order;
      sym.leak_shift = setting.leak_shift;
      sym.hold = setting.hold;
      sym.cfg = setting.cfg;
    end
    sym.count = head.count;
    sym.track = head.track;
    sym.restart = head.restart;
    sym.sched = head.sched;
    sym.cfg.guard_en = head.guard_en;
    sym.cfg.guard_loss = head.guard_loss;
    return sym;
  endfunction

  dfe_sym_t sym_in;
  carry_t carry_in;
  setting_t setting_in;
  logic setting_valid;
  logic [STAGES:1] valid_r;
  logic [STAGES:1] setting_valid_r;
  logic [STAGES:1][$bits(carry_t)-1:0] carry_bits;
  logic [STAGES:1][$bits(setting_t)-1:0] setting_bits;
  logic [STAGES:1] clk_stage;
  logic [STAGES:1] clk_setting;
  carry_t [STAGES:1] carry;
  logic [STAGES:0] valid_all;
  dfe_sym_t [STAGES:0] sym_all;

  assign sym_in = '{
          count: count_r,
          order: order_sel,
          leak_shift: leak_sel,
          hold: slot_0.mode == EQ_HOLD,
          track: slot_0.track,
          restart: slot_0.restart,
          sched: sched_0,
          cfg: cfg_sel
      };

  assign carry_in = '{
          meta: i_meta,
          head: '{
              count: sym_in.count,
              track: sym_in.track,
              restart: sym_in.restart,
              sched: sym_in.sched,
              guard_en: sym_in.cfg.guard_en,
              guard_loss: sym_in.cfg.guard_loss
          },
          r: i_r
      };

  assign setting_in = '{
          order: sym_in.order,
          leak_shift: sym_in.leak_shift,
          hold: sym_in.hold,
          cfg: sym_in.cfg
      };

  assign setting_valid = i_valid & (sched_0 != DFE_OFF);

  hd_pipe #(
      .WIDTH ($bits(carry_t)),
      .STAGES(STAGES)
  ) u_pipe (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (i_valid),
      .i_data   (carry_in),
      .o_valid  (valid_r),
      .o_data   (carry_bits),
      .o_clk    (clk_stage)
  );

  hd_pipe #(
      .WIDTH ($bits(setting_t)),
      .STAGES(STAGES)
  ) u_pipe_setting (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_test_en(i_test_en),
      .i_en     (i_en),
      .i_valid  (setting_valid),
      .i_data   (setting_in),
      .o_valid  (setting_valid_r),
      .o_data   (setting_bits),
      .o_clk    (clk_setting)
  );

  assign valid_all[0] = i_valid;
  assign sym_all[0]   = sym_in;

  for (genvar s = 1; s <= STAGES; s++) begin : g_carry
    assign carry[s]     = carry_t'(carry_bits[s]);
    assign valid_all[s] = valid_r[s];
    assign sym_all[s]   = join_sym(carry[s].head, setting_t'(setting_bits[s]));
  end

  // Sections
  logic [NPOL-1:0] tap_written;

  for (genvar p = 0; p < NPOL; p++) begin : g_pol
    logic start;
    logic [DFE_LEN_W-1:0] start_len;
    logic [DFE_HIST_W-1:0] start_base;
    dfe_fb_t [DFE_HIST-1:0] hist;
    dfe_sum_t [1:0] sum;
    logic sum_done;
    logic err_active;
    logic err_soft;
    step_t err_step;
    logic [DFE_LEN_W-1:0] err_len;
    cplx_t dec;
    logic clamp;
    logic rd_active;
    eps_t rd_eps;
    logic rd_clip;
    logic [DFE_LEN_W-1:0] rd_len;
    logic fallback;
    logic apply;
    logic sat_z;

    hd_dfe_loop #(
        .STAGES(STAGES)
    ) u_loop (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_test_en   (i_test_en),
        .i_en        (i_en),
        .i_valid     (valid_all),
        .i_sym       (sym_all),
        .i_r         (carry[SUM_STAGE].r[p]),
        .i_sum       (sum),
        .i_b1        (o_taps[p][0]),
        .i_fallback  (fallback),
        .o_z         (o_z[p]),
        .o_sat       (sat_z),
        .o_on        (o_on[p]),
        .o_mode      (o_mode[p]),
        .o_start     (start),
        .o_start_len (start_len),
        .o_start_base(start_base),
        .o_hist      (hist),
        .o_err_active(err_active),
        .o_err_soft  (err_soft),
        .o_err_step  (err_step),
        .o_err_len   (err_len),
        .o_dec       (dec),
        .o_clamp     (clamp)
    );

    hd_dfe_sum u_sum (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_test_en(i_test_en),
        .i_en     (i_en),
        .i_start  (start),
        .i_len    (start_len),
        .i_base   (start_base),
        .i_taps   (o_taps[p]),
        .i_hist   (hist),
        .o_done   (sum_done),
        .o_sum    (sum)
    );

    hd_dfe_err #(
        .QUEUE_W(QUEUE_W),
        .LEN_W  (DFE_LEN_W)
    ) u_err (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_test_en  (i_test_en),
        .i_en       (i_en),
        .i_valid    (valid_all[STAGES]),
        .i_active   (err_active),
        .i_soft     (err_soft),
        .i_order    (sym_all[STAGES].order),
        .i_step     (err_step),
        .i_len      (err_len),
        .i_index    (sym_all[STAGES].count[QUEUE_W-1:0]),
        .i_z        (o_z[p]),
        .i_dec      (dec),
        .i_rd_index (QUEUE_W'(count_r[QUEUE_W-1:0] - QUEUE_W'(D_DFE))),
        .o_rd_active(rd_active),
        .o_rd_eps   (rd_eps),
        .o_rd_clip  (rd_clip),
        .o_rd_len   (rd_len)
    );

    assign apply = update_0 & rd_active & ~cfg_sel.freeze[p];

    hd_dfe_store u_store (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_test_en   (i_test_en),
        .i_en        (i_en),
        .i_valid     (i_valid),
        .i_apply     (apply),
        .i_zero      (slot_0.restart),
        .i_leak_shift(leak_sel),
        .i_eps       (rd_eps),
        .i_clip      (rd_clip),
        .i_len       (rd_len),
        .i_base      (count_r - DFE_HIST_W'(D_DFE)),
        .i_hist      (hist),
        .i_we        (i_tap_we & (int'(i_tap_pol) == p)),
        .i_idx       (i_tap_idx),
        .i_wdata     (i_tap_wdata),
        .o_taps      (o_taps[p]),
        .o_write     (tap_written[p]),
        .o_sat_tap   (o_sat_tap[p])
    );

    hd_dfe_guard u_guard (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_test_en   (i_test_en),
        .i_en        (i_en),
        .i_valid     (valid_all[STAGES]),
        .i_cfg       (sym_all[STAGES].cfg),
        .i_sched_hard(sym_all[STAGES].sched == DFE_HARD),
        .i_clamp     (clamp),
        .i_track     (sym_all[STAGES].track),
        .i_clear     (sym_all[STAGES].restart),
        .o_fallback  (fallback),
        .o_trips     (o_trips[p]),
        .o_trip      (o_guard_trip[p]),
        .o_loss      (o_guard_loss[p])
    );

    assign o_fallback[p] = fallback;
    assign o_sat[p] = sat_z & valid_r[STAGES];

`ifndef SYNTHESIS
    // The pre-sum of a symbol is complete before its output stage
    assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> ##[1:FOLD+4] sum_done)
    else $error("hd_dfe: pre-sum of pol %0d not complete", p);
`endif
  end

  // Host read of one tap
  // Reload the read register only when the address moves or a tap of either section was written
  // in the cycle before. It then holds the same value as a register loaded in every cycle, and a
  // read still works in idle mode, where no tap changes.
  ctap_t rdata_r;
  logic [DFE_IDX_W:0] read_addr;
  logic [DFE_IDX_W:0] read_addr_r;
  logic written_r;
  logic clk_read;

  assign read_addr = {i_tap_pol, i_tap_idx};

  always_ff @(posedge i_clk) begin
    read_addr_r <= read_addr;
    written_r   <= |tap_written;
  end

  hd_clock_gate u_gate_read (
      .i_clk    (i_clk),
      .i_en     (written_r | (read_addr != read_addr_r) | ~i_rst_n),
      .i_test_en(i_test_en),
      .o_clk    (clk_read)
  );

  always_ff @(posedge clk_read) begin
    rdata_r <= '0;
    for (int p = 0; p < NPOL; p++) begin
      if (int'(i_tap_pol) == p) begin
        rdata_r <= o_taps[p][i_tap_idx];
      end
    end
  end

  assign o_tap_rdata = rdata_r;
  assign o_valid = valid_r[STAGES];
  assign o_meta = carry[STAGES].meta;

  // Collect unused bits
  logic unused_bits;

  assign unused_bits = ^{i_slot_count[CNT_W-1:QUEUE_W], carry[STAGES].r, clk_stage, clk_setting,
                       setting_valid_r, i_meta.count};

`ifndef SYNTHESIS
  // Symbols keep a slot apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> valid_r[SLOT_CYCLES-1:1] == '0)
  else $error("hd_dfe: symbols closer than %0d cycles", SLOT_CYCLES);

  // Symbols are counted from 0 after a reset, one by one
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_meta.count[DFE_HIST_W-1:0] == count_r)
  else $error("hd_dfe: symbol count %0d out of sequence", i_meta.count);

  // Slot inputs come in their phases
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_restart |-> i_slot_start)
  else $error("hd_dfe: restart outside phase 0 of a slot");

  // Every mode field is a valid code and the blanking stays within D_DFE symbols
  assert property (@(posedge i_clk) disable iff (!i_rst_n) blank_r <= BLANK_W'(D_DFE))
  else $error("hd_dfe: blanking count out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> sched_0 != dfe_mode_e'(2'd3))
  else $error("hd_dfe: scheduled mode code 3");

  // Symbols leave in arrival order, a fixed number of cycles after they come
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##STAGES o_valid
                   && o_meta.count == $past(
      i_meta.count, STAGES
  ))
  else $error("hd_dfe: latency or order broken");
`endif

endmodule
