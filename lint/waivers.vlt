`verilator_config

// Register offsets and build constants are used by software, the tests and units not built yet
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv"

// Acquisition and monitor configuration has no consumer until those units are built
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'cfg'*"

// Both polarizations share one sample valid and one tag, so the V copies are not read
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'front_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'out_tag_done'*"

// The AGC freeze while locked acts in the front end, so hd_pwr does not read it
lint_off -rule UNUSEDSIGNAL -file "*hd_pwr.sv" -match "*'i_cfg'*"

// The sequencer units read only their own fields of the committed set and never the tag of the output stream
lint_off -rule UNUSEDSIGNAL -file "*hd_acq*.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq.sv" -match "*'i_llr_meta'*"

// Products and shifted sums of the acquisition metrics keep only the bits of their scale
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*Bits of signal are not used*"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_cmp.sv" -match "*'product_u'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_det.sv" -match "*'value'*"

// Monitor and power nets whose consumers (the enable of hd_front and the capture ports of hd_regs)
// are not built yet
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'en_front'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'cap_rdata'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'cap_rvalid'*"
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'hw_event'*"
