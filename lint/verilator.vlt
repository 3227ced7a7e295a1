`verilator_config
// Macro models keep an X read after a write on purpose: the macro does not
// define its read port in a write cycle.
lint_off -rule WIDTHEXPAND -file "rtl/models/*"
// The clock gate's simulation model is a latch by design; synthesis maps
// the wrapper onto the PDK's integrated clock gate cell instead.
lint_off -rule LATCH -file "rtl/br_clock_gate.v"

// The probe notice names its line for the checkers; the micro-op cache
// only needs the acknowledge pulse, since the probe itself gave the set.
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'probe_seen_pa'*"

// Status outputs that only the bound checkers read at the top
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'sweep_busy'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'dec_idle'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'ftq_count'*"

// The queue's stored branch fields: the fetch side needs only the end and
// the break bit, the fields stay for the checkers and later predictors.
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'fetch_br_*'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_ifu.v" -match "*'fetch_taken'*"

// br_uoc: bit 0 of a PC is always zero
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'pp0_pc'*"
lint_off -rule UNUSEDSIGNAL -file "rtl/br_uoc.v" -match "*'pp1_pc'*"

// br_dec: the fetch buffer takes D1's pops one-hot, and the binary count
// stays for the bound checker and the unit bench
lint_off -rule UNUSEDSIGNAL -file "rtl/br_dec.v" -match "*'pop_count'*"
