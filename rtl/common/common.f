rtl/common/fa_sync_2ff.sv
rtl/common/fa_rst_sync.sv
rtl/common/fa_pulse_sync.sv
rtl/common/fa_event_sync.sv
rtl/common/fa_bus_sync.sv
rtl/common/fa_ram_pkg.sv
rtl/common/fa_ram_1p.sv
rtl/common/fa_ram_1r1w.sv
rtl/common/fa_ram_1r1w_2clk.sv
rtl/common/fa_clk_gate.sv
rtl/common/fa_async_fifo.sv
rtl/common/fa_sync_fifo.sv
rtl/common/fa_reg_slice.sv
rtl/common/fa_rr_arb.sv
