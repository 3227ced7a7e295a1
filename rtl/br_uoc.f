+incdir+rtl
rtl/br_ram_1p.v
rtl/br_uoc_match.v
rtl/br_uoc_lookup.v
rtl/br_uoc_victim.v
rtl/br_uoc_fill_lanes.v
rtl/br_uoc_gather.v
rtl/br_uoc_fill.v
rtl/br_uoc.v
