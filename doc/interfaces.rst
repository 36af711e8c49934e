Interfaces
==========

This chapter fixes every interface between the units: the shared package ``fa_pkg``
(``rtl/pkg/fa_pkg.sv``), the AXI struct macros (``rtl/pkg/fa_axi_typedef.svh``) and the
top-level ports of every unit. A unit may have sub-modules of its own; only the unit's top
module is fixed here. Names in ``code`` are the package's.

Conventions
-----------

* Every unit takes ``parameter fa_pkg::fa_cfg_t CFG``. ``DW = CFG.axi_data_w``,
  ``DWB = DW/8`` (bytes per beat), ``NDW = DW/32`` (dwords per beat), ``NP = CFG.num_ports``.
* Core-domain units run on ``clk`` and ``rst_n``; link-domain units on the port's ``phy_clk``
  and its synchronized reset, named ``clk`` and ``rst_n`` inside the unit.
* Inputs end in ``_i``, outputs in ``_o``. A stream is ``x_valid``/``x_ready``/payload: the
  payload is stable and valid is held from the cycle valid rises until the cycle valid and
  ready are both high, except while the unit's ``flush_i`` is high, when a source may
  withdraw a request that was never accepted.
* Exceptions to the stream rule: fa_cmd may withdraw ``desc_valid`` without a handshake
  under fatal, flush, a block of the descriptor's device or PxFBS.DEC; after a withdrawal
  valid stays low for at least one cycle, so the payload never changes while valid is high.
* "Pulse" is a one-cycle strobe; "level" is held.
* Slot masks are 32 bits; bits at and above ``CFG.num_slots`` are zero.

Configuration
-------------

``fa_cfg_t`` holds every size (see ``doc/architecture.rst`` for the two shipped values,
``FA_CFG_STORAGE_SERVER`` and ``FA_CFG_BOOT_DRIVE``). ``fa_cfg_valid(CFG)`` checks one value;
every unit's top module fails elaboration when it returns 0. Tests shorten the OOB times by
passing a copy of a shipped value with the ``comreset_cycles`` ... ``align_timeout`` fields
changed.

Register unit to hardware
-------------------------

``fa_port_reg2hw_t`` (one per port) carries register values and strobes:

============= ======= =========================================================================
field         kind    meaning
============= ======= =========================================================================
clb, fb       level   PxCLB/PxCLBU and PxFB/PxFBU as 64-bit byte addresses
st, fre       level   PxCMD.ST, PxCMD.FRE
sud, pod      level   PxCMD.SUD, PxCMD.POD
clo           level   PxCMD.CLO; stays set until ``hw2reg.cmd_clo_clr``
ci_set        pulse   bits software wrote as 1 to PxCI while ST = 1 (and bit < num_slots)
sact_set      pulse   bits software wrote as 1 to PxSACT while ST = 1
sctl_det/spd  level   PxSCTL fields
/ipm
fbs_en        level   PxFBS.EN
fbs_dec       pulse   software wrote PxFBS.DEC = 1; ``fbs_dev`` names the device (PxFBS.DWE)
qos           level   ``fa_port_qos_t``: PxQOS and PxTB fields (weight, AxQOS, urgent, bucket
                      enable, read and write caps, aging threshold, bucket rate and depth)
slot_class    level   2-bit class per slot from PxSCLS0/PxSCLS1 (3 = highest)
port_reset    pulse   GHC.HR has restored the register defaults; the port performs a COMRESET
============= ======= =========================================================================

``fa_port_hw2reg_t`` (one per port). Set and clear masks are pulses; where software writes
the same bit in the same cycle, the software write wins bit by bit (a software write of 0
to a write-1-to-clear or write-1-to-set bit is no write and does not block hardware).

============== ======= ========================================================================
field          kind    meaning
============== ======= ========================================================================
ci_clr         pulse   clear PxCI bits
sact_clr       pulse   clear PxSACT bits
is_set         pulse   set PxIS bits
serr_set       pulse   set PxSERR bits
tfd_we         pulse   load PxTFD from ``tfd_sts``/``tfd_err``
sig_we         pulse   load PxSIG from ``sig``
sntf_set       pulse   set PxSNTF.PMN bits
ssts_*         level   PxSSTS.DET, SPD, IPM
cmd_cr, cmd_fr level   PxCMD.CR, PxCMD.FR
cmd_ccs        level   PxCMD.CCS
cmd_cps        level   PxCMD.CPS
cmd_clo_clr    pulse   clear PxCMD.CLO
fbs_sde_set    pulse   set PxFBS.SDE and load PxFBS.DWE from ``fbs_dwe``
fbs_dec_clr    pulse   clear PxFBS.DEC
============== ======= ========================================================================

PxIS.UFS, PCS and PRCS mirror PxSERR.DIAG.F, X and N (AHCI 1.3.1): an ``is_set`` of one of
them sets the mirrored PxSERR bit, and software clears it through PxSERR. ``ci_set`` also
carries a bit that software set in the same cycle in which hardware cleared it (the software
write wins). ``fbs_dev`` is the device of PxFBS.DWE, the one PxFBS.DEC clears.

Within one port, ``fa_port`` ORs the masks of its units into one ``fa_port_hw2reg_t``.
Hardware clears PxCI/PxSACT in the same cycle as, or before, it sets the PxIS bit that
reports the completion.

``fa_glb_reg2hw_t``: GHC.IE, GHC.HR (level while a reset is in progress), AxCACHE, AxPROT,
the token tick period and the urgent-ID reservations. ``fa_glb_hw2reg_t``: ``axi_idle``.

Port-to-arbiter memory interface
--------------------------------

Each port has, toward the arbiter (``fa_axi_arb``), and each source unit has, toward its
port's ``fa_port_mem_mux``, the same channel set:

======================= ===== ==================================================================
signal                  dir   meaning
======================= ===== ==================================================================
rd_req_valid/ready      ->    read burst request, payload ``fa_mem_req_t``
rd_req                  ->    addr (beat aligned), len (beats - 1), tag
rd_valid/ready          <-    read data beat; ``rd_ready`` exists only on the port side of the
                              arbiter (a port may stall its own delivery); source units accept
                              every beat (they reserved room before requesting)
rd_data[DW], rd_resp,   <-    beat data, ``fa_resp_e``, last beat of the burst, request tag
rd_last, rd_tag
wr_req_valid/ready      ->    write burst request, ``fa_mem_req_t``
wd_valid/ready          ->    write data beats in write-request order; once a request is
wd_data, wd_strb,             accepted its beats must be offered back to back while
wd_last                       ``wd_ready`` (no bubble of the source's making)
wc_valid, wc_resp,      <-    write completion, one per burst, no ready
wc_tag
======================= ===== ==================================================================

Bursts: full-width beats, INCR, at most 256 bytes, never across a 256-byte boundary (hence
never across 4 KB). Read data and write completions return to each port in that port's
request order (the arbiter reorders). Error responses (SLVERR, DECERR) come back with the
request's tag; every beat of an erroring read is still delivered.

Tags (``fa_tag_t``): ``src`` names the source unit (``fa_src_e``), ``idx`` is the source's own.
``fa_port_mem_mux`` routes read beats and write completions back by ``src``.

Write sequence numbers: ``fa_port_mem_mux`` counts write requests it accepts from its sources
(``wseq_acc_o``) and write completions it has returned (``wseq_done_o``), both modulo
2^FA_WSEQ_W. A unit that must order an action behind every earlier write records
``wseq_acc_o`` at the time it decides, and acts once ``wseq_done_o`` equals the recorded
value (compare modulo, at most 32 writes open per port).

Port stop handshake: ``fa_err`` raises ``arb_block_o``; the arbiter stops granting that port's
new requests and raises ``arb_blocked_o`` once no grant to the port can still happen; then
``fa_err`` raises ``flush`` to the port's units, which drop ungranted requests, stop issuing,
keep streaming write data of accepted writes and keep accepting (and discarding) read data;
``arb_port_idle_o`` says the port has no read or write open at the arbiter.

Transport FIFO entries
----------------------

One entry is one DW-bit word of up to NDW dwords in lanes 0..ndw-1 plus sideband:

* receive (``fa_rx_meta_t``): ``sof``, ``eof``, ``ndw``, ``status`` (``fa_rx_status_t``: crc_err,
  code_err, overflow, aborted; valid when eof). The first dword of every frame is alone in
  its own entry (sof = 1, ndw = 1). The last entry has eof = 1 and may hold no dword
  (ndw = 0). The receive FIFO holds every received frame in arrival order, data and control.
* transmit (``fa_tx_meta_t``): ``sof``, ``eof``, ``ndw``; any entry may be partial, none empty.

Core-side signals of the receive FIFO: ``rx_valid/ready``, ``rx_data[DW]``, ``rx_meta``,
``rx_avail`` (entries that can be popped, lower bound), ``rx_frame_avail`` (at least one
frame's eof entry is among them). Transmit: ``tx_valid/ready``, ``tx_data[DW]``, ``tx_meta``,
``tx_free`` (entries that can be pushed, lower bound).

Link to core status
-------------------

* ``fa_tx_status_t`` per transmitted frame through a small async FIFO: result (R_OK, R_ERR,
  aborted, flushed) and whether DMATp ended it early.
* ``fa_link_evt_t`` event pulses through ``fa_event_sync``: PxSERR.DIAG causes, COMINIT while
  up, COMRESET sent (link reset), link up, link down.
* ``fa_link_sts_t`` levels through ``fa_bus_sync``: PxSSTS.DET/SPD/IPM, device presence, link up.
* ``fa_link_ctl_t`` from the core through ``fa_bus_sync``: PxSCTL.DET/SPD/IPM and
  ``reset_tgl``, which fa_err toggles on ``reg2hw.port_reset``; fa_oob performs one COMRESET
  per change (a toggle survives the level synchronizer where a short pulse would not).
* ``tx_flush``: a core pulse; the link side aborts a frame in transmission (SYNC escape) and
  discards every entry present, then answers ``tx_flush_done``.

Unit ports
----------

Each list gives the module, its domain and its ports by group. ``[NP]`` marks an unpacked
array per port. All units have ``clk`` and ``rst_n``.

fa_port_cdc (rtl/fifo, per port, both domains)
  Core side (``clk``, ``rst_n``): ``rx_valid_o``, ``rx_ready_i``, ``rx_data_o[DW]``,
  ``rx_meta_o``, ``rx_avail_o``, ``rx_frame_avail_o``; ``tx_valid_i``, ``tx_ready_o``,
  ``tx_data_i[DW]``, ``tx_meta_i``, ``tx_free_o``; ``txs_valid_o``, ``txs_ready_i``,
  ``txs_o`` (``fa_tx_status_t``); ``evt_o`` (``fa_link_evt_t`` pulses); ``lsts_o``; ``lctl_i``;
  ``tx_flush_i`` (pulse), ``tx_flush_done_o`` (pulse).
  Link side (``link_clk``, ``link_rst_n``): receive write ``lrx_valid_i``, ``lrx_data_i[31:0]``,
  ``lrx_sof_i``, ``lrx_eof_i``, ``lrx_status_i`` (with eof; one dword or one eof mark per
  cycle, never stalled); ``lrx_overflow_o`` (level: a dword of the current frame was dropped);
  ``lrx_hold_o`` (level: free space at or below the HOLD watermark); ``lrx_can_start_o``
  (level: room to start a frame). Transmit read ``ltx_valid_o``, ``ltx_ready_i``,
  ``ltx_data_o[31:0]``, ``ltx_sof_o``, ``ltx_eof_o`` (per dword); ``ltx_abort_o`` (pulse: the
  core flushed; abort any frame in progress); ``ltxs_valid_i``, ``ltxs_i``; ``levt_i``;
  ``lsts_i``; ``lctl_o``.

fa_link (rtl/link, per port, link domain)
  PHY: ``phy_tx_o`` data and charisk fields of ``fa_phy_tx_t`` (as ``phy_tx_data_o``,
  ``phy_tx_charisk_o``), ``phy_tx_ready_i``, ``phy_rx_data_i``, ``phy_rx_charisk_i``,
  ``phy_rx_valid_i``, ``phy_rx_code_err_i``. OOB: ``oob_tx_en_i``, ``oob_tx_data_i``,
  ``oob_tx_charisk_i``, ``phy_rdy_i``, ``link_up_o``. FIFO side: the ``lrx_*`` and ``ltx_*``
  signals of fa_port_cdc (mirrored directions). Events: ``evt_o`` (``fa_link_evt_t``, the
  link's bits; others zero).

fa_oob (rtl/oob, per port, link domain)
  PHY: ``phy_tx_comreset_o``, ``phy_tx_comwake_o``, ``phy_rate_sel_o``, ``phy_rx_cominit_i``,
  ``phy_rx_comwake_i``, ``phy_rx_signal_detect_i``, ``phy_ready_i``, ``phy_rx_data_i``,
  ``phy_rx_charisk_i``, ``phy_rx_valid_i``, ``phy_tx_ready_i``. Link: ``oob_tx_en_o``,
  ``oob_tx_data_o``, ``oob_tx_charisk_o``, ``phy_rdy_o``, ``link_up_i``. Control and status:
  ``lctl_i``, ``lsts_o``, ``evt_o`` (the OOB bits of ``fa_link_evt_t``).

fa_cmd (rtl/cmd, per port)
  Registers: ``reg2hw_i``, ``ccs_o``. Memory read (src ``FA_SRC_CMD``): ``rd_req_valid_o``,
  ``rd_req_ready_i``, ``rd_req_o``, ``rd_valid_i``, ``rd_data_i``, ``rd_resp_i``,
  ``rd_last_i``, ``rd_tag_i``. Transport: ``desc_valid_o``, ``desc_ready_i``, ``desc_o``
  (``fa_cmd_desc_t``); ``cfis_rd_buf_i``, ``cfis_rd_beat_i[3:0]``, ``cfis_rd_data_o[DW]`` (one
  cycle after the address); ``cfis_release_i`` (pulse: the oldest handed-out CFIS buffer is
  free); ``sinfo_slot_i``, ``sinfo_o`` (``fa_slot_info_t``, one cycle after the slot);
  ``dev_release_i`` (pulse), ``dev_release_ctx_i[3:0]`` (the device can take a new command);
  ``dev_block_i[15:0]`` (level: device in error, send nothing to it). Completion:
  ``cpl_ci_clr_i``, ``cpl_sact_clr_i`` (pulses, as applied to the registers); ``dec_clr_o``
  (pulse mask: issued-but-unsent slots of a device cleared by PxFBS.DEC). Stop: ``flush_i``,
  ``fatal_i`` (level: no new command), ``idle_o``; ``hbf_o`` (pulse: error response on a
  header or CFIS read).

fa_xport (rtl/xport, per port)
  Registers: ``reg2hw_i``. Receive FIFO: ``rx_valid_i``, ``rx_ready_o``, ``rx_data_i``,
  ``rx_meta_i``; ``rx_sel_dma_o`` (level: the DMA engine owns the receive FIFO read port).
  Transmit FIFO: ``tx_valid_o``, ``tx_ready_i``, ``tx_data_o``, ``tx_meta_o``;
  ``tx_sel_dma_o``. Transmit status: ``txs_valid_i``, ``txs_ready_o``, ``txs_i``. Link:
  ``evt_i``, ``lsts_i``. Scheduler: ``desc_*``, ``cfis_rd_*``, ``cfis_release_o``,
  ``sinfo_slot_o``, ``sinfo_i``, ``dev_release_o``, ``dev_release_ctx_o``, ``dev_block_o``.
  Context table: ``ctx_rd_idx_o``, ``ctx_rd_i`` (one cycle after the index), ``ctx_wr_o``,
  ``ctx_wr_idx_o``, ``ctx_wr_data_o``. DMA: ``dcmd_valid_o``, ``dcmd_ready_i``, ``dcmd_o``,
  ``drsp_valid_i``, ``drsp_i``. Received FIS: ``rreq_valid_o``, ``rreq_ready_i``, ``rreq_o``.
  Errors: ``err_evt_o`` (``fa_err_evt_t``), ``clo_i`` (pulse: apply PxCMD.CLO), ``flush_i``,
  ``fatal_i``, ``idle_o``.

fa_fbs (rtl/fbs, per port)
  Registers: ``reg2hw_i``, ``sde_set_o``, ``dwe_o``, ``dec_clr_o`` (clear PxFBS.DEC).
  Transport: ``rd_idx_i``, ``rd_data_o`` (registered), ``wr_en_i``, ``wr_idx_i``,
  ``wr_data_i``. Completion: ``dec_slot_clr_o`` (pulse mask of the device's sent slots that
  PxFBS.DEC clears). Status: ``ctx_error_o[15:0]``. Stop: ``flush_i``.

fa_dma (rtl/dma, per port)
  Registers: ``reg2hw_i`` (clb). Transport: ``dcmd_valid_i``, ``dcmd_ready_o``, ``dcmd_i``,
  ``drsp_valid_o``, ``drsp_o``. Receive FIFO: ``rx_valid_i``, ``rx_ready_o``, ``rx_data_i``,
  ``rx_meta_i``, ``rx_avail_i``, ``rx_frame_avail_i``. Transmit FIFO: ``tx_valid_o``,
  ``tx_ready_i``, ``tx_data_o``, ``tx_meta_o``, ``tx_free_i``. Memory read (src PRD and DATA)
  and write (src DATA and PRDBC): the channel set above. Ordering: ``wseq_acc_i``,
  ``wseq_done_i``; ``dps_o`` (pulse: set PxIS.DPS). Stop: ``flush_i``, ``idle_o``.

fa_rfis (rtl/rfis, per port)
  Registers: ``reg2hw_i`` (fb, fre, fbs_en). Transport: ``rreq_valid_i``, ``rreq_ready_o``,
  ``rreq_i``. Memory write (src FIS): the write channel set. Ordering: ``wseq_acc_i``,
  ``wseq_done_i``. Completion: ``cpl_valid_o``, ``cpl_o`` (``fa_cpl_action_t``, applied to the
  registers in that cycle). Errors: ``hbf_o``. Stop: ``flush_i``, ``idle_o``.

fa_err (rtl/err, per port)
  Registers: ``reg2hw_i``; outputs ``is_set_o``, ``serr_set_o``, ``ci_clr_o``, ``sact_clr_o``,
  ``cr_o``, ``fr_o``, ``clo_clr_o``, ``lctl_o`` (``fa_link_ctl_t`` to fa_port_cdc). Inputs: ``evt_i`` and ``lsts_i`` (synchronized link
  events and status), ``err_evt_i`` (from fa_xport), ``cmd_hbf_i``, ``rfis_hbf_i``, ``dma_hbd_i``, ``dma_hbf_i``
  (write-completion errors, which arrive after the DMA operation was answered). Control:
  ``clo_o`` (to fa_xport), ``fatal_o``, ``flush_o``, ``idle_i`` (AND of the units' idle),
  ``tx_flush_o``, ``tx_flush_done_i``. Arbiter: ``arb_block_o``, ``arb_blocked_i``,
  ``arb_idle_i``.

fa_port_mem_mux (rtl/axi, per port)
  Sources: fa_cmd read; fa_dma read and write; fa_rfis write. Arbiter side: the channel set
  toward fa_axi_arb. Ordering: ``wseq_acc_o``, ``wseq_done_o``. ``idle_o``.

fa_axi_arb (rtl/axi, one)
  Parameters ``CFG``, ``type axi_req_t``, ``type axi_rsp_t``. Registers: ``glb_i``
  (``fa_glb_reg2hw_t``), ``qos_i[NP]`` (``fa_port_qos_t``). Ports ``[NP]``: the channel set,
  ``block_i``, ``blocked_o``, ``port_idle_o``. AXI4 manager: ``axi_req_o``, ``axi_rsp_i``.
  ``axi_idle_o``.

fa_regs (rtl/regs, one)
  Parameters ``CFG``, ``type axil_req_t``, ``type axil_rsp_t``. ``axil_req_i``,
  ``axil_rsp_o``; ``glb_o``, ``glb_i``; ``port_o[NP]``, ``port_i[NP]``; ``irq_o``,
  ``irq_port_o[NP]``; ``cap_sss_i`` (CAP.SSS strap).

fa_ahci_top (rtl/top)
  Parameters ``CFG``, ``type axil_req_t``, ``type axil_rsp_t``, ``type axi_req_t``,
  ``type axi_rsp_t``. ``clk``, ``rst_n``; ``s_axil_req_i``, ``s_axil_rsp_o``;
  ``m_axi_req_o``, ``m_axi_rsp_i``; ``irq_o``, ``irq_port_o[NP]``; per port ``phy_clk[NP]``,
  ``phy_tx_o[NP]`` (``fa_phy_tx_t``), ``phy_rx_i[NP]`` (``fa_phy_rx_t``); ``cap_sss_i``
  (strap: CAP.SSS, doc/integration.rst).

PHY pins
--------

All in the port's ``phy_clk``. ``fa_phy_tx_t``: ``data``, ``charisk`` (bit i: byte i is a K
character), ``comreset`` and ``comwake`` (levels: the PHY sends the burst sequence while
high), ``rate_sel`` (``fa_rate_e``). ``fa_phy_rx_t``: ``data``, ``charisk``, ``valid`` (receive
strobe), ``code_err``, ``tx_ready`` (transmit strobe), ``cominit`` and ``comwake`` (one-cycle
pulses when a sequence was detected), ``signal_detect`` (level), ``ready`` (level: locked at
``rate_sel``). Gen3 moves a dword every cycle (``valid`` = ``tx_ready`` = 1); Gen2 every second
cycle; Gen1 every fourth. Receive data are comma aligned with the K character in byte 0.
