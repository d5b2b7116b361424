[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 50
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D HD_LARGE -D SYNTHESIS -G TIMER_W=1 -G RESTART_W=1 --top hd_acq_bound_wrap hd_pkg.sv hd_acq_seq.sv hd_acq_bound_wrap.sv
prep -top hd_acq_bound_wrap

[files]
../rtl/hd_pkg.sv
../rtl/hd_acq_seq.sv
hd_acq_bound_wrap.sv
