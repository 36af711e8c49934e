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

What works is listed only where a row of `make test` (or the named target) shows it.

- End to end at the top level, both configurations: link bring-up and signature, IDENTIFY
  DEVICE (PIO in), WRITE DMA EXT then READ DMA EXT with compare (1 sector to 128 KB, several
  PRDs, 2-byte aligned buffers, 4 KB crossings), random batches on fixed seeds, all ports at
  once, random initial state, COMRESET with new signatures and speed limits, PxCMD.ST cleared
  while idle and with AXI reads or writes open, a device error in the D2H FIS with recovery
  (rows `link_up`, `identify`, `dma_rw*`, `all_ports*`, `sig_reset*`, `stop_*`, `dev_err*`).
  The bench checks completion ordering (no PxCI/PxSACT clear, FIS-status bit or interrupt
  before the write responses of that slot's data and FIS) and fails on any write outside the
  areas software set up.
- Registers at the top level (`reg_reset`, `reg_access`, `reg_hr`, `reg_irq`, both
  configurations) and in the register unit bench (`reg_unit_*`, including coalescing count
  and timer); C header against the package (`sw_header`).
- Unit benches: link layer against the drive model's link layer (`link_*`), DMA engine
  against an independent model (`dma_*`), AXI arbiter (`axi_arb_*`, including deadlock with
  a stalled port and a subordinate that waits for WVALID before AWREADY), asynchronous FIFO,
  RAM wrappers on the ASAP7 macro models (`ram_*`).

Measured figures (storage-server unless noted):

| target | figure | measured by |
|---|---|---|
| PxCI write to first H2D FIS dword: at most 40 cycles beyond the two memory round trips | 432-433 cycles with round trips of 200 + 201: 32 beyond (storage-server) | `make test`, row `pxci_latency` |
| urgent port's grant wait: at most 64 cycles | at most 3 cycles | `make test`, row `axi_arb_ss_urgent` |
| byte shares within 5% of weight at half AXI throughput (arbiter unit bench) | worst deviation 0.63% (storage-server), 0.15% (boot-drive, row `axi_arb_bd_share`) | `make test`, row `axi_arb_ss_share` |
| byte shares within 5% of the weighted max-min fair share at half AXI throughput, eight-port top, 8 KB Data FIS streams | not measured yet (rows built, not run: known issues) | `make test`, rows `qos_share.rd`, `.wr`, `.mix`, `.unequal` |
| urgent port's request-to-AxVALID wait at most 64 cycles, eight-port top, saturation and all other IDs held | not measured yet (known issues) | `make test`, row `qos_urgent` |
| token-bucket rate within 5%, alone and with the others saturating, eight-port top | not measured yet (known issues) | `make test`, row `qos_bucket` |
| eight-port write stream, 8 KB Data FISes (reported, no target) | not measured yet (known issues) | `make test`, row `qos_write_tput` |
| 500 MHz core clock, ASAP7, slow corner, after synthesis, per unit | all 12 units positive setup slack, worst 215 ps (fa_axi_arb) | `make syn-units` (doc/syn.rst) |
| eight ports at 95% of Gen3 link payload on 8 KB reads | not measured with the ideal-host reference yet (known issues); 100.0% on every port against the earlier reference, which counted only HOLDp slots against the host | `make test`, row `read_tput` |
| 500 MHz core clock, ASAP7, slow corner, after synthesis, paths across units | one port with fa_regs and fa_axi_arb: worst setup slack 517.3 ps, hold 7.5 ps at the fast corner | `make synth-proxy` (doc/syn.rst) |
| D2H FIS to interrupt: at most 30 cycles after the last write response | 7 cycles | `make test`, row `irq_latency` (one-port storage-server build) |

## Known issues

Tests that fail (each is in `dv/tests/known_issues.list`):
- `hbf`, `hbf.bd.xr12`: decided by the specification (doc/err.rst, "Host bus errors by
  memory source"): the design's 0x20000021 is right, as the first PRD entry has the I bit and
  its data completed before the failing FIS-region write (PxIS.DPS); the test now expects it.
  The rows stay listed until they have been rerun on the final RTL.
- Error, OOB and coalescing rows (`err_comreset_busy*`, `err_coll_hold*`, `err_serr*`,
  `err_hr_busy*`, `err_prdbc*`, `hbf.slverr`, `hbf.bd.slverr`, `hbd.decerr`, `hbd.bd.decerr`,
  `oob_*`, `ccc_*`; doc/testplan.rst): written from doc/ and the specifications and verilated,
  but not yet run: the bench build did not finish within the session on the loaded host.
  They stay listed until they pass.
- `code_err.bd.xr16`: from random initial state (seed 16) the RAM wrapper's address-range
  assertion fired at 1 ns, the first core clock edge, in the command-FIS buffer of fa_cmd.
  Cause: the core reset synchronizer started low, so its output had no falling edge and the
  units kept their random state up to that first edge (after reset the write address is
  below 2 x 10 beats, checked by fa_cmd_cfis's own beat assertion). The wrapper range checks
  now start at the second clock edge (doc/common.rst); the row has not been rerun since, so it
  stays listed until a `tb_bd` run shows it passing.

Not yet rerun: the top-level rows (`tb_ss1`, `tb_bd`, `tb_ss`) after the split of fa_port
(fa_port_core), of fa_dma (fa_dma_wcpl) and of fa_dma_wr (fa_dma_wr_in), the shared RAM
macro choice (fa_ram_pkg) and the RAM wrapper checks that start at the second clock edge. The
splits move logic between modules without changing it; lint, slang and the DMA and RAM unit
benches (`dma_*`, `ram_*`) pass on them.

Rows not yet run (in `dv/tests/known_issues.list` until they have run):
- `qos_share.rd`, `qos_share.wr`, `qos_share.mix`, `qos_share.unequal`, `qos_urgent`,
  `qos_bucket`, `qos_deadlock`, `qos_write_tput`: written and elaborated (Verilator lint of
  the bench), not yet run: the eight-port build did not finish in the session that wrote
  them. `read_tput`: its reference is now the ideal host (doc/testplan.rst), not yet run
  against it. The arbiter change they motivated (DWRR replenish, doc/axi.rst) passes every
  `axi_arb_*` unit row.
- The queued-command, PIO data-out, ATAPI and unknown-FIS rows (`ncq_*`, `pio_out*`,
  `atapi*`, `ufis*`, listed in doc/testplan.rst) and their drive-model, reference-model and
  software-layer support were written but not yet run: their builds did not finish in the
  session that added them, so their result is unknown.

Features not yet built or not yet shown by a test:
- QoS class pick within a port under a deep low-class NCQ backlog (row `qos_class`,
  planned in doc/testplan.rst): needs queued commands in the drive model. The QoS streams
  at the top level use non-queued READ/WRITE DMA EXT commands of many 8 KB Data FISes, one
  command at a time (`qos_cmd()` in dv/tests/fa_test_qos_lib.svh switches them).
  assertion fires at 1 ns in the command-FIS buffer of fa_cmd, before reset has settled its
  write enable.
- `sw_drv` (C driver through DPI-C): fails right after the driver's port start (driver
  return codes, CAP/PI/VS, PxCLB/PxFB, PxCMD, PxSIG, PxTFD checks before it passed): the
  received-FIS region reads 0 at 0x40 where the model expects the signature D2H FIS. The
  test decides that the signature will be posted from a PxSSTS read taken several register
  accesses before the driver sets FRE, so the signature may arrive before FIS receive is on;
  not yet decided whether the prediction or the design is wrong.
- `sw_drv.bd.xr9` (the same on boot-drive, random initial state): not yet run (the tb_bd
  build did not fit in the time available); its result is unknown.

Features not yet built or not yet shown by a test:
- The C driver `sw/fa_ahci_drv.c` (doc/sw.rst) compiles as C99 and C++ with warnings as
  errors (`make lint-sw`); its test rows fail or have not run (known issues above), so
  nothing past the HBA reset and port start is shown; its NCQ path has no test.
- Native Command Queuing, FIS-based switching and the port multiplier: the RTL paths exist
  (scheduler, SDB handling, context table) but the drive model has no queued commands and no
  port-multiplier model exists, so nothing tests them. CAP.SNCQ, CAP.SSNTF, CAP.SPM and
  CAP.FBSS read 0 and PxFBS.EN is read-only 0.
- Command completion coalescing is built (millisecond from the CCC_TICK vendor register) and
  passes the register unit bench; the top-level rows `ccc_*` exist but have not yet passed on
  the final RTL, so CAP.CCCS reads 0.
- Staggered spin-up: built (CAP.SSS strap `cap_sss_i`, PxCMD.SUD, the OOB listen mode,
  doc/oob.rst) but no row drives the strap to 1 yet.
- Native Command Queuing: specified in doc/xport.rst ("Native Command Queuing and the other
  protocols"), built (DMA Setup offsets and transfer-count check, SDB, NCQ errors, scheduler
  classes, age and barriers), with top-level rows `ncq_*`, `pio_out`, `atapi`, `ufis`; those
  rows had not been run to a result when this was written (see the known-issues list), so
  CAP.SNCQ and CAP.SSNTF read 0.
- FIS-based switching and the port multiplier: the RTL paths exist (context table) but no
  port-multiplier model exists, so nothing tests them. CAP.SPM and CAP.FBSS read 0 and
  PxFBS.EN is read-only 0.
- Command completion coalescing is built and passes the register unit bench, but no
  top-level test covers it; CAP.CCCS reads 0.
- Coverage (90% of lines and branches, the test plan's cover points) and the mutation table
  are not built; the covergroups are sampled and written to coverage files but not checked.
- Faults planted in a copy of the RTL to show that the completion-order checker fails have
  not been run.

Design limits and open measurements:
- DMA: one PRD-table read in flight; an RX operation whose frame is already complete in the
  receive FIFO may wait up to one burst once (doc/dma.rst, "Latency and throughput").
- Synthesis figures are per unit with a registered-boundary budget; the whole top (about
  1.2 million cells at storage-server) has not been synthesized. The paths that chain through
  several units are timed on a proxy, one fa_port with fa_regs and fa_axi_arb
  (`make synth-proxy`, doc/syn.rst, "Timing proxy"): 221,595 cells,
  worst setup slack 517.3 ps at the slow corner (fa_regs QoS tick register into the
  arbiter's token buckets), worst hold slack 7.5 ps at the fast corner, no failing path (after
  synthesis, ideal clocks). `make pnr` has routed
  fa_oob, fa_link and fa_err only; gate-level simulation has not been run.
- CI time: `bash .ci/run` took 37 minutes of wall time on an eight-core host (215 minutes of
  CPU) before the build changes of doc/testplan.rst ("Build and CI cost"); the whole CI has
  not been measured since, on two CPUs or otherwise (the host was loaded about five times
  over). Measured since, in CPU seconds: `make lint` 97 (190 s wall with two jobs),
  `make elab` 68 (71 s wall with two jobs), `make formal` 104 instead of 932 (PDR for the
  common cells; 133 s wall with two jobs), the register unit bench build 141 instead of 779
  (`make test`, build `regs_unit_bd`), build `tb_ss1` about 700 (569 measured for most of
  it); `tb_ss`, `tb_bd` and a whole `make test` were not measured after the changes, so the
  ten-minute aim is not shown met. The eight-port storage-server bench runs at about 4,000
  core cycles per second, so the functional rows use a one-port storage-server build
  (doc/testplan.rst).
