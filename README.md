# Fife-AHCI

An eight-port Serial ATA host bus adapter IP in SystemVerilog: AHCI 1.3.1 register semantics,
32-slot Native Command Queuing per port, FIS-based switching for port multipliers, a 128-bit
AXI4 scatter-gather DMA manager and weighted quality-of-service arbitration across ports, for
RAID and storage-controller chips.

```
   AXI4-Lite ──► fa_regs (global + port registers, IS, coalescing, irq) ──► irq_o, irq_port_o
                    │ reg2hw / hw2reg
   ┌────────────────┴───────────────────────────────────────────────┐
   │ fa_port × NP                                                   │
   │  fa_cmd ─► fa_xport ─► fa_dma ─┐        fa_rfis (write fence)   │
   │  (slot    (port FSM,  (PRD walk,├─► fa_port_mem_mux ─┐          │──► fa_axi_arb ──► AXI4
   │  sched)   fa_fbs ctx) rotator)  │                    │          │   (QoS pick, ID pool,
   │  fa_err (errors, stop)         ◄┘                    │          │    reorder buffer)
   │  ═══ fa_port_cdc: rx/tx FIFOs, status, events (clock crossing) ═ │
   │  fa_link (CRC, scrambler, CONT, HOLD, ALIGN)   fa_oob (OOB)     │
   └──────────────────────────────┬─────────────────────────────────┘
                                  ▼ 32-bit PHY bundle per port on phy_clk[p]
```

## Configurations

| | storage-server | boot-drive |
|---|---|---|
| ports | 8 | 2 |
| slots per port | 32 | 8 |
| FBS contexts | 16 | 2 |
| AXI data width | 128 | 64 |
| outstanding reads / writes | 32 / 32 | 4 / 4 |
| receive / transmit FIFO | 8 KB / 2 KB | 512 B / 512 B |

Top levels: `fa_ahci_storage_server`, `fa_ahci_boot_drive` (rtl/top), file list `rtl/fa_rtl.f`.

## Layout of the repository

rtl/ (one folder per unit, `rtl/pkg` shared package, `rtl/common` common cells and RAM
wrappers, `rtl/common/asap7` simulation models of the ASAP7 macros), dv/ (agents, reference
model, top-level bench and tests, unit benches, formal), doc/ (reStructuredText
specification, one chapter per unit, registers, integration, test plan, synthesis), syn/
(SDC and OpenROAD flow settings), lint/, sw/ (C register header and polled driver,
doc/sw.rst), Makefile.

## Build and test

    TEST COMMAND: make lint && make test && make elab && make formal

- `make lint`: Verilator `-Wall` (with and without assertions) and slang on both
  configurations, Verible's format check on every SystemVerilog file, and the C driver
  compiled as C99 and C++ with warnings as errors (`make lint-sw`).
- `make test`: builds and runs every row of `dv/tests/tests.list` with `dv/run_tests.py`;
  a row passes on exit 0 with its `PASS <row>` line and no FAIL, `%Error` or assertion
  failure. Rows in `dv/tests/known_issues.list` run and are reported, but do not fail the run.
  The runner uses one slot per CPU it may run on (`FA_TEST_JOBS=N` overrides), shares them
  with the builds' C++ compiles through one make jobserver, starts a build's rows as soon as
  that build is done and starts the longest work first (`dv/tests/cpu_seconds.list`). It
  prints the CPU seconds of every build and row and the totals; with ccache installed the
  builds of a run compile Verilator's runtime library once (cache in `build/ccache`). A
  row's limit (third column of the list) is in CPU seconds, with four times that as a wall
  limit, so a loaded machine does not time rows out; each bench's cycle watchdog ends a hung
  test first.
- `make elab`: Yosys (`read_slang`) reads the whole design per configuration and fails on a
  latch, a combinational loop, an undriven or multiply driven net, or any warning.
- `make formal`: SymbiYosys proofs of the round-robin arbiter, both FIFOs, the AXI ID pool
  and the per-port outstanding caps.
- `make lint`, `make elab` and `make formal` run their independent jobs (per configuration,
  per proof) in parallel, one per CPU (`nproc`), unless `-j` is given.
- Not in CI: `make synth`, `make syn-units`, `make pnr` (doc/syn.rst).

## Status

What works is listed only where a row of `make test` (or the named target) shows it; the
rows were run on this tree on 2026-12-19 (`make test`, 182 rows passed), and the fixes made
after that run are named in the known-issues list.

- End to end at the top level, both configurations: link bring-up and signature, IDENTIFY
  DEVICE (PIO in), WRITE DMA EXT then READ DMA EXT with compare (1 sector to 128 KB, several
  PRDs, 2-byte aligned buffers, 4 KB crossings), random batches on fixed seeds, all ports at
  once, random initial state, PxCMD.ST cleared while idle and with AXI reads or writes open,
  a device error in the D2H FIS with recovery, host bus errors (rows `link_up`, `identify`,
  `dma_rw*`, `all_ports*`, `stop_*`, `dev_err*`, `hbf*`, `hbd*`, `crc_rx*`, `hold*`,
  `code_err*`, `collision*`). The bench checks completion ordering (no PxCI/PxSACT clear, FIS-status bit
  or interrupt before the write responses of that slot's data and FIS) and fails on any
  write outside the areas software set up.
- Native Command Queuing at the top level, both configurations (doc/xport.rst, "Native
  Command Queuing and the other protocols"): READ/WRITE FPDMA QUEUED, 32 tags (8 in
  boot-drive) with the drive reordering, DMA Setup rounds with buffer offsets across PRD
  entries and 4 KB, auto-activate on and off, multi-bit SDB with and without the I bit, SDB
  with N (PxSNTF), SDB with ERR and the full software recovery with READ LOG EXT page 10h,
  R_ERRp on a Data FIS with other queued slots active (required corner case), queued and
  non-queued commands mixed, the scheduler's class, age and aging order at the PHY pins,
  random queued batches with random initial state (rows `ncq_rw*`, `ncq_depth*`, `ncq_sdb*`,
  `ncq_ofs*`, `ncq_err*`, `ncq_rerr*`, `ncq_mixed*`, `ncq_sched*`, `ncq_random.*`). PIO
  data-out over several DRQ blocks (`pio_out*`), ATAPI PACKET with DMA and PIO phases
  (`atapi*`). CAP.SNCQ and CAP.SSNTF still read 0: the SDB/register collision row, a
  required corner case, fails (known issues).
- Errors and OOB at the top level: COMRESET and GHC.HR with AXI reads and writes open (the
  required corner case `err_comreset_busy*`, `err_hr_busy*`), SLVERR/DECERR on the PRDBC
  write (`err_prdbc*`), speed step-down within PxSCTL.SPD (`oob_stepdown*`), the PHY model's
  OOB window checks of the block's COMRESET and COMWAKE (`oob_window*`), PxSERR ERR.M, ERR.P
  with DIAG.T, DIAG.S (`err_serr*`),
  PxSCTL.DET = 4 (`oob_offline*`), hot-plug removal and insertion (`oob_hotplug*`),
  staggered spin-up with the CAP.SSS strap and PxCMD.SUD (`oob_spinup*`, CAP.SSS follows
  the strap `cap_sss_i`), SLVERR on the FIS-region write (`hbf.slverr`, `hbf.bd.slverr`).
  Coalescing across the ports of CCC_PORTS (`ccc_ports.bd`); the other coalescing rows fail
  (known issues), so CAP.CCCS reads 0.
- Registers at the top level (`reg_reset`, `reg_access`, `reg_irq`, both configurations) and
  in the register unit bench (`reg_unit_*`, including coalescing count and timer, CCC_TICK
  and the URG_IDS clamp to the ID pool less one); C header against the package (`sw_header`).
- Unit benches: link layer against the drive model's link layer (`link_*`), DMA engine
  against an independent model (`dma_*`), AXI arbiter (`axi_arb_*`, including deadlock with
  a stalled port and a subordinate that waits for WVALID before AWREADY), asynchronous FIFO,
  RAM wrappers on the ASAP7 macro models (`ram_*`).
- C driver `sw/fa_ahci_drv.c` (doc/sw.rst): compiles as C99 and C++ with warnings as errors
  (`make lint-sw`) and runs through DPI-C against the register path and the memory model up
  to the port start; its test rows fail (known issues).

Measured figures (storage-server unless noted):

| target | figure | measured by |
|---|---|---|
| PxCI write to first H2D FIS dword: at most 40 cycles beyond the two memory round trips | 432 cycles with round trips of 200 + 201: 32 beyond | `make test`, row `pxci_latency` |
| eight ports at 95% of Gen3 link payload on 8 KB reads (reference: the same drive with an ideal host) | every port at or above 95% (the row fails below it; its per-port figure lines printed unreadable in that run, since fixed) | `make test`, row `read_tput` |
| the same with 32 queued READ FPDMA QUEUED per port | 100.0% on every port (253,952 bytes in about 232,160 cycles per port) | `make test`, row `ncq_tput` |
| D2H FIS to interrupt: at most 30 cycles after the last write response | 7 cycles | `make test`, row `irq_latency` |
| urgent port's grant wait: at most 64 cycles (arbiter unit bench) | at most 3 cycles | `make test`, row `axi_arb_ss_urgent` |
| urgent port's request-to-AxVALID wait at the eight-port top, pool held by the others | not measured: the stimulus did not fill the pool (known issue) | `make test`, row `qos_urgent` |
| byte shares within 5% of weight at half AXI throughput (arbiter unit bench) | worst deviation 0.63% (storage-server), 0.15% (boot-drive, row `axi_arb_bd_share`) | `make test`, row `axi_arb_ss_share` |
| byte shares within 5% at the eight-port top, half AXI throughput, 8 KB Data FIS streams | **missed**: worst deviation from the weighted max-min fair share 37.5% (reads), 41.5% (writes), 37.5% (mix), -14.9% (8,4,2,1,1,1,1,1) | `make test`, rows `qos_share.rd`, `.wr`, `.mix`, `.unequal` |
| token-bucket rate within 5%, alone and with the others saturating, eight-port top | within 5% (the row fails outside it) | `make test`, row `qos_bucket` |
| eight-port write stream, 8 KB Data FISes (reported, no target) | row passes; figure lines printed unreadable in that run (since fixed) | `make test`, row `qos_write_tput` |
| 500 MHz core clock, ASAP7, slow corner, after synthesis, per unit | all 12 units positive setup slack, worst 215 ps (fa_axi_arb) | `make syn-units` (doc/syn.rst) |
| 500 MHz, paths across units: one fa_port with fa_regs and fa_axi_arb (timing proxy of the whole top) | worst setup slack 517.3 ps (slow corner), hold 7.5 ps (fast corner), 221,595 cells | `make synth-proxy` (doc/syn.rst) |
| CI (lint, test, elab, formal) within ten minutes | **missed**: `make lint && make test` 40.7 minutes of wall time on eight CPUs, 267.6 CPU-minutes (builds 231, rows 36); `make elab formal` separately about 3 CPU-minutes | `bash .ci/run` |

## Known issues

Rows that fail (each is in `dv/tests/known_issues.list` with its reason):
- Regressions of this release's PHY model: its new OOB line (bursts and gaps checked against
  the Serial ATA OOB windows) kept the device's line up until the host's COMRESET bursts
  qualified, so the drive's link layer saw more than 256 dwords without ALIGNp during every
  COMRESET after link-up. The PHY model now drops the device's line when the host starts OOB
  bursts; rerun on `tb_ss1` and `tb_bd`, the rows of that group pass again (among them the
  required corner case `err_comreset_busy*`, `err_hr_busy*`, `err_prdbc*`, `oob_stepdown*`,
  `oob_window*`, `stop_*`, `hbd*`, `reg_hr.bd`) except `sig_reset*` (no signature, or one
  PHY lock too many, after a COMRESET) and `rerr_tx*` (PxSERR now has ERR.I after a CFIS
  retried on R_ERRp, which doc/err.rst specifies and the test does not expect yet).
  `reg_hr` (eight-port build) has not been rerun and stays listed.
- `ncq_coll`, `ncq_coll.bd` (required corner case, SDB against a PxCI or PxSACT write):
  PxIS reads SDBS | DPS where the test expects SDBS; not yet decided which side is wrong.
- `ufis*`: the port's IS bit stays set after PxSERR.DIAG.F is cleared.
- `ccc_count*`, `ccc_timeout*`: a port in CCC_PORTS also sets its own IS bit for a coalesced
  completion; `ccc_cc0*`: the ordering checker did not see a completion. Not yet decided.
- `oob_cominit*`: PxSIG after an unsolicited COMINIT during a read keeps the old signature.
- `err_coll_hold*` (required corner case, X_RDYp collision near the HOLDp watermark): the
  stimulus does not reach the collision yet.
- `sw_drv*`: the signature the test predicted in the FIS region raced with the driver's FRE
  write; with the test now waiting for the signature first, both rows find about 25 bytes
  written at the start of the FIS region where they expect none (not yet analysed).
- `qos_share.*`: the eight-port shares miss the 5% target (figures above); cause not found.
- `qos_urgent`, `qos_deadlock`: their stimulus does not reach the condition (the other ports
  never held every ID; the stalled port kept moving data).

Features not yet built or not yet shown by a test:
- FIS-based switching and the port multiplier: the RTL paths exist (context table) but no
  port-multiplier model exists, so nothing tests them. CAP.SPM and CAP.FBSS read 0 and
  PxFBS.EN is read-only 0.
- Not yet written: random error injection, INFS against IFS, PxTFD after every FIS type,
  PxCMD.CLO with a BSY device, the NCQ variant of the COMRESET corner case, GHC.HR on eight
  ports, the QoS class pick within a port (`qos_class`).
- The C driver's NCQ path, its COMRESET and timeout paths are compiled but not run.
- Coverage (90% of lines and branches, the test plan's cover points) and the mutation table
  are not built; the covergroups are sampled and written to coverage files but not checked.
- Faults planted in a copy of the RTL to show that the completion-order checker fails have
  not been run.

Design limits and open measurements:
- DMA: one PRD-table read in flight; an RX operation whose frame is already complete in the
  receive FIFO may wait up to one burst once (doc/dma.rst, "Latency and throughput"). Every
  DMA Setup walks the PRD table from entry 0; payload past a DMA Setup count is written into
  that slot's PRD table (up to 8 KB) before the protocol error is raised; PRDBC is not
  written back for queued commands (doc/xport.rst, "Not built").
- The whole top (about 1.2 million cells) has not been synthesized; the proxy above times one
  real port, the other seven enter through its boundary budget. `make pnr` has routed
  fa_oob, fa_link and fa_err only; gate-level simulation has not been run.
- The scheduler's barrier uses one context comparator per slot pair (doc/cmd.rst explains
  why per-device masks were not used).
- CI time: the C++ compile of the three top-level builds (about 15,000 CPU-seconds of the
  16,056) dominates; on a two-CPU machine the test target would take over two hours.
- `fa_regs_port` has about 616 lines, above the 600-line guideline.
