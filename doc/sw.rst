Software: register header and driver
====================================

``sw/`` holds what software sees of the block:

================================ ===============================================================
file                             contents
================================ ===============================================================
``sw/fa_ahci_regs.h``            register map: offsets, field positions and masks
                                 (doc/registers.rst); checked against the RTL package by row
                                 ``sw_header``
``sw/fa_ahci_drv.h``             driver interface: host interface, timeouts, in-memory
                                 structure layout, return codes, functions
``sw/fa_ahci_drv.c``             the driver
================================ ===============================================================

The driver is a small polled AHCI driver: HBA reset and capabilities, port bring-up and stop,
command list and command table building, issue and completion of DMA and NCQ commands, and
the error recovery sequence. Section numbers below refer to Serial ATA AHCI 1.3.1.

It is portable C99 with no OS dependency and no interrupt handler; it also compiles as C++
(the common subset), because simulators such as Verilator compile ``.c`` files with their C++
compiler. ``make lint-sw`` (part of ``make lint``) compiles the driver and its testbench glue
with ``gcc -std=c99 -pedantic -O2 -Wall -Wextra -Werror`` and with ``g++ -std=c++17`` and the
same warnings.

Host interface
--------------

Every access the driver makes goes through ``fa_ahci_hif_t``, a struct of function pointers
and a context pointer that the caller fills in:

================ ==========================================================================
member           meaning
================ ==========================================================================
``reg_rd32``     one 32-bit read of the register space at a byte offset (AXI4-Lite)
``reg_wr32``     one 32-bit write of the register space
``mem_rd32``     one 32-bit read at a physical address the HBA reaches through its AXI4 port
``mem_wr32``     one 32-bit write there; it must be visible to the HBA before the next
                 ``reg_wr32`` (uncached memory, or cache maintenance and a barrier inside
                 the callback)
``dma_alloc``    memory of a given size and power-of-two alignment, returned as a physical
                 address (0: none left); the driver never frees
``delay_us``     wait at least the given number of microseconds
================ ==========================================================================

On a SoC the register callbacks are volatile loads and stores at the block's base address
and the memory callbacks access uncached DMA memory. In the testbench they are served by the
SystemVerilog test (see "Use in the testbench").

Timeouts
--------

Every wait is a bounded poll: at most ``timeout / poll_us + 1`` reads with ``delay_us(poll_us)``
between them, so the real time bound is somewhat above the figure (the reads take time too).
``fa_ahci_timeouts_default`` gives:

============== ========== ==================================================================
field          default    source
============== ========== ==================================================================
poll_us        10         driver's choice
hr_us          1 s        GHC.HR clears (section 10.4.3)
cr_us          500 ms     PxCMD.CR clears after ST = 0 (section 10.3.2)
fr_us          500 ms     PxCMD.FR clears after FRE = 0 (section 10.3.2)
clo_us         500 ms     PxCMD.CLO clears (driver's choice)
link_us        10 ms      PxSSTS.DET = 3 (driver's choice)
bsy_us         31 s       PxTFD.STS BSY = DRQ = 0 after link up (driver's choice)
cmd_us         30 s       a command, where the driver waits for one itself (READ LOG EXT)
comreset_us    1 ms       PxSCTL.DET = 1 held (section 10.4.2: at least 1 ms)
============== ========== ==================================================================

Sequences
---------

``fa_ahci_init``
  Stores the host interface and timeouts; no access.

``fa_ahci_hba_reset`` (section 10.4.3)
  GHC.AE = 1, GHC = AE | HR, poll until HR reads 0, GHC.AE = 1 again, then read CAP, PI,
  CAP2 and VS; the number of ports and slots come from CAP.NP and CAP.NCS. GHC.IE stays 0
  (``fa_ahci_irq_global`` sets it). In this block GHC.HR also makes every port send a
  COMRESET (doc/registers.rst, "GHC.HR sequence").

``fa_ahci_port_alloc``
  Allocates and clears the command list (1 KB, 1 KB aligned), the received-FIS region
  (256 bytes, 256-byte aligned; FIS-based switching is not used), one command table per
  implemented slot (128-byte aligned, 0x80 + 16 bytes per PRD entry, ``max_prds`` entries)
  and a 512-byte log buffer. Memory only.

``fa_ahci_port_init`` (section 10.1.2)
  Stops the port if it runs (``fa_ahci_port_stop`` with FIS receive off), programs PxCLB,
  PxCLBU, PxFB, PxFBU, clears PxSERR and sets PxCMD.FRE, so that the device's signature FIS
  lands in the region.

``fa_ahci_port_start`` (section 10.3.1)
  Refuses unless FRE = 1 and CR = 0; polls PxSSTS.DET = 3, then PxTFD.STS BSY = DRQ = 0;
  clears PxSERR, PxIS and the port's IS bit; writes PxIE; sets PxCMD.ST.

``fa_ahci_port_stop`` (section 10.3.2)
  PxCMD.ST = 0 and poll CR = 0 (the HBA clears PxCI and PxSACT); optionally FRE = 0 and poll
  FR = 0. FRE is only cleared after CR reads 0.

``fa_ahci_port_comreset`` (section 10.4.2)
  With ST = 0: PxSCTL.DET = 1 for ``comreset_us``, DET = 0, poll DET = 3 and BSY = DRQ = 0,
  clear PxSERR.

``fa_ahci_build`` (sections 4.2.2, 4.2.3)
  Writes the slot's CFIS, PRD table and command header. Checks: each PRD's address has bit 0
  clear (2-byte aligned), its byte count is even and 2 bytes to 4 MB, the entries fit the
  command table, and their sum covers the command's transfer. A PRD entry holds DBA, DBAU,
  and DBC = bytes - 1 with the I bit in bit 31. The header has CFL = 5, W for writes,
  PRDTL, PRDBC = 0, CTBA/CTBAU; A, P, R, B, C and PMP are 0. CFISes (Serial ATA
  specification, Register FIS host to device; ATA command set):

  * READ/WRITE DMA EXT (0x25/0x35): C = 1, device 0x40, 48-bit LBA, sector count (65,536 is
    sent as 0), features 0;
  * READ/WRITE FPDMA QUEUED (0x60/0x61): the sector count in the features, the tag (= slot)
    in count bits 7:3, device 0x40 (FUA 0), priority 0;
  * READ LOG EXT (0x2F): log address in LBA 7:0, page 0, one sector (PIO data-in).

``fa_ahci_issue``, ``fa_ahci_issue_ncq`` (sections 5.3.2, 3.3.13, 3.3.14)
  Non-queued: one PxCI write with the slot mask. Queued: PxSACT first, then PxCI; refused
  when CAP.SNCQ = 0. Both refuse when ST = 0.

``fa_ahci_wait``
  Polls PxCI (and PxSACT for queued slots), then PxIS. When a bit of TFES, HBFS, HBDS, IFS,
  OFS or PRCS is set it returns ``FA_ERR_DEVICE`` (TFES) or ``FA_ERR_HOST`` and clears
  nothing, with PxIS, PxTFD, PxCI, PxSACT, PxSERR and PxCMD in the status. When every slot
  of the mask reads 0 it clears the PxIS bits it read and the port's IS bit and returns
  ``FA_OK``. PxCI is read before PxIS because the HBA clears a PxCI or PxSACT bit no later
  than it sets the PxIS bit that reports it (doc/architecture.rst); a PxIS bit that rises
  after the read stays set for the next wait.

``fa_ahci_recover`` (section 6.2.2)
  Records PxCI, PxSACT, PxIS, PxCMD (CCS: the failing non-queued slot) and PxSERR; PxCMD.ST
  = 0 and poll CR = 0; clear PxSERR, PxIS and the IS bit; if PxTFD.STS BSY or DRQ is set,
  PxCMD.CLO when CAP.SCLO = 1 (poll CLO = 0 and BSY = DRQ = 0), else a COMRESET; PxCMD.ST =
  1. When queued commands were outstanding (section 6.2.2.2) it then issues READ LOG EXT
  page 10h in a slot the caller names and reads the failed tag, its status and error from
  the log (byte 0 bits 4:0 tag, bit 7 NQ; bytes 2 and 3 status and error); reading the log
  also ends the device's NCQ error state. PxCI and PxSACT read 0 afterwards: which commands
  to reissue is the caller's decision (the status holds what was outstanding).

Not in the driver: interrupt handling (it polls; PxIE and GHC.IE can be set for a handler of
the caller's), FIS-based switching and port multipliers, ATAPI, PIO commands other than READ
LOG EXT, hot plug, link power management, command completion coalescing and the vendor QoS
registers (the register header has their fields).

Use in the testbench
--------------------

Row ``sw_drv`` (build ``tb_ss1``) and ``sw_drv.bd.xr9`` (build ``tb_bd``, random initial
state) run the driver in the top-level bench against the real register path (the AXI4-Lite
driver ``u_axil``) and the AXI4 memory model ``u_mem``. The C files are in ``dv/tb/tb.f``, so
every top-level build links them.

**Why a coroutine.** A register access through ``u_axil`` takes simulated time. Verilator
5.052 rejects an exported task with timing controls ("Unsupported: Timing controls inside
DPI-exported tasks", also under ``--timing``), so the driver cannot call an SV task that
waits for clock edges. The glue ``dv/tests/sw_drv/fa_sw_drv_dpi.c`` therefore runs each driver
call as a coroutine on its own stack (POSIX ``ucontext``, in the glue only): the host
interface's ``reg_rd32``, ``reg_wr32`` and ``delay_us`` store a request and switch back to the
SV caller of ``fa_sw_drv_resume``; the SV task ``swdrv_op`` performs the request (register
access through the software layer's AXI4-Lite path, or a wait of 500 core cycles per
microsecond) and resumes the coroutine with the read data. ``mem_rd32``/``mem_wr32`` call
exported SV functions that use the memory model's backdoor (no simulated time, as the SV
software layer builds its structures); ``dma_alloc`` is a bump allocator over the first
256 KB of the port's test area. The driver code is unchanged: the alternative, a driver
written as a step function fed with the previous access's result, would have made every poll
loop a state machine on the SoC too.

**What the test checks** (expected values from the bench, not from the driver), on the last
port (port 0 in ``tb_ss1``, port 1 above 4 GB in ``tb_bd``):

#. HBA reset: return code; CAP.NP and CAP.NCS against the configuration, CAP.S64A and
   CAP.SCLO = 1, PI, VS = 1.3.1; GHC.AE = 1, HR = 0, IE = 0.
#. Bring-up: the driver's command list, FIS region and command tables aligned and inside its
   window; they are registered with the reference model and the stray-write checker (FIS
   region; per command its PRD ranges and PRDBC dword, as the SV software layer does);
   PxCLB/PxCLBU/PxFB/PxFBU, PxCMD ST/FRE/FR/CR, PxSSTS, PxSIG, PxTFD, PxSERR = 0, PxIS = 0 and
   the FIS region (signature) against the model.
#. Five WRITE DMA EXT / READ DMA EXT pairs (3 to 33 sectors, 1 to 5 PRDs of uneven even
   sizes, some across a 4 KB boundary, some with the I bit) built, issued and waited for by
   the driver. The header, CFIS and PRD table it wrote are compared with the bench's own
   encoding (``fa_tb_cmd``); then every check of a completed command of the SV software
   layer (buffers and guards, media, PRDBC, FIS region, completion seen by the ordering
   checker, bytes written per PRD range), the PxIS bits the driver saw and cleared against
   the model's PxIS, PxTFD, PxCI, PxSERR, the interrupt line low after the driver's clear,
   and the read-back equal to the written bytes.
#. Two device errors (drive knobs of doc/dv_drive.rst): a WRITE DMA EXT aborted at once
   (status 0x51, error ABRT) and a READ DMA EXT that fails after 1 KB with BSY still set in
   the status (0xD1, UNC), so the driver must use PxCMD.CLO. Checks: the wait returns
   ``FA_ERR_DEVICE`` with the model's PxIS (TFES), PxTFD and PxCI; FIS region, buffers and
   media as predicted; the recovery returns ``FA_OK``, used CLO exactly when BSY was set, no
   COMRESET, no NCQ tag; PxCMD.CR fell with no AXI transaction open or offered; afterwards
   ST, FRE, FR, CR 1 and CLO 0, PxCI, PxIS, PxSERR 0, PxTFD BSY and DRQ 0; a WRITE/READ pair
   then completes.
#. Stop with FIS receive off: ST, FRE, FR and CR read 0.

The bench's end-of-test checks follow as in every top-level test: no AXI transaction open, a
final comparison of all watched memory, FIS regions and media, no error from the drive, PHY,
AXI-Lite driver, AXI monitor or scoreboard.

**Not tested.** The NCQ path (``fa_ahci_issue_ncq``, completion by PxSACT in
``fa_ahci_wait``, ``fa_ahci_cfis_fpdma``, and READ LOG EXT page 10h in ``fa_ahci_recover``)
is written and compiled but not run by any test: CAP.SNCQ still reads 0 (the block's
queued-command rows pass, one required corner case does not), so ``fa_ahci_issue_ncq`` would
refuse. Also
not run: the COMRESET branch of the recovery (CAP.SCLO = 1 here), ``fa_ahci_port_comreset``,
the timeout paths, and the HBFS/HBDS/IFS returns of ``fa_ahci_wait``. The driver has not run
on hardware.

**What was run.** ``make lint-sw`` passes. Rows ``sw_drv`` (build ``tb_ss1``) and
``sw_drv.bd.xr9`` (``tb_bd``) ran in ``make test`` on 2026-12-19 and failed right after the
driver's port start: every check before passed (HBA reset, CAP/PI/VS, structure alignment,
PxCLB/PxFB, PxCMD, PxSSTS, PxSIG, PxTFD, PxSERR, PxIS), then the received-FIS region held no
signature D2H FIS where the test predicted one. The test predicted it from a PxSSTS read
taken several register accesses before the driver sets FRE, so the signature could arrive
before FIS receive was on. The test now waits until the HBA has taken the signature
(PxTFD loaded, BSY clear) before the driver's port initialization, so the signature is
never in the region; that version has not been run yet. The DMA, error and recovery steps
have therefore not run. Both rows are in ``dv/tests/known_issues.list``. Rows ``link_up`` and ``dma_rw`` pass on the
same ``tb_ss1`` build with the C files linked in; row ``sw_header`` passes.
