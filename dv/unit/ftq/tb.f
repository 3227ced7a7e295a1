+incdir+rtl
rtl/br_ftq_store.v
rtl/br_ftq_read.v
rtl/br_ftq_commit.v
rtl/br_ftq_pair.v
rtl/br_ftq.v
dv/sva/br_sva_pkg.sv
dv/sva/br_ftq_checker.sv
dv/unit/ftq/tb_ftq.sv
