+incdir+rtl
dv/sva/br_sva_pkg.sv
dv/tb/tb_pkg.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_backend.sv
dv/tb/tb_l2_axi.sv
dv/tb/tb_l2_tlb.sv
dv/tb/tb_regs.sv
dv/tb/tb_delivery.sv
dv/sva/br_ifu_checker.sv
dv/sva/br_npc_checker.sv
dv/sva/br_tage_checker.sv
dv/sva/br_tage_hist_checker.sv
dv/sva/br_ind_checker.sv
dv/sva/br_ftq_checker.sv
dv/sva/br_icache_checker.sv
dv/sva/br_itlb_checker.sv
dv/sva/br_regs_checker.sv
dv/sva/br_dec_checker.sv
dv/sva/br_sel_checker.sv
dv/sva/br_sel_checker_bind.sv
dv/sva/br_uopq_checker.sv
dv/sva/br_pfe_checker.sv
dv/sva/br_crit_checker.sv
dv/sva/br_sel_uoc_checker.sv
dv/sva/br_uoc_checker.sv
dv/tb/tb_top.sv
