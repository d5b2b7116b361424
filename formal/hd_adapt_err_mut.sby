[options]
mode prove
depth 4
multiclock on
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -f rtl/hd_large.f --top hd_adapt_err_mut_wrap hd_adapt_err_mut_props.sv hd_adapt_err_mut_wrap.sv
prep -top hd_adapt_err_mut_wrap

[files]
rtl ../rtl
hd_adapt_err_mut_props.sv
hd_adapt_err_mut_wrap.sv
