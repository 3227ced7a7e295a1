+incdir+rtl
rtl/models/br_sram_model.v
rtl/models/fakeram7_256x256.v
rtl/br_ram_1p.v
rtl/br_uoc_match.v
rtl/br_uoc_lookup.v
rtl/br_uoc_victim.v
rtl/br_uoc_fill_lanes.v
rtl/br_uoc_gather.v
rtl/br_uoc_fill.v
rtl/br_uoc.v
dv/sva/br_sva_pkg.sv
dv/sva/br_uoc_checker.sv
dv/unit/uoc/tb_uoc.sv
