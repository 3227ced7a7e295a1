`verilator_config
// Macro models keep an X read after a write on purpose: the macro does not
// define its read port in a write cycle.
lint_off -rule WIDTHEXPAND -file "rtl/models/*"
