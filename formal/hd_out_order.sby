[tasks]
prove
prove_ram
cover

[options]
prove: mode prove
prove_ram: mode prove
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
prove_ram: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -D HD_LARGE -D FORMAL -G DEPTH=4 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
prove_ram: read_slang -D HD_LARGE -D FORMAL -G DEPTH=4 -G PF_DEPTH=2 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
cover: read_slang -D HD_LARGE -D FORMAL -G DEPTH=4 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
prep -top hd_out_order_wrap

[files]
../rtl/hd_pkg.sv
../rtl/hd_clock_gate.sv
../rtl/hd_ram_sp.sv
../rtl/hd_out.sv
hd_out_order_wrap.sv
