+incdir+rtl
rtl/br_regs.v
dv/sva/br_sva_pkg.sv
dv/sva/br_regs_checker.sv
dv/unit/regs/tb_br_regs.sv
