`verilator_config
// ============================================================================
// lint_waivers.vlt : lint waivers for Verilator and slang
// ============================================================================
//
// Every waiver names one rule, with its reason on the line above. Verilator
// reads this file as a configuration file, and the Makefile passes each
// "// slang: <option>" line to slang.

// The shared include files are read inside every module body, and each
// module uses only some of their localparams. Their names all start with JF_
// and no unit declares such a name. Verilator loses the file of a header
// read a second time, so the waiver matches the message, not the file.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'JF_*"

// Observation and accounting signals of the top level are read only by the
// bound checkers and monitors under dv/sva, which lint does not include.
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Signal is not used: 'qm_qop_commit_*"
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Signal is not used: '*_dbg_*"
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Signal is not used: 'aft_pop_index'"

// The rank engine takes only the EDF tick bits of the enqueue time, so the
// other bits of that bus stay open at the top level.
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Bits of signal are not used: 'qm_time_e0'*"

// The picked window values leave the rank engine for its unit testbench and
// the bound invariant checker. The tracker clamps from the register pairs
// behind them, so they have no reader in the top level.
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Signal is not used: 'rank_base_w'"
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Signal is not used: 'rank_high_w'"
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Signal is not used: 'rank_sp_rb'"
lint_off -rule UNUSEDSIGNAL -file "*jf_pifo_top.v" -match "Signal is not used: 'rank_sp_rh'"

// The response FIFO of jf_qm cannot fill, because a beat is taken only while
// rsp_owed leaves a slot for its response, so its full flag and level stay
// open. The walker index FIFO of jf_qm_free is read by its empty and full
// flags alone, so its level stays open.
lint_off -rule PINCONNECTEMPTY -file "*jf_qm.v" -match "*empty reference: 'full'"
lint_off -rule PINCONNECTEMPTY -file "*jf_qm.v" -match "*empty reference: 'count'"
lint_off -rule PINCONNECTEMPTY -file "*jf_qm_free.v" -match "*empty reference: 'count'"
