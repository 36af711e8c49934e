-f rtl/common/common.f
-f rtl/common/asap7/asap7_models.f
dv/unit/ram/fa_ram_tb_pkg.sv
dv/unit/ram/fa_ram_tb_clk.sv
dv/unit/ram/fa_ram_1r1w_tb.sv
dv/unit/ram/fa_ram_1r1w_2clk_tb.sv
dv/unit/ram/fa_ram_1p_tb.sv
