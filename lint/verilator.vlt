`verilator_config
// Macro models keep an X read after a write on purpose: the macro does not
// define its read port in a write cycle.
lint_off -rule WIDTHEXPAND -file "rtl/models/*"
// The clock gate's simulation model is a latch by design; synthesis maps
// the wrapper onto the PDK's integrated clock gate cell instead.
lint_off -rule LATCH -file "rtl/br_clock_gate.v"
