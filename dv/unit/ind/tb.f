+incdir+rtl
rtl/models/br_sram_model.v
rtl/models/fakeram7_128x64.v
rtl/br_ram_1p.v
rtl/br_ind_ras.v
rtl/br_ind_path.v
rtl/br_ind_ittage.v
rtl/br_ind.v
dv/sva/br_sva_pkg.sv
dv/sva/br_ind_checker.sv
dv/unit/ind/tb_ind.sv
