+define+HD_SMALL
+incdir+rtl
rtl/hd_pkg.sv
rtl/hd_clock_gate.sv
rtl/hd_ram_sp.sv
rtl/hd_regs.sv
rtl/hd_pwr.sv
rtl/hd_front.sv
rtl/hd_timing.sv
rtl/hd_feq.sv
rtl/hd_adapt.sv
rtl/hd_carrier.sv
rtl/hd_slicer.sv
rtl/hd_out.sv
rtl/hd_top.sv
