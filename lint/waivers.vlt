`verilator_config

// hd_out packs TUSER as one concatenation and names only the gap bit, so the other field positions
// are not read in the RTL. The model keeps its own copies of the order and lock positions.
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'TUSER_COUNT_LSB'"
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'TUSER_ORDER_LSB'"
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'TUSER_LOCK_BIT'"

// The RTL compares orders only against 4096-QAM. The other order codes are kept to match the
// software header.
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'ORDER_QPSK'"
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'ORDER_16'"
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'ORDER_64'"
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'ORDER_256'"
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'ORDER_1024'"

// hd_mon captures the decisions in the default branch of its point select, and the monitor
// testbench reads the code by name
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'CAP_POINT_DEC'"

// The RAM macro threshold is read by the ASAP7 version of hd_ram_sp that synthesis uses
lint_off -rule UNUSEDPARAM -file "*hd_pkg.sv" -match "*'RAM_MACRO_MIN_BITS'"

// Both polarizations share one sample valid and one tag, so the V copies are not read
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'front_valid'[1]"
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'out_tag_done'[1]"

// The feedback bit of the tap window path is decoded into the two write enables inside hd_regs
lint_off -rule UNUSEDSIGNAL -file "*hd_top.sv" -match "*'tap_path'[2]"

// hd_acq_seq takes the whole committed set and reads its adapt, carrier and acq parts.
// hd_acq_avg, hd_acq_mse and hd_acq_det take the acq part and read only the fields of their own
// metrics. Every field of the acq part is read by hd_acq_seq. The bit ranges below are exact and
// must be updated whenever cfg_t changes.
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_seq.sv" -match "*'i_cfg'[1155:988,771:673,208:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_seq.sv" -match "*'i_cfg'[1146:979,763:665,208:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_avg.sv" -match "*'i_cfg'[463:458,453:230,173:72]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_avg.sv" -match "*'i_cfg'[455:450,445:222,165:72]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_mse.sv" -match "*'i_cfg'[463:458,453:302,229:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_mse.sv" -match "*'i_cfg'[455:450,445:294,221:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_det.sv" -match "*'i_cfg'[463:458,453:174,157:0]"

// The sequencer reads the symbol count of the LLR stream but not its tag
lint_off -rule UNUSEDSIGNAL -file "*hd_acq.sv" -match "*'i_llr_meta'[0]"

// The metric products and shifted sums drop the low bits below their scale and the high bits that
// the ranges of their operands keep at zero
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'cr3_r'[8:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'ci3_r'[8:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'w_square'[33:32,7:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'t_scaled'[45,23:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'ring_product'[35:25]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'dist_down'[8:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'a_square'[33:32,7:0]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_cmp.sv" -match "*'product_u'[42:40]"
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_det.sv" -match "*'value'[2:0]"

// The carry pipeline of hd_acq_terms takes the power u on to stage 13, but u is last read at
// stage 11, so these bits drive nothing
lint_off -rule UNUSEDSIGNAL -file "*hd_acq_terms.sv" -match "*'carry13_r'[106:75]"
