+incdir+rtl
rtl/models/br_sram_model.v
rtl/models/fakeram7_256x256.v
rtl/br_ram_1p.v
rtl/br_icache_tags.v
rtl/br_icache_repl.v
rtl/br_icache_data.v
rtl/br_icache_mshr.v
rtl/br_icache.v
dv/sva/br_sva_pkg.sv
dv/sva/br_icache_checker.sv
dv/unit/icache/tb_icache.sv
