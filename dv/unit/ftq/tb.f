+incdir+rtl
rtl/br_ftq.v
dv/sva/br_ftq_checker.sv
dv/unit/ftq/tb_ftq.sv
