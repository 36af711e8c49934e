Synthesis and timing
====================

syn/ holds the settings with which the stock OpenROAD flow scripts synthesize, time and lay out
the block on the ASAP7 platform: a 500 MHz core clock (2000 ps) and a 150 MHz link clock per
port (6667 ps), the slow corner (WC) for mapping and setup, the fast corner (BC) for hold. The
targets are in ``syn/flow.mk``, which the top Makefile includes. They are not part of the
per-landing CI (``make lint``, ``make test``, ``make elab``): they take minutes to hours and run
by hand.

Files
-----

================================ =============================================================
file                             content
================================ =============================================================
``syn/flow.mk``                  the make targets below
``syn/orfs_common.mk``           flow settings shared by both configurations: RTL list, slang
                                 frontend, corners, layout density
``syn/config_storage_server.mk`` storage-server settings (``make synth``)
``syn/config_boot_drive.mk``     boot-drive settings (``make pnr``)
``syn/fa_ahci.sdc``              constraints of both tops and of every unit built on its own
``syn/sta.tcl``                  OpenSTA script: one netlist at one corner, summary and reports
``syn/fa_axi_arb_syn.sv``        ``fa_axi_arb`` with its AXI4 struct types bound from ``CFG``
``syn/fa_regs_syn.sv``           ``fa_regs`` with its AXI4-Lite struct types bound from ``CFG``
``syn/fa_port_proxy_syn.sv``     timing proxy: one ``fa_port`` with ``fa_regs`` and
                                 ``fa_axi_arb`` (synthesis only)
================================ =============================================================

Requirements: the OpenROAD flow scripts checked out in ``FLOW_HOME`` (default
``/opt/orfs/flow``) with the ASAP7 platform, and ``yosys`` (with ``read_slang``), ``openroad``
and ``sta`` on ``PATH``; ``make syn-check-flow`` checks both. Everything is written below
``build/syn`` (``SYN_OUT``): the flow's work area in ``build/syn/orfs`` and, per configuration
and top, ``build/syn/<cfg>/<top>/``. Nothing under ``FLOW_HOME`` is written.

Targets
-------

``make synth``
    Variables: ``SYNTH_TOP`` (default ``fa_ahci_storage_server``), ``SYNTH_CFG`` (default
    ``storage_server``). Yosys reads the RTL through the slang frontend, maps it to the ASAP7
    RVT cells with abc at the core clock period, and OpenSTA times the netlist at both corners
    against ``syn/fa_ahci.sdc``. A unit is built with ``SYNTH_TOP=<unit>``, in the configuration
    of ``SYNTH_CFG``. Writes ``cells.rpt`` (cells by type), ``sta_<corner>_summary.rpt`` (worst
    setup and hold slack per clock, TNS, the 5 worst register-to-register and the 20 worst setup
    paths with launch and capture clock, logic depth, start and end point),
    ``sta_<corner>_setup.rpt`` and ``sta_<corner>_hold.rpt`` (those paths in full),
    ``sta_<corner>_checks.rpt`` (unclocked registers, unconstrained end points, ports without
    delay) and ``mocked_memories.rpt`` (see below). Fails when synthesis or timing cannot run;
    on an elaboration error it prints slang's own diagnostics.

    What it measures: the mapped logic with ideal clocks and without wire parasitics, as the
    flow's synthesis step sees it. Before placement the reset trees are unbuffered, so only
    data pins are timed; recovery and removal checks come with ``make pnr``. Wires and clock
    skew make the routed slack smaller than this figure.

``make synth-proxy``
    ``make synth SYNTH_TOP=fa_port_proxy_syn``: the timing proxy of the storage-server top
    (see "Timing proxy" below), with the same reports.

``make syn-units``
    ``make synth`` for every unit of ``SYN_UNITS`` (``fa_axi_arb``, ``fa_regs``, ``fa_cmd``,
    ``fa_xport``, ``fa_fbs``, ``fa_dma``, ``fa_rfis``, ``fa_err``, ``fa_port_mem_mux``,
    ``fa_port_cdc``, ``fa_link``, ``fa_oob``) in turn, then one row per unit in
    ``build/syn/units_<cfg>.rpt``: cells, worst setup slack at WC, worst hold slack at BC, and
    the worst WC setup path (logic depth in cells between the launching and the capturing
    register, buffers and inverters included; start point; end point). A unit that fails
    leaves a failed row and fails the target after the others have run.

``make pnr``
    Variables: ``PNR_TOPS`` (default the units above), ``PNR_CFG`` (default ``boot_drive``).
    For each top in turn: the whole flow (floorplan, placement, clock tree, global and
    detailed routing, final report), then OpenSTA at both corners on the routed netlist with
    the extracted parasitics and propagated clocks, recovery and removal included. Writes the
    same timing reports as ``make synth`` and ``route.rpt``: the router's DRC markers after the
    last iteration and the nets with antenna violations, from the router's metrics (the
    flow's route step stops on any unrouted net). A top fails on a flow error, a DRC marker, or
    negative setup or hold slack at either corner; the others still run, and
    ``build/syn/pnr_<cfg>.rpt`` gets one row per top. The boot-drive top maps to more than
    40,000 cells, so it is laid out unit by unit (each unit once, from one configuration and one
    SDC); ``PNR_TOPS=fa_ahci_boot_drive`` lays out the whole top. The flow needs about 18 GB for
    60,000 cells: run one layout at a time. Floorplan: 40% core utilization, a 4 um margin around
    the core and pins one routing track apart on M4 and M5, so that a small unit with many
    port bits (``fa_err``: 542 on 255 cells) fits its pins on the die edge.

``make syn-clean``
    Removes ``build/syn``.

Configurations
--------------

storage-server (``make synth``, ``make synth-proxy``, ``make syn-units``)
    Synthesis and timing only. ``FA_RAM_MACROS`` is defined: the receive and transmit FIFOs
    (512 x 137 and 128 x 133 bits) and the read reorder buffer of the arbiter (512 x 130 bits)
    are tiled by the RAM wrappers onto ``fakeregfile_128x64`` macros (12, 3 and 12 of them), so
    the macros' clock-to-output and the wrappers' bank multiplexers are timed.
    ``SYNTH_MOCK_LARGE_MEMORIES`` stays set as a net: an array over 4,096 bits that does not go
    through a wrapper is shrunk to one row and listed in ``mocked_memories.rpt`` (the logic
    around it is mapped and timed, the array is not). The unit figures of "Measured results"
    below were taken before this change, with the three arrays mocked.

boot-drive (``make pnr``)
    ``FA_RAM_MACROS`` is defined: the RAM wrappers tile every array of more than 4,096 bits
    onto the platform's register-file macros (``fakeregfile_32x46``, ``_64x64``, ``_128x64``,
    listed in ``syn/orfs_common.mk`` with their LEF and Liberty views; the Liberty views have
    one corner and serve both), and stop elaboration on a shape they cannot map rather than
    build it from flops. A top that stops there is reported in ``pnr_boot_drive.rpt`` with the
    shapes that have no mapping. The macros have no GDS; the final merge accepts that.

Units with struct type parameters (``fa_axi_arb``, ``fa_regs``) are built through the wrappers
in syn/, which bind the types from ``CFG`` and flatten the AXI structs into vectors; they add
no logic. Every other unit is built directly, with ``CFG`` bound to the configuration's
``fa_pkg`` constant.

Constraints
-----------

``syn/fa_ahci.sdc`` serves both tops and every unit built on its own; it finds the clock
ports and the domain of each other port by name.

Clocks
    ``clk`` 2000 ps; every ``phy_clk`` of a top, ``phy_clk`` of ``fa_port`` and ``link_clk``
    of ``fa_port_cdc`` 6667 ps. ``fa_link`` and ``fa_oob`` run in the link domain: their
    ``clk`` is the link clock. The clocks are asynchronous groups; their paths stay timed (see
    the crossings below).

Inputs and outputs
    Every port but the clocks has an input or output delay of 20% of the period of its clock,
    a ``BUFx2`` driver on inputs and a load of four minimum buffer inputs on outputs. The SoC
    registers both sides of every interface (AXI register slices, the PHY's PCS flops), so
    the outside part of a boundary path is a clock-to-output or setup time plus top-level
    wiring; the block keeps 80% of the period for a registered boundary and 60% for a path
    from an input straight to an output.

Exceptions, each with its reason
    * No path into a reset synchronizer (``u_core_rst``, ``u_link_rst``) is timed: their D
      input is constant and the reset they receive is asynchronous; their two flops take up
      the metastability of the release.
    * Every crossing goes through a common cell and gets a maximum delay of one destination
      period without clock latency: into the first flop of each ``fa_sync_2ff``; out of the
      holding registers of ``fa_event_sync`` and ``fa_bus_sync``, which the destination
      reads only after the synchronized request shows them stable; out of the
      ``fa_async_fifo`` RAM, which the read side reads only after the synchronized write
      pointer has passed the word. The gray pointers of ``fa_async_fifo`` get the shorter of
      the two periods, so that the skew between their bits stays below one source cycle.
    * Hold is not checked between the core and a link clock: unrelated clocks have no fixed
      edge pair, and the first synchronizer flop takes whatever arrives.

    A crossing outside the common cells keeps the closest edge pair of the two clocks as its
    requirement: it fails and shows in the reports.

Timing proxy
------------

The whole storage-server top maps to about 1.2 million cells (eight ports of about 137,000
cells, the arbiter and the register unit, from the unit figures below). At about 3 minutes of
synthesis per 90,000 cells and with the memory that size needs, it does not fit a shared
eight-core, 23 GB machine in the time of one synthesis run that was available, so it has not
been synthesized. The paths
that cross units are timed instead on ``syn/fa_port_proxy_syn.sv`` (``make synth-proxy``):
one complete ``fa_port`` (port 0) in the storage-server configuration, ``fa_regs`` with all
eight port banks and ``fa_axi_arb`` with all eight ports, wired as in ``fa_ahci_top``. Ports 1
to 7 are not built: their arbiter channel sets and their register-unit inputs are ports of the
proxy, and their register outputs leave through ports; they carry the SDC's boundary budget,
as the registered outputs of a real ``fa_port`` would. The proxy is synthesis-only (it is not
in ``rtl/``). What it times that the unit runs do not: command fetch into the transport
(``fa_cmd`` descriptor into ``fa_xport``), the AXI4-Lite path through ``fa_regs`` into the
port units, ``fa_port_mem_mux`` into the arbiter's pick, and the arbiter's request eligibility
from the port's request and the QoS registers. The synthesis is flat (the flow's default);
flop names keep the instance path, so flops are counted by unit from the netlist, while the
combinational cells that abc creates carry no instance path and are counted for the whole
proxy only.

Measured by ``make synth-proxy`` on 2026-12-19 (storage-server, after synthesis): 221,595
cells, of them 27 ``fakeregfile_128x64`` macros (receive FIFO 12, transmit FIFO 3, reorder
buffer 12) and 37,711 flops; no array was mocked (``mocked_memories.rpt`` empty). Flops by
unit (the port's units under ``u_port``; ``fa_regs`` with all eight port banks, ``fa_axi_arb``
with all eight ports):

========================== =====
instance                   flops
========================== =====
``u_arb`` (fa_axi_arb)      9882
``u_regs`` (fa_regs)        6448
``u_port`` fa_cmd           6558
``u_port`` fa_dma           6057
``u_port`` fa_fbs           3145
``u_port`` fa_rfis          2306
``u_port`` fa_xport         1436
``u_port`` fa_port_cdc      1245
``u_port`` fa_link           504
``u_port`` fa_oob             52
``u_port`` fa_err             39
``u_port`` fa_port_mem_mux    35
reset synchronizers            4
========================== =====

Timing (``sta_WC_summary.rpt``, ``sta_BC_summary.rpt``; ideal clocks, no wire parasitics):
worst setup slack 517.3 ps at WC (TNS 0), worst hold slack 7.5 ps at BC (TNS 0); no failing
path, no unclocked register or unconstrained end point. Worst WC setup path per clock pair:

* ``clk`` -> ``clk``: 517.3 ps, 30 cells, ``u_regs.u_glb.qos_tick_q[1]`` (the QoS tick
  period register of ``fa_regs``) -> ``u_arb.g_bucket[6].tok_q[8]`` (a token bucket of the
  arbiter): the tick compare and the token update in one cycle. The next worst paths are the
  same register into the other buckets, then ``u_port.u_cdc.u_rx.u_fifo.rd_bin_q[0]`` ->
  ``rd_count_o[9]`` (522.2 ps, 20 cells).
* ``phy_clk`` -> ``clk``: 1657.1 ps, the receive-token RAM of ``fa_port_cdc`` (a crossing with
  its maximum-delay exception).
* ``phy_clk`` -> ``phy_clk``: 4740.7 ps, ``phy_rx_i[12]`` -> ``u_port.u_oob.evt_o[12]``.

Worst WC setup path between units (``sta_WC_paths.rpt``, ``syn/sta_paths.tcl``; port units
under ``u_port.u_core``), slack in ps:

============================ ======= =====================================================================
from -> to                     slack start -> end
============================ ======= =====================================================================
fa_cmd -> fa_xport            1135.1 ``u_cmd.u_cfis.ctx_q[4]`` -> ``u_xport.u_tx.state_q[1]``
AXI4-Lite inputs -> fa_regs   1355.6 ``s_axil_req_i[18]`` -> ``u_regs.u_axil.wdata_o[10]``
fa_regs -> AXI4-Lite outputs  1282.7 ``u_regs.u_axil.state_q[0]`` -> ``s_axil_rsp_o[35]``
fa_regs -> port units          923.4 ``u_regs.g_port[3].u_port.qos_q[1]`` -> ``u_dma.drsp_o[91]``
fa_dma -> arbiter              930.0 ``u_dma.u_prd.fst_q[2]`` -> ``u_arb.u_rd_pick.elig_q[0]``
fa_port_mem_mux -> arbiter    1116.5 ``u_mux.u_rd_rr.mask_q[1]`` -> ``u_arb.u_rd_pick.elig_q[0]``
fa_rfis -> arbiter            1129.5 ``u_rfis.u_wq.count_o[0]`` -> ``u_arb.u_wr_pick.elig_q[1]``
fa_cmd -> arbiter             1000.7 ``u_cmd.u_fetch.u_track.count_o[0]`` -> ``u_arb.u_rd_pick.elig_q[0]``
arbiter -> port units          988.0 ``u_arb.u_wr_pick.elig_q[0]`` -> ``u_dma.drsp_o[100]``
fa_regs -> arbiter             517.3 ``u_regs.u_glb.qos_tick_q[1]`` -> ``u_arb.g_bucket[6].tok_q[8]``
ports 1-7 inputs -> arbiter    857.1 ``ext_rd_req_valid_i[0]`` -> ``u_arb.u_rd_pick.elig_q[0]``
============================ ======= =====================================================================

These are the paths the proxy was built for: command fetch into the transport, the AXI4-Lite
path through ``fa_regs``, the port's memory mux and DMA engine into the arbiter's registered
eligibility (``elig_q``, the first stage of the pick), and the QoS registers into the token
buckets. Every one has positive slack; none needed a fix. The path report was taken by running
``syn/sta_paths.tcl`` on the proxy netlist with the environment that ``make synth-proxy``
sets (the recipe itself was added afterwards and has not been run end to end); that run
printed each slack converted to ps twice (a factor of 10^12, the first digits are the ps
figures above, and the pair regs -> arbiter matches the summary's 517.3 ps); the script now
prints the slack property as it is.


Measured results
----------------

Measured by ``make syn-units`` on 2026-12-19 (storage-server, after synthesis, ideal clocks, no
wire parasitics; see "Targets" for what this leaves out). Slacks in ps; depth is the logic
depth of the worst WC setup path in cells. The ``fa_port_cdc`` row is from ``make synth
SYNTH_TOP=fa_port_cdc`` on the same day, after the crossing exception of the SDC was made to
match the RAM wrapper's new instance names; in the ``make syn-units`` run before, the
exception missed the transmit FIFO RAM and that crossing was timed against the closest edge
pair (-167.9 ps).

================= ======= ======== ======= =====
unit                cells WC setup BC hold depth
================= ======= ======== ======= =====
fa_axi_arb          64652    215.2    37.7    28
fa_regs             30013   1003.7    41.9     6
fa_cmd              43164    646.0    37.0    12
fa_xport            11176    856.4    36.2     9
fa_fbs              20141   1195.2    53.2    10
fa_dma              37770    623.0    33.1    19
fa_rfis             13725   1131.9    37.0     9
fa_err                255   1212.2    38.7     4
fa_port_mem_mux      1046    916.0    36.9     7
fa_port_cdc          6279    987.3    30.8    15
fa_link              3734   3786.9    30.8     5
fa_oob                452   4845.9    38.3     9
================= ======= ======== ======= =====

Worst WC setup path of each unit (start point -> end point):

* ``fa_axi_arb``: ``glb_i[10]`` -> ``u_arb.g_bucket[5].tok_q[12]``
* ``fa_regs``: ``axil_req_i[55]`` -> ``axil_rsp_o[39]``
* ``fa_cmd``: ``dev_block_i[15]`` -> ``desc_o[88]``
* ``fa_xport``: ``fatal_i`` -> ``cfis_rd_buf_o``
* ``fa_fbs``: ``wr_idx_i[0]`` -> ``ctx_q[2566]``
* ``fa_dma``: ``rx_avail_i[2]`` -> ``u_wr.ext_q[6]``
* ``fa_rfis``: ``flush_i`` -> ``w_beat_q[7]``
* ``fa_err``: ``u_stop.state_q[1]`` -> ``flush_o``
* ``fa_port_mem_mux``: ``cmd_rd_req_valid_i`` -> ``arb_rd_req_o[68]``
* ``fa_port_cdc``: ``tx_valid_i`` -> ``u_tx.u_fifo.wr_free_o[7]``
* ``fa_link``: ``oob_tx_en_i`` -> ``ltx_ready_o``
* ``fa_oob``: ``phy_rx_data_i[15]`` -> ``lsts_o[8]``

Misses: none; every unit has positive setup slack at WC and positive hold slack at BC.

Every worst path above starts or ends at a port of the unit, so it carries the 20% boundary
budget of the SDC; inside the top most of these ports are registers of the neighbouring unit,
or combinational paths into it. The units are timed one by one: a path that runs through the
combinational outputs of one unit into the combinational inputs of the next (for instance
``fa_cmd`` ``dev_block_i -> desc_o`` or ``fa_regs`` AXI4-Lite ``AWVALID -> WREADY``) is timed
in full only by ``make synth`` of the top, which has not been run, or on the timing proxy
(``make synth-proxy``, "Timing proxy" above), which has.

Flop arrays read one entry at a time
------------------------------------

Per port the units map to about 137,000 cells (``fa_cmd`` 43,000, ``fa_dma`` 38,000,
``fa_fbs`` 20,000; "Measured results"). The arrays below are kept in flops and read through a
multiplexer one entry at a time (storage-server sizes, from the RTL declarations; bits are
entries x entry width):

================================= ============ ============================== ==================
array                             bits         read pattern                   synchronous RAM?
================================= ============ ============================== ==================
``fa_fbs`` ``ctx_q`` (context     16 x 185 =   one entry per cycle at         no, as it stands:
table)                            2,960        ``rd_idx_i``, registered,      flush clears every
                                               write-first; every entry's     entry at once, DEC
                                               state each cycle              one, and
                                               (``ctx_error_o``); the DEC     ``ctx_error_o``
                                               entry's active slots           reads all states
``fa_cmd_slots`` ``dw0_q``,       32 x 32 +    two combinational read ports   no: both ports are
``ctba_q`` (header fields)        32 x 57 =    (descriptor, data phase) of    read in the cycle
                                  2,848        one slot each                  of the request
``fa_dma_wr`` staging FIFO        20 x 129 =   FIFO head, combinational       no: the generator
(``u_stg``)                       2,580        (first word fall-through)      decides on the head
                                                                              in the same cycle
``fa_dma_wr`` write data FIFO     4 x 145 =    FIFO head                      no (too small)
(``u_wd``)                        580
``fa_dma_prd`` PRD window         4 x 87 =     entry at the planner's index,  no (too small)
(``dba_q``, ``size_q``)           348          combinational
``fa_dma_rd`` output FIFO         4 x about    FIFO head                      no (too small)
(``u_txo``)                       150
================================= ============ ============================== ==================

No array of ``fa_cmd``, ``fa_dma`` or ``fa_fbs`` holds more than 4,096 bits, the size up to
which the RAM wrappers themselves build arrays from flops (common cells, "RAM wrappers"), so
moving one behind ``fa_ram_1r1w`` would change no cell count until the wrappers map such
small shapes onto a macro (``fakeregfile_32x46`` is the smallest). The candidates, once they
do: the ``fa_fbs`` context fields other than ``state`` and ``active`` (about 16 x 144 bits: a
per-entry valid bit would stand for the flush and DEC clears, and a bypass register for the
write-first read), and the ``fa_dma_wr`` staging FIFO behind ``fa_sync_fifo`` with
``USE_RAM`` (one cycle more from pop to head, which the generator's credit check would have to
cover). Neither was moved; the cells of these units are mostly the per-entry update and read
multiplexers (``fa_fbs``: flush, DEC and write per entry; ``fa_cmd``: the 32 x 32 age matrix
and the class pick, which read every entry each cycle and are not RAM candidates). Nothing was
moved for ``fa_cmd``.

What was not run
----------------

* ``make synth`` of the whole storage-server top (``fa_ahci_storage_server``) has not been run.
  From the unit figures it maps to about 1.2 million cells (eight ports of about 137,000 cells,
  the arbiter and the register unit). The paths between units are timed on the proxy instead;
  what the proxy leaves out is the other seven ports' logic (their boundary is a port of the
  proxy with the SDC budget) and the cells by unit (flat synthesis: flops only).
* ``make pnr`` (boot-drive, unit by unit) has been started, not finished: the units laid out
  so far are listed below. The figures are after routing, with extracted parasitics and
  propagated clocks, recovery and removal included; slacks in ps.

  ========= ===== === ======== ======= ======== =======
  unit      cells DRC WC setup WC hold BC setup BC hold
  ========= ===== === ======== ======= ======== =======
  fa_oob      566   0   4877.3    82.7   5121.1    38.2
  fa_link    4076   0   3679.6    72.1   3842.5    33.2
  fa_err      386   0   1112.6    84.3   1372.9    40.2
  ========= ===== === ======== ======= ======== =======

  Every net routed, no antenna violation, no negative slack on these three (run on
  2026-12-19; ``fa_oob`` and ``fa_link`` before the pin spacing and margin above were set,
  which they did not need). ``fa_rfis`` was in detailed routing when the run was stopped; the
  other units were not reached. Under ``FA_RAM_MACROS``, ``fa_axi_arb`` (reorder buffer) and
  ``fa_port_cdc`` (receive and transmit FIFOs of 64 x 73 and 64 x 69 bits) hold arrays over
  4,096 bits, which the RAM wrappers map onto the platform's register-file macros; neither has
  been laid out yet. ``make synth SYNTH_TOP=fa_port_cdc SYNTH_CFG=boot_drive`` maps
  ``fa_port_cdc`` with four ``fakeregfile_64x64`` macros to 3,663 cells, WC setup slack
  1063.0 ps, BC hold slack 17.8 ps (after synthesis).
