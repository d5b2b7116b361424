[options]
mode prove
depth 4
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -D HD_LARGE -D SYNTHESIS --top hd_adapt_err_mut_wrap hd_pkg.sv hd_clock_gate.sv hd_adapt_err.sv hd_adapt_err_mut_props.sv hd_adapt_err_mut_wrap.sv
prep -top hd_adapt_err_mut_wrap

[files]
../rtl/hd_pkg.sv
../rtl/hd_clock_gate.sv
../rtl/hd_adapt_err.sv
hd_adapt_err_mut_props.sv
hd_adapt_err_mut_wrap.sv
