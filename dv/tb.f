+incdir+dv/tb
+incdir+dv/model
+incdir+dv/tests
dv/tb/pdl_tb_pkg.sv
dv/model/pdl_ref_pkg.sv
dv/tb/pdl_core_bfm.sv
dv/tb/pdl_axi_mem_bfm.sv
dv/tb/pdl_irq_bfm.sv
dv/tb/pdl_sm_monitor.sv
dv/tb/pdl_apb_bfm.sv
dv/tb/pdl_cover.sv
dv/tb/pdl_frame_tb.sv
-f dv/checkers/checkers.f
