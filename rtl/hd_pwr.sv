// Clock enables, idle mode and bank trimming

module hd_pwr
  import hd_pkg::*;
(
    input  logic                                                            i_clk,
    input  logic                                                            i_rst_n,
    input  cfg_pwr_t                                                        i_cfg,
    input  logic                                                            i_idle,
    input  logic                                                            i_hs_strobe,
    input  logic                                                            i_hs_last,
    output logic                                                            o_src_open,
    input  logic                                                            i_slot_valid,
    input  logic     [             1:0]                                     i_slot_phase,
    input  logic     [TRIM_ALIGN_W-1:0]                                     i_slot_count_lsb,
    input  logic                                                            i_eq_valid,
    input  logic                                                            i_rot_valid,
    input  logic                                                            i_dfe_valid,
    input  logic                                                            i_dec_valid,
    input  logic                                                            i_err_valid,
    input  logic                                                            i_llr_valid,
    input  logic                                                            i_track,
    input  logic     [        NPOL-1:0][PWR_METRIC_W-1:0]                   i_mse,
    input  logic                                                            i_mse_valid,
    input  logic                                                            i_restart,
    input  logic     [  BANK_IDX_W-1:0]                                     i_restart_bank,
    input  logic     [       NPATH-1:0][       NBANK-1:0][PWR_METRIC_W-1:0] i_bank_energy,
    output logic                                                            o_en_front,
    output logic                                                            o_en_timing,
    output logic                                                            o_en_feq,
    output logic                                                            o_en_adapt,
    output logic                                                            o_en_carrier,
    output logic                                                            o_en_dfe,
    output logic                                                            o_en_slicer,
    output logic                                                            o_en_acq,
    output logic                                                            o_en_mon,
    output logic                                                            o_en_out,
    output logic     [       NPATH-1:0][       NBANK-1:0]                   o_bank_en,
    output logic     [       NPATH-1:0][       NBANK-1:0]                   o_trim
);

  // Idle sequencing
  pwr_state_e state_r;
  logic [PWR_CYCLE_W-1:0] cycle_r;
  logic unit_en_r;
  logic sample_en_r;
  logic src_open_r;
  logic pair_end;

  // Trimming
  logic [NPATH-1:0][NBANK-1:0] trim_r;
  logic [NPATH-1:0][NBANK-1:0] trim_eval;
  logic [NPATH-1:0][1:0][3:0] hold_r;
  logic [NPATH-1:0][1:0][3:0] hold_eval;
  logic [NPATH-1:0][1:0] fresh_r;
  logic [NPATH-1:0][1:0] fresh_eval;
  logic [NPATH-1:0][1:0][PWR_METRIC_W-1:0] edge_base_r;
  logic [NPATH-1:0][1:0][PWR_METRIC_W-1:0] edge_base_eval;
  logic [PWR_METRIC_W-1:0] mse_max;
  logic [PWR_METRIC_W-1:0] mse_base_r;
  logic [PWR_METRIC_W:0] mse_restore_level;
  logic [PWR_METRIC_W:0] mse_trim_level;
  logic calm;
  logic [NPATH-1:0][NBANK-1:0] last_cut_r;
  logic [NPOL-1:0][PWR_METRIC_W-1:0] cut_mse_r;
  logic [NPOL-1:0] mse_risen;
  logic [1:0] cut_windows_r;
  logic pending_r;
  logic frozen_r;
  logic checked;
  logic undo;
  logic [NPATH-1:0][NBANK-1:0] cut_new;
  logic [BANK_IDX_W-1:0] ref_bank_r;
  logic window_r;
  logic restart_r;
  logic [RETRIM_W-1:0] retrim_r;
  logic [PROBE_W-1:0] probe_r;
  logic slot_end;
  logic decision;
  logic any_trim;
  logic mse_high;
  logic probe_hit;
  logic leave;
  logic restore;

  assign pair_end = i_hs_strobe & i_hs_last;

  // Step the idle sequence
  // Enables only change while no slot runs, because the units' valid chains are not gated.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= PWR_RUN;
      cycle_r     <= '0;
      unit_en_r   <= 1'b1;
      sample_en_r <= 1'b1;
      src_open_r  <= 1'b1;
    end else begin
      case (state_r)
        PWR_RUN: begin
          if (i_idle) begin
            state_r <= PWR_CLOSE;
          end
        end
        PWR_CLOSE: begin
          if (!i_idle) begin
            state_r <= PWR_RUN;
          end else if (pair_end) begin
            src_open_r <= 1'b0;
            cycle_r    <= '0;
            state_r    <= PWR_DRAIN;
          end
        end
        PWR_DRAIN: begin
          if (!i_idle) begin
            cycle_r <= '0;
            state_r <= PWR_WAKE;
          end else if (cycle_r == PWR_CYCLE_W'(PWR_DRAIN_CYCLES - 1)) begin
            unit_en_r <= 1'b0;
            state_r   <= PWR_STOP;
          end else begin
            cycle_r <= cycle_r + 1'b1;
          end
        end
        PWR_STOP: begin
          sample_en_r <= 1'b0;
          state_r     <= PWR_IDLE;
        end
        PWR_IDLE: begin
          if (!i_idle) begin
            sample_en_r <= 1'b1;
            state_r     <= PWR_START;
          end
        end
        PWR_START: begin
          unit_en_r <= 1'b1;
          cycle_r   <= '0;
          state_r   <= PWR_WAKE;
        end
        PWR_WAKE: begin
          if (cycle_r != PWR_CYCLE_W'(PWR_WAKE_CYCLES - 1)) begin
            cycle_r <= cycle_r + 1'b1;
          end else if (pair_end) begin
            src_open_r <= 1'b1;
            state_r    <= PWR_RUN;
          end
        end
        default: begin
          state_r <= PWR_RUN;
        end
      endcase
    end
  end

  // Decision and restore points
  assign slot_end = i_slot_valid && (i_slot_phase == 2'd3);
  assign decision = slot_end && (i_slot_count_lsb == TRIM_DECISION_SLOT);
  assign any_trim = |trim_r;

  // Compare the MSE with the level at the first trim
  always_comb begin
    mse_max = '0;
    for (int p = 0; p < NPOL; p++) begin
      if (i_mse[p] > mse_max) begin
        mse_max = i_mse[p];
      end
    end
  end

  assign mse_restore_level = {1'b0, mse_base_r} + {1'b0, mse_base_r >> i_cfg.trim_rise};
  assign mse_trim_level = {1'b0, mse_base_r} + {1'b0, mse_base_r >> ({1'b0, i_cfg.trim_rise} + 4'd1)};
  assign mse_high = (mse_max > i_cfg.release_mse) && ({1'b0, mse_max} > mse_restore_level);
  assign calm = (!any_trim || ({1'b0, mse_max} <= mse_trim_level)) && !pending_r && !frozen_r;

  // Take back the last cut when the MSE of either polarization two windows after it has risen over
  // its own undo level
  always_comb begin
    for (int p = 0; p < NPOL; p++) begin
      mse_risen[p] = {1'b0, i_mse[p]} >
          ({1'b0, cut_mse_r[p]} + {1'b0, cut_mse_r[p] >> ({1'b0, i_cfg.trim_rise} + 4'd3)});
    end
  end

  assign checked = pending_r && (cut_windows_r == 2'd2);
  assign undo = checked && (|mse_risen);
  assign cut_new = trim_eval & ~trim_r;

  assign probe_hit = any_trim && (i_cfg.probe_interval != '0) &&
      ((probe_r + 1'b1) == i_cfg.probe_interval);
  assign leave = any_trim && (!i_track || !i_cfg.trim_en);
  assign restore = slot_end && (restart_r || probe_hit || leave ||
                                (decision && window_r && any_trim && mse_high));

  // Step each end of each path by its edge bank
  // The edge bank is the outermost bank still on. Below TRIM_THRESH for TRIM_HOLD decisions it is
  // trimmed with the low banks inside it, at most TRIM_STEP of them. When its energy has risen by
  // the TRIM_RISE share and RESTORE_THRESH over its value as a new edge, the bank outside comes back.
  always_comb begin
    for (int q = 0; q < NPATH; q++) begin
      logic direct;
      logic [NBANK-1:0] low;
      logic [NBANK-1:0] go;
      logic [1:0][NBANK-1:0] edge_hot;
      logic [1:0][NBANK-1:0] run_in;
      logic [1:0][NBANK-1:0] cut_in;
      logic [1:0][NBANK-1:0] outside;
      logic [NBANK-1:0] grow;
      logic [NBANK-1:0] cut;
      logic run;

      direct = (q == 0) || (q == NPATH - 1);
      for (int b = 0; b < NBANK; b++) begin
        low[b] = (i_bank_energy[q][b] < i_cfg.trim_thresh) &&
            !(direct && (ref_bank_r == BANK_IDX_W'(b)));
        go[b]  = trim_r[q][b] | low[b];
      end

      // Find the edge banks and the low runs behind them
      run = 1'b1;
      for (int b = 0; b < NBANK; b++) begin
        edge_hot[0][b] = run & ~trim_r[q][b];
        run = run & trim_r[q][b];
      end
      run = 1'b1;
      for (int b = NBANK - 1; b >= 0; b--) begin
        edge_hot[1][b] = run & ~trim_r[q][b];
        run = run & trim_r[q][b];
      end
      run = 1'b1;
      for (int b = 0; b < NBANK; b++) begin
        run = run & go[b];
        run_in[0][b] = run & ~trim_r[q][b];
      end
      run = 1'b1;
      for (int b = NBANK - 1; b >= 0; b--) begin
        run = run & go[b];
        run_in[1][b] = run & ~trim_r[q][b];
      end
      outside[0] = edge_hot[0] >> 1;
      outside[1] = edge_hot[1] << 1;

      // Limit each run to TRIM_STEP banks, zero for no limit
      cut_in = run_in;
      if (i_cfg.trim_step != '0) begin
        cut_in[0] = run_in[0] & ~(run_in[0] << i_cfg.trim_step);
        cut_in[1] = run_in[1] & ~(run_in[1] >> i_cfg.trim_step);
      end

      grow = '0;
      cut  = '0;
      for (int e = 0; e < 2; e++) begin
        logic [PWR_METRIC_W-1:0] energy;
        logic risen;
        logic grows;
        logic cuts;

        energy = '0;
        for (int b = 0; b < NBANK; b++) begin
          energy = energy | (i_bank_energy[q][b] & {PWR_METRIC_W{edge_hot[e][b]}});
        end
        risen = {2'b0, energy} >= ({2'b0, edge_base_r[q][e]} + {2'b0, edge_base_r[q][e] >> i_cfg.trim_rise} +
                                   {2'b0, i_cfg.restore_thresh});
        grows = !fresh_r[q][e] && (|outside[e]) && risen;
        cuts  = !grows && (|(edge_hot[e] & low)) && calm && ((hold_r[q][e] + 4'd1) >= i_cfg.trim_hold);

        hold_eval[q][e] = '0;
        if (!grows && (|(edge_hot[e] & low)) && calm && !cuts) begin
          hold_eval[q][e] = hold_r[q][e] + 4'd1;
        end
        fresh_eval[q][e] = !(|edge_hot[e]) || grows || cuts;
        edge_base_eval[q][e] = fresh_r[q][e] ? energy : edge_base_r[q][e];
        if (grows) begin
          grow = grow | outside[e];
        end
        if (cuts) begin
          cut = cut | cut_in[e];
        end
      end

      trim_eval[q] = (trim_r[q] | cut) & ~grow;
    end
  end

  // Trimming state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trim_r     <= '0;
      hold_r     <= '0;
      fresh_r    <= '1;
      mse_base_r <= '0;
      last_cut_r <= '0;
      cut_mse_r  <= '0;
      cut_windows_r <= '0;
      pending_r  <= 1'b0;
      frozen_r   <= 1'b0;
      window_r   <= 1'b0;
      restart_r  <= 1'b0;
      retrim_r   <= '0;
      probe_r    <= '0;
      ref_bank_r <= i_restart_bank;
    end else begin
      if (i_restart) begin
        ref_bank_r <= i_restart_bank;
      end

      if (i_restart) begin
        restart_r <= 1'b1;
      end else if (slot_end) begin
        restart_r <= 1'b0;
      end

      if (i_mse_valid) begin
        window_r <= 1'b1;
      end else if (decision) begin
        window_r <= 1'b0;
      end

      if (i_mse_valid && pending_r && (cut_windows_r != 2'd2)) begin
        cut_windows_r <= cut_windows_r + 1'b1;
      end

      if (restore) begin
        trim_r        <= '0;
        hold_r        <= '0;
        fresh_r       <= '1;
        retrim_r      <= i_cfg.retrim_windows;
        probe_r       <= '0;
        pending_r     <= 1'b0;
        frozen_r      <= 1'b0;
        cut_windows_r <= '0;
      end else begin
        if (slot_end && any_trim && (probe_r != '1)) begin
          probe_r <= probe_r + 1'b1;
        end
        if (decision && window_r) begin
          if (retrim_r != '0) begin
            retrim_r <= retrim_r - 1'b1;
          end else if (undo) begin
            trim_r    <= trim_r & ~last_cut_r;
            hold_r    <= '0;
            fresh_r   <= '1;
            pending_r <= 1'b0;
            frozen_r  <= 1'b1;
          end else if (i_cfg.trim_en && i_track) begin
            trim_r  <= trim_eval;
            hold_r  <= hold_eval;
            fresh_r <= fresh_eval;
            if (!any_trim) begin
              mse_base_r <= mse_max;
            end
            if (|cut_new) begin
              last_cut_r    <= cut_new;
              cut_mse_r     <= i_mse;
              cut_windows_r <= '0;
              pending_r     <= 1'b1;
            end else if (checked) begin
              pending_r <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Keep the energy of each new edge bank
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !restore && decision && window_r && (retrim_r == '0) && !undo && i_cfg.trim_en &&
        i_track) begin
      edge_base_r <= edge_base_eval;
    end
  end

  // Drive the enables
  assign o_src_open   = src_open_r;
  assign o_en_front   = sample_en_r;
  assign o_en_timing  = sample_en_r;
  assign o_en_feq     = unit_en_r;
  assign o_en_adapt   = unit_en_r;
  assign o_en_carrier = unit_en_r;
  assign o_en_dfe     = unit_en_r;
  assign o_en_slicer  = unit_en_r;
  assign o_en_acq     = unit_en_r;
  assign o_en_mon     = unit_en_r;
  assign o_en_out     = unit_en_r;
  assign o_bank_en    = ~trim_r;
  assign o_trim       = trim_r;

  a_no_symbol_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_hs_strobe && src_open_r) || i_eq_valid || i_rot_valid || i_dfe_valid || i_dec_valid ||
       i_err_valid || i_llr_valid) |-> unit_en_r);

  a_enable_between_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $changed(unit_en_r) |-> !i_slot_valid || $past(!i_rst_n));

  a_source_at_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $changed(src_open_r) |-> $past(pair_end || !i_rst_n));

  a_source_closed_gated :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !unit_en_r |-> !src_open_r);

  a_sample_stops_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sample_en_r |-> !unit_en_r);

  a_sample_stops_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $fell(sample_en_r) |-> $past(!unit_en_r));

  a_sample_starts_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(unit_en_r) |-> $past(sample_en_r) || $past(!i_rst_n));

  a_enables_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> unit_en_r && sample_en_r && src_open_r);

  a_trim_at_slot_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $changed(trim_r) |-> $past(slot_end || !i_rst_n));

  for (genvar q = 0; q < NPATH; q++) begin : g_check
    logic [NBANK-1:0] outer;

    // Rebuild the trimmed runs from the ends
    always_comb begin
      logic run;
      run = 1'b1;
      for (int b = 0; b < NBANK; b++) begin
        run = run & trim_r[q][b];
        outer[b] = run;
      end
      run = 1'b1;
      for (int b = NBANK - 1; b >= 0; b--) begin
        run = run & trim_r[q][b];
        outer[b] = outer[b] | run;
      end
    end

    a_trim_from_ends :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) trim_r[q] == outer);

    if ((q == 0) || (q == NPATH - 1)) begin : g_direct
      a_reference_kept :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !restart_r |-> !trim_r[q][ref_bank_r]);
    end
  end

endmodule
