[tasks]
prove
prove_ram
prove_k8
prove_k8_ram
prove_k16
cover

[options]
prove: mode prove
prove: depth 12
prove_ram: mode prove
prove_ram: depth 12
prove_k8: mode prove
prove_k8: depth 12
prove_k8_ram: mode prove
prove_k8_ram: depth 12
prove_k16: mode prove
prove_k16: depth 12
cover: mode cover
cover: depth 40
multiclock on
prove: timeout 600
prove_ram: timeout 600
prove_k8: timeout 600
prove_k8_ram: timeout 600
prove_k16: timeout 900
cover: timeout 300

[engines]
prove: smtbmc yices
prove_ram: smtbmc yices
prove_k8: smtbmc yices
prove_k8_ram: smtbmc yices
prove_k16: smtbmc yices
cover: smtbmc yices

[script]
prove: read_slang -D HD_LARGE -D FORMAL -G DEPTH=4 -G PF_DEPTH=4 -G QUEUE_CHECK=1 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
prove_ram: read_slang -D HD_LARGE -D FORMAL -G DEPTH=4 -G PF_DEPTH=2 -G QUEUE_CHECK=1 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
prove_k8: read_slang -D HD_LARGE -D FORMAL -G DEPTH=8 -G PF_DEPTH=4 -G QUEUE_CHECK=1 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
prove_k8_ram: read_slang -D HD_LARGE -D FORMAL -G DEPTH=8 -G PF_DEPTH=2 -G QUEUE_CHECK=1 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
prove_k16: read_slang -D HD_LARGE -D FORMAL -G DEPTH=16 -G PF_DEPTH=4 -G QUEUE_CHECK=1 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
cover: read_slang -D HD_LARGE -D FORMAL -G DEPTH=4 --top hd_out_order_wrap hd_pkg.sv hd_clock_gate.sv hd_ram_sp.sv hd_out.sv hd_out_order_wrap.sv
prep -top hd_out_order_wrap

[files]
../rtl/hd_pkg.sv
../rtl/hd_clock_gate.sv
../rtl/hd_ram_sp.sv
../rtl/hd_out.sv
hd_out_order_wrap.sv
