+incdir+rtl
rtl/models/br_sram_model.v
rtl/models/fakeram7_256x256.v
rtl/models/fakeram7_64x256.v
rtl/models/fakeram_256x64.v
rtl/models/fakeram_256x128.v
rtl/models/fakeram7_2048x39.v
rtl/models/fakeram7_256x32.v
rtl/models/fakeram7_128x64.v
rtl/br_ram_1p.v
rtl/br_ubtb.v
rtl/br_btb.v
rtl/br_npc.v
dv/sva/br_sva_pkg.sv
dv/sva/br_npc_checker.sv
dv/unit/npc/tb_npc.sv
