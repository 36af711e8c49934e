Test plan
=========

This chapter lists what the top-level tests check, on which configuration and seeds, the
functional cover points, and how each performance target of doc/architecture.rst is measured.
Each entry is marked **exists** (in the suite, ``dv/tests/tests.list``) or **planned**. Unit
testbenches (link layer, DMA engine, arbiter, async FIFO, register unit) have their own
chapters; the register tests at the top level are listed in doc/registers.rst's test rows.

Environment
-----------

``dv/tb/fa_tb_top.sv`` instantiates ``fa_ahci_flat`` with a test configuration: a copy of
``FA_CFG_STORAGE_SERVER`` (default) or ``FA_CFG_BOOT_DRIVE`` (``+define+FA_TB_BOOT_DRIVE``,
build ``tb_bd``) with the OOB timeouts shortened (every OOB timeout 4,000 link cycles;
COMRESET and COMWAKE keep their shipped 480 and 240 link cycles, which the PHY model checks
against the Serial ATA OOB windows, doc/dv_drive.rst), so that a link is up a few thousand
core cycles after reset. Around
it: the AXI4 memory model with its protocol monitor (``u_mem``, ``u_mem.u_mon``), the
AXI4-Lite driver (``u_axil``), the interrupt monitor (``u_irq``), and per port a PHY model and
a drive model (doc/dv_axi.rst, doc/dv_drive.rst). The core clock is 500 MHz, each PHY clock
150 MHz.

Completion-ordering checker (``dv/tb/fa_tb_order_chk.sv``, ``u_order``). It watches the AXI4
write channels and probes the register unit's PxCI, PxSACT, PxIS and PxCMD.CR of every port
(the values software reads; probes are for checking only) and the interrupt lines. The
software layer registers, per issued command (port, slot), its PRD ranges and its header's
PRDBC dword, and per port its received-FIS region. B responses are matched to AW handshakes
per ID in issue order. When a PxCI or PxSACT bit of (p, s) clears, every write accepted
before whose AW span overlaps an area of (p, s) or port p's FIS region must have had its B;
the same holds for the FIS region when a FIS-reporting PxIS bit (DHRS, PSS, DSS, SDBS, TFES)
rises, and when ``irq_port_o[p]`` or ``irq_o`` rises for the areas of slots already
completed. The check of a clock edge sees only the handshakes of earlier edges, so a B in
the same edge as the clear counts as late. A violation fails the test with the address, ID,
slot and cycles. This is the requirement's completion-ordering rule, which the memory model
alone cannot show (it stores write data when a beat is accepted). The software layer also
requires, per completed command, that the checker saw its bit clear and that exactly the
transfer's bytes were written into its PRD ranges (none for a write).

Stray-write checker (same module). Every AW span must overlap a registered area and every
byte with its WSTRB bit set must lie inside one; anything else (a FIS at a wrong offset, a
PRDBC in the wrong header, data beyond the PRD ranges) fails the test at once, whether or not
a later comparison looks at that address. The areas of a completed command are dropped when
the next command of its port is registered.

Planned: show that both checkers fail on planted faults in a copy of the RTL (the
received-FIS fence released one write response early in ``fa_rfis``; the D2H Register FIS
written at a wrong offset) with ``dma_rw.bd`` and ``dma_rw_random.bd`` (out-of-order B
responses are needed for the first fault to become visible). Not run yet.

The checker also records, per port, the cycle in which PxCMD.CR fell and what the AXI port
held open and offered in that cycle; the stop tests check that record (doc/err.rst: CR falls
with the PxCI clear, after the drain).

Builds of the top level (``dv/tests/builds.list``):

========= ============================================ ==========================================
build     configuration                                rows
========= ============================================ ==========================================
tb_ss1    storage-server with one port                 functional rows of the storage-server
          (``-DFA_TB_PORTS=1``): 32 slots, 16 FBS      configuration (bring-up, commands, stop,
          contexts, 128-bit AXI, 32/32 outstanding,    errors, COMRESET)
          8 KB / 2 KB FIFOs, as shipped
tb_ss     storage-server, all eight ports              all_ports, pxci_latency, the
                                                       throughput, QoS and latency rows and
                                                       the register rows (``reg_*``)
tb_bd     boot-drive (``-DFA_TB_BOOT_DRIVE``)          every boot-drive row, with the
                                                       boot-drive register rows
========= ============================================ ==========================================

Every top-level build holds every test, the register tests included (they were a separate
pair of builds until their define was dropped, which saved two top-level compiles).
``FA_TB_PORTS=N`` overrides only ``num_ports``; the register map (CAP.NP, PI) follows it. The
one-port build exists for simulation speed: per core cycle the eight-port design costs about
eight times the one-port design, and the functional tests use one port at a time.

PHY clock phases: the first edge of port *p*'s PHY clock is at ``137 + 411 * p`` ps, each
port in its own phase against the core clock; ``+phy_offset_ps=N`` (port 0, above 100) and
``+phy_skew_ps=N`` change it per run. The 6,667 ps PHY period drifts against the 2 ns core
period, so a long run crosses every phase between the core and the PHY clocks; the one-port
build sees only port 0's start phase, and ``link_up.ph548`` runs it at port 1's.

Simulation speed, core cycles per second of CPU time (one thread; measured on a host loaded
about four times over, so only the ratios are firm):

=============================== ============= ============ ==================================
build, run                      before        after        note
=============================== ============= ============ ==================================
tb_ss, dma_rw (first 100,000    3,770         4,450        eight ports
cycles)
tb_ss1, dma_rw (288,615 cycles) --            56,700       one port; 15 times the eight-port
                                                           build
tb_bd, dma_rw.bd                --            35,200       two ports
=============================== ============= ============ ==================================

Bench change behind the eight-port gain: every register access goes through one request
server in the software layer that calls the AXI4-Lite driver's tasks. Verilator inlines a
task into each call site, and each of the several hundred copies of the driver's
nonblocking assignments added flags that were tested at every core edge (about 10% of the
eight-port run time). What remains is the design itself: the eight ports' logic (about 55%
of the time), the sampling of the design's assertion variables (17%, done by Verilator at
every time step) and the memory model's byte-wise associative array. Putting all PHY clocks
in one phase (fewer time steps) was measured and gave nothing (22.49 s against 22.48 s), so
the ports keep their own phases. Profiles: ``perf record`` on the simulation binary.

Build and CI cost
-----------------

CPU time (user + system) is what CI on a two-CPU machine pays; ``dv/run_tests.py`` prints it
for every build and row and in total, and ``dv/tests/cpu_seconds.list`` keeps the figures it
orders the work by. What the build flow does to keep it down:

* The register tests are compiled into every top-level build; their rows run on ``tb_ss``
  and ``tb_bd`` (the eight-port and boot-drive builds they ran on before, with a define),
  so two top-level compiles are gone.
* Verilator's output is not concatenated (``--output-groups 0``) and its functions are split
  (``--output-split 20000 --output-split-cfuncs 5000``), so a build's C++ compile spreads
  over every free CPU: builds and rows share one GNU make jobserver of one slot per CPU.
* The completion-order checker's loops over ports, slots and AXI IDs are kept as loops
  (``verilator unroll_disable``). Unrolled, with its check inlined into each (port, slot)
  copy, they made one C++ function of about 189,000 lines in ``tb_ss`` (18 MB, several
  minutes of gcc at ``-O1``); the generated C++ of ``tb_ss1`` fell from 81 MB to 72 MB.
* The register unit bench builds (``regs_unit_ss``, ``regs_unit_bd``) compile at ``-O0``:
  their rows take seconds, their compile at ``-O1`` took minutes (table below).
* ccache, where installed, holds Verilator's runtime library (about 17 s of CPU per build,
  ``verilated.cpp`` 10 s, threads 4 s, timing 3 s), so the 23 unit builds compile it once.
* ``make lint``, ``make elab`` and ``make formal`` run their jobs in parallel; the proofs of
  the round-robin arbiter and both FIFOs use PDR (``abc pdr``), the AXI ID pool and
  outstanding-cap proofs keep k-induction, which is faster there (for 32 IDs, 102 s against
  more than 25 minutes unfinished with PDR).

Measured (CPU seconds; host loaded about five times over, so CPU time is inflated by
contention and wall time means little):

============================== ============== ============= ================================
target or build                 before         after         how measured
============================== ============== ============= ================================
``make lint``                  98             97            ``/usr/bin/time make lint``
                                                            (``-j2`` after)
``make elab``                  172            68            ``/usr/bin/time make elab``
                                                            (after: ``-j2``, 71 s wall); the
                                                            before figure had a second copy
                                                            running beside it; read_slang is
                                                            65% of storage-server
``make formal``                932            104           ``/usr/bin/time make formal``
                                                            (after: ``-j2``, 133 s wall, all
                                                            20 tasks PASS)
``make formal``, common cells  1,302          163           sum of sby's per-task process
                                                            times, 12 tasks
``make formal``, AXI jobs      204            (unchanged)   as above, 8 tasks
build ``regs_unit_bd``         779 (``-O1``)  141 (``-O0``) runner line at ``-O1`` (518 for
                                                            ``regs_unit_ss``), then Verilator
                                                            and make by hand at ``-O0``; one
                                                            110,000-line test coroutine (the
                                                            tasks inlined) is most of it
row ``reg_unit_random.bd``     4.6            12.3          the simulation binary by hand
row ``reg_unit_access.bd``     1.7            3.4           the simulation binary by hand
build ``async_fifo_d16``       28.6           8.3           before: ``verilator --binary`` by
                                                            hand; after: runner, runtime
                                                            library from ccache
``link``, ``sw_header``        --             112, 28       runner, 2 slots (15 rows of
                                                            these and three small builds:
                                                            175 s of CPU, 235 s wall)
build ``tb_ss1``               --             569 + part    runner, 2 slots: 569 s for the
                                                            last 70 of its 92 objects and
                                                            the link (the first 22 came from
                                                            a stopped run); rows ``link_up``
                                                            0.1, ``irq_latency`` 2.8,
                                                            ``dma_rw`` 10.0 (all PASS)
unit build, runtime library    17             0 after the   gcc on the three runtime files;
                                              first build   ccache hit
============================== ============== ============= ================================

Whole run of the merged tree (``bash .ci/run`` up to ``make test``, eight CPUs, 2026-12-19):
40.7 minutes of wall time, 16,056 CPU-seconds, of which builds 13,878 (``tb_ss`` 5,504,
``tb_ss1`` 3,687, ``tb_bd`` 3,391) and rows 2,178. The three top-level builds' C++ compile
dominates: the test tasks become very large coroutine functions. Not measured: the whole CI
command on two CPUs (by the figures above it would take over two hours). Open: ``dma_rw`` on ``tb_ss1`` ran 288,653 cycles in 9.9 s of CPU (29,100 cycles per
second), half the 56,700 of the table above; whether the output splitting, the order
checker's loops or the host's load costs it has not been measured.
``dv/tests/cpu_seconds.list`` holds only the figures measured; the runner estimates the rest
(a row at a quarter of its time limit, a top-level build at 1,200 s, a unit build at 60 s).

Features and tests
------------------

==================== ========================================================= ====== ===========
test                 checks                                                    config status
==================== ========================================================= ====== ===========
link_up              every port: PxSSTS DET 3 / SPD 3 / IPM 1; signature in    both   exists
                     PxTFD (0x0150), PxSIG (0x00000101) and at 0x40 of the
                     FIS region; PxCMD.FR; PxSERR exactly DIAG.X/W/N, PxIS
                     PCS/PRCS; one signature per drive; ST sets CR
identify             IDENTIFY DEVICE by PIO Setup: 512 bytes over two PRDs     both   exists
                     equal the drive's data, guards untouched; PIO Setup FIS
                     at 0x20; no D2H; PRDBC 512; PxIS PSS (+DPS); PxTFD 0x50;
                     interrupt; checksum and capacity words
dma_rw               WRITE then READ DMA EXT of the same LBAs: 1, 8, 16, 33    both   exists
                     and 256 sectors (128 KB); 1 to 16 PRDs, 2-byte aligned,
                     4 KB crossings, I bits; media, buffers, FIS region,
                     PRDBC, PxIS DHRS/DPS, PxTFD, interrupt, read-back
dma_rw_random        random READ/WRITE DMA EXT batches of 1-3 slots, 1-256     both   exists
                     sectors, 1-16 random PRDs (2-byte aligned, across 4 KB,   (seeds
                     larger than the transfer for reads), random ports; AXI    1-6)
                     latency, ready backpressure, out-of-order/interleaved
                     reads, out-of-order B; AXI-Lite delays; drive Data FIS
                     size and HOLDp; polling (odd seeds) or interrupt wait
all_ports            all ports at once: IDENTIFY, 64- and 9-sector WRITE/READ  both   exists
                     pairs per port in parallel, memory latency 10-200
pxci_latency         PxCI W handshake to the first H2D FIS dword in the        ss     exists
                     transmit FIFO at 200-cycle memory latency (target         (bd:
                     below); PHY-pin time reported                             report)
sig_reset            per port, four rounds: ST off, new drive signature (disk, both   exists
                     ATAPI, port multiplier; I bit on/off), COMRESET by
                     PxSCTL.DET with SPD limit none/Gen1/Gen2/none; during
                     DET = 1: PxSSTS.DET 1, PxTFD 0x7F, PxSIG 0xFFFFFFFF;
                     after: PxSSTS DET 3 / SPD limit / IPM 1, PxSIG, PxTFD
                     0x0150, FIS region, PxSERR X/W/N exactly, PxIS PCS/PRCS
                     (+DHRS), one drive reset, one signature, one PHY lock;
                     then a READ DMA EXT at that speed
stop_idle            per port: ST cleared on an idle port: CR reads 0, PxCI,   both   exists
                     PxSACT 0, no AXI open in the cycle CR falls; PxCI
                     written while ST = 0 reads 0
                     and sends nothing; ST = 1, WRITE/READ pair and read-back
stop_write           ST cleared in a 128 KB WRITE DMA EXT with AXI reads open  both   exists
                     (latency 200-300): CR 0 within 50,000 cycles; in the cycle
                     CR falls no AXI transaction open and no AxVALID/WVALID
                     (probe); PxCI/PxSACT 0,
                     the write really interrupted, host memory untouched;
                     COMRESET recovery, signature, ST = 1, WRITE/READ pair
stop_read            ST cleared in a 128 KB READ DMA EXT with AXI writes open: both   exists
                     as stop_write; every PRD byte holds its old value or its
                     stream byte, some but not all arrived, guards untouched,
                     no write after CR = 0 (buffers frozen to the end)
dev_err              D2H with ERR: a WRITE aborted at once (0x51/0x04) and a   both   exists
                     READ failing after 1 KB (0x51/0x40): PxIS TFES only (no
                     DHRS: AHCI RegFIS:Entry -> ERR:FatalTaskfile), PxTFD,
                     FIS region, PxCI keeps the slot, CR 1, PxSERR 0,
                     interrupt; read data 1 KB exactly; a second command is
                     not sent (20,000 cycles); recovery ST off / clear / ST
                     on, then WRITE/READ pair
reg_*                register reset values, access types, GHC.HR, IS and       both   regtest
                     interrupt lines (register model fa_reg_model)                    rows
ncq_rw               one queued write, one queued read of the same sectors      both   passes
                     (read-back), a read and a write outstanding together with
                     I = 1 in the releasing D2H: memory, media, DSFIS/SDBFIS/
                     RFIS, PxCI at release, PxSACT at SDB, PxIS, PxTFD, IRQ
ncq_depth            every slot queued at once (32 / 8 in bd), drive order       both   passes
                     random, LBA elevator, newest first; all tags outstanding
                     at the drive, completion order differs from arrival
ncq_sdb              SDBs clearing four PxSACT bits at once with I = 1 and      both   passes
                     I = 0 (no SDBS); SDB with N: PxSNTF bit 0, cleared by W1C
ncq_ofs              DMA Setup rounds of 3000, 12,004 and random 4..6000 bytes  both   passes
                     interleaved over four tags, PRD entries of 1534/2050/4096
                     bytes across 4 KB: offsets not multiples of 512 or of the
                     entries; writes with auto-activate on and off; read-back
ncq_err              SDB with ERR for one of six queued reads: TFES, PxTFD,     both   passes
                     PxSACT keeps the failed and aborted tags, no new command;
                     recovery ST/CR/clear/CLO if BSY/ST, READ LOG EXT 10h
                     names the tag (page checked byte for byte), reissue
ncq_rerr             (required) CRC error on a Data FIS of slot 1 with slots    both   passes
                     2, 3 outstanding: R_ERRp, ERR.T/DIAG.C/DIAG.H, IFS, no
                     completion after it, only slot 1's buffers hold the
                     frame, AXI idle, held command; log, reissue
ncq_coll             (required) SDB clearing PxSACT[a] against a PxSACT or      both   fails
                     PxCI write of slot b, and the releasing D2H clearing
                     PxCI[a] against a PxCI write, swept over -6..+6 cycles
                     (-3..+3 in bd) from the measured clear; a cleared bit never
                     reads 1 again, the written bit reads 1, model checks
ncq_random           random queued batches (1..NS slots, orders, rounds, A,     both   passes
                     SDB batching and I bits, Data FIS size, HOLDp) with AXI
                     backpressure, random latency, reordering; fixed seeds
ncq_mixed            queued and non-queued in one issue and behind each other:  both   passes
                     order at the drive follows the barriers, no rejection
ncq_sched            31 queued slots (7 in bd) over four classes and three      both   passes
                     ages behind a non-queued read: pick order at the PHY
                     against fa_tb_model.predict_sched, AGE 0, 2 and 6
pio_out              WRITE SECTORS EXT of 1 and 5 blocks, WRITE MULTIPLE EXT    both   passes
                     of 10 sectors in blocks of 4: PSS, DHRS, PRDBC, read-back
atapi                signature EB14h, PxCMD.ATAPI, PACKET READ(10) from ACMD    both   passes
                     with a DMA and a PIO data phase (byte count limit 4096)
ufis                 unknown FIS of 6 and 20 dwords: UFIS (first 64 bytes),    both   fails
                     DIAG.F, UFS, the port goes on; UFS cleared through DIAG.F
ncq_tput             read_tput with 32 queued READ FPDMA QUEUED of one 8 KB     ss     passes
                     Data FIS per port, measured as read_tput; target 95%
fbs_*                port multiplier model, FIS-based switching, device error  ss     planned
                     isolation, PxFBS.DEC
qos_share.*          8 ports saturated at AXI half throughput: granted bytes   ss     exists
                     per port against weighted max-min fair shares capped at
                     the measured link demand (.rd, .wr, .mix, .unequal);
                     AxQOS of every burst
qos_urgent           urgent port's request-to-AxVALID wait, reads and writes,  ss     exists
                     under saturation and with every other ID held
qos_bucket           token-bucket rate of one port, alone and with the other   ss     exists
                     seven saturating
qos_deadlock         stalled port with its IDs held (B held; drive HOLDp       ss     exists
                     mid-frame): others keep their rate, recovery, PxCMD.ST
                     clear releases every ID with nothing left open
qos_write_tput       8 ports streaming 8 KB Data FIS writes: payload rate per   ss     exists
                     port at the drive, ratio to raw Gen3 (reported only)
qos_class            class pick within a port under a deep low-class NCQ       ss     planned
                     backlog: command-FIS order and completion latency of
                     high-class commands (needs queued commands in the drive)
read_tput            8 ports streaming 8 KB Data FIS reads at Gen3: one READ   ss     exists
                     DMA EXT of 7 Data FISes per port, 6 measured at the PHY
                     receive pins against an ideal host (drive link counters)
irq_latency          D2H FIS write response to interrupt, coalescing off:      ss     exists
                     READ/WRITE DMA EXT of 1-16 sectors, PxIE all and DHRS
err_*                exists as hbd, hbf, crc_rx, rerr_tx, hold, code_err,      both   exists
                     collision (one code_err row is a known issue); hbf and
                     hbd also with the other response (rows hbf.slverr,
                     hbd.decerr); planned: overflow, TFES from SDB
err_prdbc            DECERR/SLVERR on the PRDBC write of a READ (HBFS, DPS,    both   passes
                     DHRS, ERR.E, PRDBC unchanged, data in place, command
                     held) and of a WRITE; recovery and a WRITE/READ pair
err_comreset_busy    PxSCTL.DET = 1 with ST = 1 during a 128 KB WRITE (AXI     both   passes
                     reads open) and a 128 KB READ (writes open): AXI drains
                     within 20,000 cycles of DET = 1 and stays quiet, both ID
                     pools full, the slot not reported complete; after DET = 0
                     the link and signature return; ST = 0: CR 0, nothing
                     open at the CR fall, PxCI/PxSACT 0, no AXI afterwards;
                     read bytes old or stream; restart and a WRITE/READ pair.
                     The variant with NCQ slots active is not built (no NCQ
                     drive model on this bench yet)
err_coll_hold        X_RDYp collision while the receive FIFO is d entries      both   fails
                     above the HOLD watermark (writes stalled, unknown FISes
                     fill the FIFO, sized from the link-side free count),
                     d = 0, 1, 2, 3, 4, 6, 10, 20: collision seen, every
                     drive frame R_OKp (no overflow), host CFIS after the
                     drive's frame, one FIS write per unknown FIS, PxSERR
                     DIAG.F only, read completes
err_serr             ERR.M (PhyRdy drop and recovery: DIAG.N, ERR.C, ERR.M,    both   passes
                     PRCS), ERR.P and DIAG.T (Data FIS out of place: IFS,
                     fatal), DIAG.S (EOFp outside a frame, port goes on);
                     PxSERR exact after each
err_hr_busy          GHC.HR while every port runs a 64 KB READ: HR reads 0,    both   passes
                     AXI idle and quiet, ID pools full, registers at reset
                     values, read bytes old or stream; set up again and a
                     WRITE/READ pair per port (tb_ss1 and tb_bd; the
                     eight-port build is not run)
oob_stepdown         PHY refusing rates: Gen3, Gen2, Gen1 tried in order with  both   passes
                     SPD 0; Gen2, Gen1 with SPD 2; SPD 2 with a device that
                     refuses Gen2; SPD 2 and 1 with a Gen3 device; rate_sel
                     never above the SPD limit; PxSSTS SPD/DET/IPM; traffic
                     at Gen1 and Gen2
oob_offline          PxSCTL.DET = 4 from a running link and during COMRESET:   both   passes
                     PxSSTS DET 4, no OOB burst for 20,000 cycles, DIAG.N,
                     PRCS; DET = 0 brings the link back
oob_cominit          unsolicited COMINIT, idle and during a 64 KB READ:        both   fails
                     DIAG.X, PCS, interrupt, link back with a new PxSIG, port
                     halted (CR 1, command held), AXI drained; recovery
oob_hotplug          removal: DIAG.N, ERR.C, PRCS, interrupt, PxSSTS DET 0,    both   passes
                     port halted, AXI idle; insertion: DIAG.X, PCS, link and
                     signature back; recovery and a WRITE/READ pair; twice
oob_window           the block's last COMRESET/COMWAKE had six bursts or more; both   passes
                     eight COMRESETs with the drive's OOB signals anywhere in
                     the windows; a line with the host's gaps at 210% (out of
                     window): rejected, DET 1, then the block's own retry
                     brings the link up once the line is repaired
ccc_count            CC = 3 and CC = 1, TV = 0: no port interrupt for          both   fails
                     coalesced DHRS/DPS, IS.INT and irq_o at the CC-th
                     completion, INT RW1C; EN = 0 gives the port interrupt
ccc_timeout          CCC_TICK = 250, TV = 4: INT 1,000 cycles after the        both   fails
                     completion (-2 .. +16); count interrupt stops the timer;
                     the next completion restarts it; CCC_TICK = 100
ccc_cc0              CC = 0: only the timeout (TV = 40 x 500 cycles) raises    both   fails
                     INT, 20,000 cycles after the first of six completions
ccc_ports            CCC_PORTS = port 0, both, port 1 (boot-drive): counted    bd     passes
                     and per-port completions kept apart
oob_spinup           strap +sss=1: CAP.SSS 1, SUD 0, no OOB burst in listen    both   passes
                     mode, COMINIT there gives DIAG.X/PCS and DET 1 only; SUD
                     0 to 1 per port in turn spins it up alone; WRITE/READ
                     pairs; after GHC.HR SUD 0 and silence again
err_random           random error injection on fixed seeds with traffic        both   planned
==================== ========================================================= ====== ===========

Status column: **passes** or **fails** as in the ``make test`` run on the merged tree of
2026-12-19 (storage-server eight ports, one port and boot-drive); rows that fail are in
``dv/tests/known_issues.list`` and the README's known-issues list with their reason. After
that run the PHY model's OOB line, the link bench's reset test and ``sw_drv``'s signature
wait changed; ``tb_bd``, ``tb_ss1`` and the link rows were rerun with them, ``tb_ss`` was
not. In that rerun ``err_prdbc``, ``err_comreset_busy``, ``err_hr_busy``, ``oob_stepdown``
and ``oob_window`` pass in both configurations (status below).

Rows in ``dv/tests/tests.list``: ``<test>`` on build ``tb_ss1`` (storage-server, one port)
or, for all_ports and pxci_latency, ``tb_ss`` (eight ports), and ``<test>.bd`` on ``tb_bd``
(boot-drive); ``dma_rw_random.s<N>`` / ``dma_rw_random.bd.s<N>`` with ``+seed=N``; rows
ending in ``.xr<N>`` add random initial state (``+verilator+rand+reset+2
+verilator+seed+N``); ``.idle64`` rows set the drive's ``idle_min`` to 64; ``.ph548`` runs
port 0 at a PHY clock phase of 548 ps. The stop and error tests run on the last port
(odd ports have their memory above 4 GB).

Cover points
------------

Covergroup ``fa_tb_cov.cg_cmd`` (``dv/model/fa_tb_cov.svh``), sampled at every completed
command; read from the coverage file (``+verilator+coverage+file+...``, ``--coverage-user``):

* command type: IDENTIFY, READ DMA EXT, WRITE DMA EXT;
* transfer length: 1, 2-8, 9-64, 65-255, 256 (128 KB), above 256 sectors;
* PRD count: 1, 2-4, 5-16, 17 and more;
* buffer alignment: some entry only 2-byte aligned, all dword aligned, all beat aligned;
* a PRD range crossing a 4 KB boundary: no / yes;
* port 0 to 7;
* crosses: command type x length, command type x alignment.

Covergroup ``fa_tb_cov.cg_recovery``, sampled by the directed tests at each event: ST
cleared while idle, during a DMA write (reads open), during a DMA read (writes open); device
error ending a write, ending a read after data; COMRESET with PxSSTS.SPD Gen1, Gen2, Gen3
after it; a PxCI write that must not issue (ST = 0, or a device error not yet recovered).

Every test sets its own cycle watchdog (``set_watchdog``, default 2,000,000 core cycles).

Covergroups of ``fa_tb_cov_ncq`` (``dv/model/fa_tb_cov_ncq.svh``), sampled by the queued-
command software layer (``dv/tb/fa_sw_ncq.svh``) and the ncq tests: ``cg_batch`` queued
commands per batch (1, 2-7, 8, 9-31, 32); ``cg_reorder`` reorder distance (completion
position minus arrival position at the drive: 0, 1-3, 4-15, 16 and more); ``cg_dsetup`` DMA
Setup offset zero or not, not a multiple of 512, direction, auto-activate of writes, cross of
direction and offset; ``cg_sdb`` SActive bits per SDB (0, 1, 2-4, 5 and more);
``cg_collision`` measured offset of the register write from the hardware clear (-4 .. +4
cycles) per kind (SDB against a PxSACT write, SDB against a PxCI write, releasing D2H against
a PxCI write); ``cg_pick`` class and promotion of every scheduler pick.

Planned cover points: Data FIS sizes cut by DMATp, HOLDp during receive and transmit, AXI
error responses per source.

Performance targets
-------------------

Measured at storage-server with the memory model at a fixed 200-cycle latency; a figure that
misses its target fails its test.

PxCI write to the first dword of the H2D Register FIS (exists: ``pxci_latency``)
  Start: the cycle of the AXI4-Lite W handshake of the PxCI write (``u_axil.last_w_cyc``).
  End: the first cycle in which port p's clock-crossing FIFO accepts an entry with ``sof`` and
  FIS type 0x27 in lane 0 (``u_top.g_port[p].u_port.u_cdc``: ``tx_valid_i && tx_ready_o &&
  tx_meta_i.sof``). The two memory round trips are the command-header read and the CFIS read,
  each from its AR handshake to its last R beat, taken from the AXI monitor's transaction log.
  Target: end - start <= 40 + both round trips. Also printed: the time to the first dword
  after SOFp on the PHY transmit pins. Four commands (slots 0 to 3) on an idle port.

Eight-port read throughput (exists: ``read_tput``)
  Each port streams READ DMA EXT of 8 KB Data FISes at Gen3; payload bytes per port divided
  by the cycles from the first to the last Data FIS dword at the PHY receive pins, against
  link payload: the rate the same drive model reaches with an ideal host, one that answers
  X_RDYp with R_RDYp and WTRMp with R_OK at the link's fixed turnaround and never sends
  HOLDp; every slot the host makes the drive wait counts against the host; target 95% per
  port. The fixed turnaround is the PHY model's round trip plus one slot for the host's
  answer: 2 x (``link_delay`` + 2) + 1 = 9 slots of X_RDYp or WTRMp with the model's
  default ``link_delay`` of 2. The ratio to the raw Gen3 payload rate (4 bytes per slot) is
  printed too. All eight ports run one READ DMA EXT of seven Data FISes (one PRD
  entry per 8 KB); the first is the warm-up, the other six are measured. Pins: the frame
  probe ``fa_tb_top.rx_frame_q`` (SOFp to EOFp, FIS type descrambled, cycle and slot of the
  first and last payload dword, HOLDAp slots). Drive: ``link.data_tx_log`` (payload dwords,
  first and last payload slot, slots spent in HOLDAp for the host's HOLDp before and within
  the payload, X_RDYp and WTRMp waits). Reference: the drive's slot span of the measured
  payload less its HOLDAp slots and its X_RDYp and WTRMp slots beyond the fixed turnaround,
  at the slot period seen at the pins (``rtp_ideal``, also used by ``qos_share``). The pins and the drive
  must agree on payload, span and HOLDAp slots, and the measured windows of the ports must
  overlap for three quarters of the shortest. Data checked against the model per command.
  Measured: see the README's figures (``read_tput``); the figure before the ideal-host
  reference (HOLDp slots only) was 100.0% on each port.

D2H FIS EOF to interrupt (exists: ``irq_latency``)
  From the B handshake of the received-FIS write of the D2H Register FIS (AXI monitor log) to
  the rise of ``irq_port_o[p]`` (interrupt monitor); target 30 cycles, coalescing off.
  One port (build ``tb_ss1``), eight commands one at a time: READ DMA EXT of 1 and 16
  sectors and WRITE DMA EXT of 1 and 8 sectors, with PxIE all causes and then DHRS only, no
  PRD I bit, CCC_CTL.EN read back as 0. The start is the later of that B and the last B of
  any write after the PxCI write; the interrupt must rise after it (completion ordering).
  Also printed: EOFp of the D2H FIS at the PHY receive pins to the interrupt. Measured
  (``make test``): 7 cycles for every command.

QoS measurements at the eight-port top (``fa_test_qos_*.svh``)
  Status (``make test``, 2026-12-19): ``read_tput`` (ideal-host reference), ``qos_bucket``
  and ``qos_write_tput`` pass; ``qos_share.*`` miss the 5% target (worst deviations 37.5%,
  41.5%, 37.5% and -14.9%), ``qos_urgent`` and ``qos_deadlock`` do not reach their stimulus
  (known issues). The queued-command drive model now exists (``ncq_*``), so the streams can
  move to queued commands. Common set-up: 200-cycle memory latency, no random backpressure, in-order responses,
  8 KB Data FISes, no drive HOLDp. Streams are non-queued READ DMA EXT (data as AXI writes)
  or WRITE DMA EXT (data as AXI reads) of many 8 KB Data FISes, one command at a time: the
  drive model has no queued commands yet, and ``qos_cmd()`` in ``fa_test_qos_lib.svh`` is the
  one place to switch the streams to READ/WRITE FPDMA QUEUED. Bytes are counted by the AXI
  monitor's byte windows, one per port over its whole memory area, as (AxLEN + 1) x 16 at
  each AR and AW handshake (what the arbiter granted); AxQOS windows over the same areas
  check every burst's AxQOS against the port's PxQOS.AXQOS (distinct per port) in every QoS
  row. Grant-bound probe (``fa_tb_top``, all top-level rows): an eligible request (valid, and
  the arbiter's block, cap, ID and token terms allow it) must be granted within
  ``grant_bound`` eligible cycles (default 4,096; ``qos_share`` sets 4 x (sum of (weight +
  2)) + 64, ``qos_deadlock`` 256), or the test fails.

QoS share (exists: ``qos_share.rd``, ``.wr``, ``.mix``, ``.unequal``)
  Memory half-throughput mode per channel (at most one data beat every two cycles on R and
  on W); ``.mix`` runs even ports with READ DMA EXT and odd ports with WRITE DMA EXT and the
  memory at half throughput overall (one beat every two cycles on R and W together), since
  four Gen3 ports cannot saturate one channel at half throughput; each direction is a group
  of its own. Window: from every port having moved 16 KB for 120,000 cycles, or until a port
  nears the end of its command (commands are sized from a rough estimate so that all end
  soon after the window). Reference: weighted max-min fair shares (water filling) of each
  group's measured total, each port capped at its measured link demand: for READ DMA EXT
  ports the ideal-host payload rate of its drive over the Data FISes inside the window
  (``rtp_ideal``), for WRITE DMA EXT ports the raw Gen3 payload rate (the drive keeps no
  receive records; these weight sets keep every share below it). Target: every port within
  5% (relative). Weight sets: ``.rd`` 3,3,3,3,3,3,2,2, ``.wr`` 2,3,3,3,3,3,3,2, ``.mix``
  3,3,3,2,3,3,2,3 (no port reaches its link rate: ``+qos_uncapped`` fails the row if the
  reference caps one); ``.unequal`` 8,4,2,1,1,1,1,1 on READ DMA EXT, where ports 0 to 2 are
  capped at their link demand and the rest share what is left. At least 200 bursts per port
  in the window.

Urgent grant wait (exists: ``qos_urgent``)
  Port 3 urgent (PxQOS.URG); the other seven load the memory at half throughput overall
  (ports 2, 4, 6 READ DMA EXT, 0, 1, 5, 7 WRITE DMA EXT). The urgent port runs two pairs of
  8 KB WRITE and READ DMA EXT in each of two phases: plain saturation; and with the memory
  holding back the B responses and R beats of every other port until both ID pools are down
  to the URG_IDS reserved IDs (the others hold every ID they may take). Every request of the
  urgent port, from its valid at the arbiter to the first cycle of the AR or AW with its
  address (probe ``axv_wait_q``), reads and writes; target 64 cycles for every sample, with
  at least 20 samples per direction and phase, and in the second phase 20 taken with the
  pools at the reservation.

Token bucket (exists: ``qos_bucket``)
  QOS_TICK 64, port 5 with TBE, RATE 2, DEPTH 16 (0.5 bytes per cycle); memory at half
  throughput per channel. Alone, then with the seven others running READ DMA EXT streams:
  the port's granted bytes in both directions (the bucket is shared) over 48,000 cycles after
  a warm-up; target within 5% of the programmed rate.

Stalled port (exists: ``qos_deadlock``)
  The required corner case "all IDs held by a stalled port", at full memory throughput so
  that every port runs at its link rate; every port capped at 6 read and 6 write IDs. Port 2
  (READ DMA EXT) has its B responses held by the memory until it holds its 6 write IDs;
  port 5 (WRITE DMA EXT) has its drive send HOLDp in the middle of a Data FIS. For 30,000
  cycles: port 2 keeps its 6 IDs, every other port moves at least 95% of the bytes it moved
  in the 30,000 cycles before. The stall ends; every command completes against the model.
  Then port 2 runs another READ DMA EXT, its B responses are held until it holds its 6 IDs
  and PxCMD.ST is cleared: CR must read 1 while the IDs are held, the holds end 5,000 cycles
  later, and in the cycle CR falls port 2 holds no ID and no AXI transaction in its memory
  area is open; COMRESET recovery and a WRITE/READ pair follow. A stalled port's read IDs
  cannot be held from the port side (a port requests a read only with room for all of it),
  so a stalled drive leaves its port holding none; only the memory can hold read IDs, which
  ``qos_urgent`` does.

Class pick within a port (planned: ``qos_class``)
  A deep low-class NCQ backlog on one port with high-class commands issued into it: their
  command-FIS issue order and completion latency must show the class pick. Needs queued
  commands in the drive model; not in the suite until they exist.
