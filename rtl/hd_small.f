+define+HD_SMALL
+incdir+rtl
rtl/hd_pkg.sv
rtl/hd_clock_gate.sv
rtl/hd_ram_sp.sv
rtl/hd_pipe.sv
rtl/hd_csa.sv
rtl/hd_booth.sv
rtl/hd_regs_shadow.sv
rtl/hd_regs_config.sv
rtl/hd_regs_dfe.sv
rtl/hd_regs_sat.sv
rtl/hd_regs_ctrl.sv
rtl/hd_regs_commit.sv
rtl/hd_regs_irq.sv
rtl/hd_regs_tap.sv
rtl/hd_regs_cap.sv
rtl/hd_regs_map.sv
rtl/hd_regs.sv
rtl/hd_pwr.sv
rtl/hd_front_mul.sv
rtl/hd_front_agc.sv
rtl/hd_front.sv
rtl/hd_timing_recip.sv
rtl/hd_timing_farrow.sv
rtl/hd_timing_loop.sv
rtl/hd_timing.sv
rtl/hd_feq_lane.sv
rtl/hd_feq_tree.sv
rtl/hd_feq.sv
rtl/hd_adapt_square.sv
rtl/hd_adapt_energy.sv
rtl/hd_adapt_reflect.sv
rtl/hd_adapt_cma.sv
rtl/hd_adapt_err.sv
rtl/hd_adapt_init.sv
rtl/hd_adapt_lane.sv
rtl/hd_adapt.sv
rtl/hd_sincos_rom.sv
rtl/hd_carrier_mul.sv
rtl/hd_carrier_fd.sv
rtl/hd_carrier_rot.sv
rtl/hd_carrier_err.sv
rtl/hd_carrier_derot.sv
rtl/hd_carrier_loop.sv
rtl/hd_carrier_slot.sv
rtl/hd_carrier_cfg.sv
rtl/hd_carrier_gate.sv
rtl/hd_carrier_fe_pol.sv
rtl/hd_carrier_fe_seq.sv
rtl/hd_carrier_fe.sv
rtl/hd_carrier.sv
rtl/hd_dfe_guard.sv
rtl/hd_dfe_err.sv
rtl/hd_dfe_store.sv
rtl/hd_dfe_sum.sv
rtl/hd_dfe_loop.sv
rtl/hd_dfe.sv
rtl/hd_slicer_mul.sv
rtl/hd_slicer_axis.sv
rtl/hd_slicer_llr.sv
rtl/hd_slicer.sv
rtl/hd_acq_mul.sv
rtl/hd_acq_terms.sv
rtl/hd_acq_avg.sv
rtl/hd_acq_cmp.sv
rtl/hd_acq_mse.sv
rtl/hd_acq_seq.sv
rtl/hd_acq.sv
rtl/hd_out.sv
rtl/hd_mon_log_rom.sv
rtl/hd_mon_mer.sv
rtl/hd_mon.sv
rtl/hd_top.sv
