[tasks]
lemma
prove

[options]
lemma: mode prove
lemma: depth 1
prove: mode prove
prove: depth 2
prove: multiclock on
timeout 900

[engines]
smtbmc bitwuzla

[script]
lemma: read_slang -D SYNTHESIS -D HD_LARGE --top hd_carrier_rot_mut_lemma hd_pkg.sv hd_carrier_rot_mut_wrap.sv
prove: read_slang -D SYNTHESIS -D HD_LARGE --top hd_carrier_rot_mut_wrap hd_pkg.sv hd_sincos_rom.sv hd_carrier_mul.sv hd_carrier_rot.sv hd_carrier_rot_mut_wrap.sv
lemma: prep -top hd_carrier_rot_mut_lemma
prove: prep -top hd_carrier_rot_mut_wrap
prove: cutpoint hd_sincos_rom
prove: flatten
prove: opt_merge

[files]
../rtl/hd_pkg.sv
../rtl/hd_sincos_rom.sv
../rtl/hd_carrier_mul.sv
../rtl/hd_carrier_rot.sv
hd_carrier_rot_mut_wrap.sv
