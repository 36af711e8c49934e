Integration
===========

Top levels
----------

============================= ================================================================
module                        use
============================= ================================================================
``fa_ahci_storage_server``    storage-server configuration, flat AMBA ports (SoC, synthesis)
``fa_ahci_boot_drive``        boot-drive configuration, flat AMBA ports (SoC, layout)
``fa_ahci_flat``              any configuration (parameter ``CFG``), flat AMBA ports
``fa_ahci_top``               any configuration, AXI4-Lite and AXI4 as struct type parameters
============================= ================================================================

File list: ``rtl/fa_rtl.f`` (include directory ``rtl/pkg``). It lists the package first, then
the common cells, then every unit.

Parameters
----------

``CFG`` (``fa_pkg::fa_cfg_t``) carries every size; ``fa_cfg_valid`` checks it at elaboration.
In ``fa_ahci_storage_server`` and ``fa_ahci_boot_drive`` it is a local parameter of the
parameter list (the named configuration cannot be overridden); use ``fa_ahci_flat`` or
``fa_ahci_top`` for another configuration.
``fa_ahci_top`` also takes ``axil_req_t``/``axil_rsp_t`` and ``axi_req_t``/``axi_rsp_t``,
built with ``FA_AXIL_TYPEDEF`` and ``FA_AXI_TYPEDEF`` from ``rtl/pkg/fa_axi_typedef.svh``
with the widths of ``CFG``.

Ports of the flat tops
----------------------

============================ ====== ===========================================================
port                         dir    notes
============================ ====== ===========================================================
clk                          in     core clock, 500 MHz
rst_n                        in     active low, asynchronous assertion; synchronized inside
s_axil_*                     -      AXI4-Lite subordinate, 32-bit data, ``CFG.axil_addr_w``
                                    address bits, one transaction at a time
m_axi_*                      -      AXI4 manager, ``CFG.axi_data_w`` data, ``CFG.axi_id_w`` ID,
                                    ``CFG.axi_addr_w`` address; INCR bursts of full-width beats,
                                    at most 256 bytes, never across a 256-byte boundary; RREADY
                                    and BREADY are always 1
irq_o                        out    level: GHC.IE and any IS bit
irq_port_o[NP]               out    level per port: GHC.IE and that port's enabled PxIS bits
phy_clk[NP]                  in     port p's link clock from its PHY, 150 MHz
phy_tx_o[NP]                 out    ``fa_phy_tx_t`` in phy_clk[p]
phy_rx_i[NP]                 in     ``fa_phy_rx_t`` in phy_clk[p]
cap_sss_i                    in     strap, HwInit of CAP.SSS (staggered spin-up supported):
                                    tie to 0 or 1, or drive it stable from before ``rst_n``
                                    is released until the next reset; synchronized inside
                                    (two-flop cells in the core and each link domain)
============================ ====== ===========================================================

Clocks and resets
-----------------

* ``clk`` and every ``phy_clk[p]`` are asynchronous to each other. All crossings are inside
  ``fa_port_cdc`` and are built from the common cells (two-flop synchronizers, gray-code
  FIFOs, handshake synchronizers); the SDC in syn/ constrains them.
* ``rst_n`` resets both domains: ``fa_rst_sync`` releases it in the core domain and in each
  link domain. Every synchronizer takes ``rst_n`` itself, not another synchronizer's output,
  so all domains enter reset in the same instant. Both sides of every crossing are reset
  together.
* GHC.HR is the software reset; it needs no pin.

Memory map
----------

Global registers at 0x000-0x0FF, port p at 0x100 + p x 0x80 (doc/registers.rst).

Memory system requirements
--------------------------

* The AXI4 subordinate may return read data out of order across IDs and interleave beats of
  different IDs, and may return write responses out of order across IDs.
* The design never waits on its own data: RREADY and BREADY stay high, so the interconnect
  never needs buffering for this manager.
* Software places command lists (1 KB aligned), received-FIS regions (256 B aligned, 4 KB with
  FBS), command tables (128 B aligned) and data buffers (2-byte aligned) anywhere in the
  64-bit address space; the top truncates addresses to ``CFG.axi_addr_w``.

Software
--------

``sw/fa_ahci_regs.h`` is the register header and ``sw/fa_ahci_drv.c`` a small polled driver
(HBA reset, port start and stop, command building, DMA and NCQ issue and completion, error
recovery) in portable C99 that reaches the block only through a host-interface struct of
function pointers (register access, memory access, DMA allocation, delay). doc/sw.rst
describes both, the sequences the driver follows, and what of it the testbench runs.
