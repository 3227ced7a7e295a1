`verilator_config
// Macro models keep an X read after a write on purpose: the macro does not
// define its read port in a write cycle.
lint_off -rule WIDTHEXPAND -file "rtl/models/*"
// The clock gate's simulation model is a latch by design; synthesis maps
// the wrapper onto the PDK's integrated clock gate cell instead.
lint_off -rule LATCH -file "rtl/br_clock_gate.v"

// Top-level signals whose consumers are units not built yet: the stall
// figure, thresholds and UOC settings go to br_crit and br_uoc, the probe and
// prefetch pointers and the prefetch lookup port to br_pfe, the probe notice
// and the fill-builder port to br_uoc. They stay wired so the register map
// and the unit contracts are complete.
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'s_commit_stall'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'crit_*'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'uoc_*'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'ctrl_uoc_enable'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'probe_seen_*'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'probe_ptr'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'prefetch_ptr'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'pl_*'*"
lint_off -rule PINCONNECTEMPTY -file "rtl/br_ifu.v" -match "*'fbo_*'*"
lint_off -rule PINCONNECTEMPTY -file "rtl/br_ifu.v" -match "*'u3_ready'*"
lint_off -rule PINCONNECTEMPTY -file "rtl/br_ifu.v" -match "*'pf_req_ready'*"

// Status outputs that only the bound checkers read at the top
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'sweep_busy'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'dec_idle'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'commit_ptr'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'ftq_count'*"

// The queue's stored branch fields: the fetch side needs only the end and
// the break bit, the fields stay for the checkers and later predictors.
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'fetch_br_*'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'fetch_taken'*"

// br_uoc: bit 0 of a PC is always zero, a probe names a line but only its
// set bits pick what is flushed, lines carry no FTQ pointer, and the fill
// lookup needs the match alone
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'pp0_pc'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'pp1_pc'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'fh_pc'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'inv_pa'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'fbo_ptr'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'fill_match_vb'*"
