[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D HD_LARGE -D SYNTHESIS --top hd_regs_sat_wrap hd_pkg.sv hd_regs_sat.sv hd_regs_sat_wrap.sv
prep -top hd_regs_sat_wrap

[files]
../rtl/hd_pkg.sv
../rtl/hd_regs_sat.sv
hd_regs_sat_wrap.sv
