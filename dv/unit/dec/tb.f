+incdir+rtl
rtl/br_clock_gate.v
rtl/br_dec_fetchbuf.v
rtl/br_dec_view.v
rtl/br_dec_group.v
rtl/br_dec_align.v
rtl/br_dec_rvc.v
rtl/br_dec_decode.v
rtl/br_dec_fuse.v
rtl/br_dec.v
dv/sva/br_sva_pkg.sv
dv/sva/br_dec_checker.sv
dv/unit/dec/tb_dec.sv
