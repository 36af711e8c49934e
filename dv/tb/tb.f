+incdir+rtl/pkg
+incdir+dv/agents/drive
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/tests
-f rtl/fa_rtl.f
-f dv/agents/agents_axi.f
-f dv/agents/agents_phy_drive.f
dv/model/fa_tb_model_pkg.sv
dv/tb/fa_tb_order_chk.sv
dv/tb/fa_tb_drv_link.sv
dv/tb/fa_tb_tests.sv
dv/tb/fa_tb_top.sv
dv/tests/sw_drv/fa_sw_drv_dpi.c
sw/fa_ahci_drv.c
