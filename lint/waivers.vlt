`verilator_config

// Stream field positions and order codes have their copies in the model and the software header, the
// capture point code is read by the monitor testbench and the RAM macro threshold by the synthesis wrapper
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv"

// Both polarizations share one sample valid and one tag, so the V copies are not read
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'front_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'out_tag_done'*"

// The feedback bit of the tap window path is decoded into the two write enables inside hd_regs
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'tap_path'*"

// The AGC freeze while locked acts in the front end, so hd_pwr does not read it
lint_off -rule UNUSEDSIGNAL -file "*hd_pwr.sv" -match "*'i_cfg'*"

// The sequencer units read only their own fields of the committed set and never the tag of the output stream
lint_off -rule UNUSEDSIGNAL -file "*hd_acq*.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq.sv" -match "*'i_llr_meta'*"

// Products, shifted sums and distances of the acquisition metrics keep only the bits of their scale
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_cmp.sv" -match "*'product_u'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_det.sv" -match "*'value'*"
