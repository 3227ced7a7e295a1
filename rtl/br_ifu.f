+incdir+rtl
rtl/br_ram_1p.v
rtl/br_clock_gate.v
rtl/br_ubtb.v
rtl/br_btb.v
rtl/br_npc.v
rtl/br_tage_hist.v
rtl/br_tage_tables.v
rtl/br_tage_sc.v
rtl/br_tage_loop.v
rtl/br_tage_train.v
rtl/br_tage.v
rtl/br_ind_ras.v
rtl/br_ind_path.v
rtl/br_ind_ittage.v
rtl/br_ind.v
rtl/br_ftq_store.v
rtl/br_ftq_read.v
rtl/br_ftq_commit.v
rtl/br_ftq_pair.v
rtl/br_ftq.v
rtl/br_dec_fetchbuf.v
rtl/br_dec_view.v
rtl/br_dec_group.v
rtl/br_dec_align.v
rtl/br_dec_rvc.v
rtl/br_dec_decode.v
rtl/br_dec_fuse.v
rtl/br_dec.v
rtl/br_pmp_napot.v
rtl/br_pmp.v
rtl/br_itlb_lookup.v
rtl/br_itlb.v
rtl/br_regs.v
rtl/br_uopq.v
rtl/br_sel_uoc_cut.v
rtl/br_sel_uoc.v
rtl/br_sel_dispatch.v
rtl/br_sel_u4.v
rtl/br_sel_merge.v
rtl/br_sel.v
rtl/br_icache_tags.v
rtl/br_icache_repl.v
rtl/br_icache_data.v
rtl/br_icache_mshr.v
rtl/br_icache.v
rtl/br_pfe_queue.v
rtl/br_pfe.v
rtl/br_crit.v
rtl/br_uoc_match.v
rtl/br_uoc_lookup.v
rtl/br_uoc_victim.v
rtl/br_uoc_fill_lanes.v
rtl/br_uoc_gather.v
rtl/br_uoc_fill.v
rtl/br_uoc.v
rtl/br_port.v
rtl/br_ifu.v
