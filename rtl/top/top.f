rtl/top/fa_port_core.sv
rtl/top/fa_port.sv
rtl/top/fa_ahci_top.sv
rtl/top/fa_ahci_flat.sv
rtl/top/fa_ahci_storage_server.sv
rtl/top/fa_ahci_boot_drive.sv
