[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40
prove: timeout 900
cover: timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D HD_LARGE -D SYNTHESIS -G TIMER_W=4 -G RESTART_W=4 --top hd_acq_bound_wrap hd_pkg.sv hd_acq_seq.sv hd_acq_bound_wrap.sv
cover: read_slang -D HD_LARGE -D SYNTHESIS -G TIMER_W=1 -G RESTART_W=1 --top hd_acq_bound_wrap hd_pkg.sv hd_acq_seq.sv hd_acq_bound_wrap.sv
prep -top hd_acq_bound_wrap

[files]
../rtl/hd_pkg.sv
../rtl/hd_acq_seq.sv
hd_acq_bound_wrap.sv
