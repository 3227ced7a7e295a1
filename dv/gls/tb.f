+incdir+rtl
+define+BR_GATE_LEVEL
dv/sva/br_sva_pkg.sv
dv/gls/br_ifu_netlist.sv
dv/tb/tb_pkg.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_backend.sv
dv/tb/tb_l2_axi.sv
dv/tb/tb_l2_tlb.sv
dv/tb/tb_regs.sv
dv/tb/tb_delivery.sv
dv/sva/br_ifu_checker.sv
dv/tb/tb_top.sv
