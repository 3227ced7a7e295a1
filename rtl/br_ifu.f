+incdir+rtl
rtl/br_ram_1p.v
rtl/br_clock_gate.v
rtl/br_ifu.v
