Architecture
============

Fife-AHCI is an eight-port Serial ATA host bus adapter with AHCI register semantics
(Serial ATA AHCI specification 1.3.1), 32-slot Native Command Queuing per port, FIS-based
switching for port multipliers, a 128-bit AXI4 scatter-gather DMA manager and weighted
quality-of-service arbitration across ports. It sits in a storage controller that fans one
memory system out to many drives: eight ports compete for the same AXI bandwidth, and QoS
among ports, and among queued commands within a port, keeps a rebuild stream from starving a
latency-sensitive boot or journal drive.

Block diagram
-------------

::

            AXI4-Lite                                     AXI4 manager (128 bit)
               |                                                   ^
     +---------v----------+                          +-------------+------------+
     | fa_regs            |  reg2hw / hw2reg         | fa_axi_arb               |
     | global + port regs |<----------------+        | read / write pick (QoS)  |
     | IS, CCC, irq       |                 |        | ID pool, reorder buffer  |
     +---------+----------+                 |        | write-data mux, B order  |
        irq_o, irq_port_o                   |        +-------------+------------+
                                            |                      ^ per-port channel set
   +----------------------------------------+----------------------+------------------+
   | fa_port (x NP)                         |                      |                  |
   |  +--------+  desc  +----------+  cmd +-+------+        +------+---------+        |
   |  | fa_cmd |------->| fa_xport |----->| fa_dma |------->| fa_port_mem_mux|        |
   |  | sched  | CFIS   | port FSM |      | PRD/   |        +------+---------+        |
   |  +---+----+        +-+--+--+--+      | rotator|               ^                  |
   |      |               |  |  |         +--+--+--+        +------+---------+        |
   |      | reads  fa_fbs-+  |  +-> fa_rfis --|--|----------->|  FIS writes   |        |
   |      +----------------->|     (fence)    |  |           +---------------+        |
   |                 fa_err  |                |  |                                    |
   |                  (stop, errors)          |  |                                    |
   |  ===================== fa_port_cdc: rx FIFO / tx FIFO / status / events ======== |
   |                         fa_link (CRC, scrambler, CONT, HOLD, ALIGN)              |
   |                         fa_oob  (COMRESET, COMINIT, COMWAKE, speed)              |
   +-----------------------------------+---------------------------------------------+
                                       | 32-bit PHY bundle on phy_clk[p] (150 MHz)

Units
-----

============================================ ============ ====== ===========================
unit                                         folder       domain instances
============================================ ============ ====== ===========================
shared package                               rtl/pkg      -      -
common cells                                 rtl/common   -      -
register and interrupt unit                  rtl/regs     core   one, a bank per port
command fetch and slot scheduler             rtl/cmd      core   per port
port transport FSM                           rtl/xport    core   per port
FIS-based switching context table            rtl/fbs      core   per port
scatter-gather DMA engine                    rtl/dma      core   per port
received-FIS engine                          rtl/rfis     core   per port
transport FIFOs and clock crossing           rtl/fifo     both   per port
link layer                                   rtl/link     link   per port
OOB and speed control                        rtl/oob      link   per port
AXI arbiter and QoS regulator                rtl/axi      core   one (and a mux per port)
error and recovery unit                      rtl/err      core   per port
top level, port wrapper, config wrappers     rtl/top      both   -
============================================ ============ ====== ===========================

Hierarchy: ``fa_ahci_storage_server`` / ``fa_ahci_boot_drive`` (configuration wrappers) ->
``fa_ahci_flat`` (flat AMBA ports, struct binding) -> ``fa_ahci_top`` -> ``fa_regs``,
``fa_axi_arb``, ``fa_port`` x NP. ``fa_port`` holds the link domain (``fa_oob``, ``fa_link``
and the link reset synchronizer), the clock crossing ``fa_port_cdc`` and ``fa_port_core``,
the core side: ``fa_cmd``, ``fa_xport``, ``fa_fbs``, ``fa_dma``, ``fa_rfis``, ``fa_err``,
``fa_port_mem_mux``, the sharing of the FIFO ports between ``fa_xport`` and ``fa_dma`` and
the OR of the units' register masks.

Clock and reset domains
-----------------------

* ``clk``, the core clock, 500 MHz: registers, AXI4-Lite, AXI4 and every core-side unit.
* ``phy_clk[p]``, 150 MHz per port from its PHY: fa_link, fa_oob and the link side of
  fa_port_cdc. At Gen1 and Gen2 the PHY qualifies dwords with ``valid`` and ``tx_ready``
  strobes; at Gen3 a dword moves every cycle.
* ``rst_n`` is asserted asynchronously and released through ``fa_rst_sync`` in each domain.
  Control state is reset; datapath registers have enables and no reset.
* Crossings, all in fa_port_cdc and all built from rtl/common cells: the receive and
  transmit data FIFOs (gray-code pointers), a small FIFO of transmit-frame results, an event
  synchronizer for link events, and handshake bus synchronizers for quasi-static status
  (PxSSTS) and control (PxSCTL).
* GHC.HR is no reset pin: it stops every port as a PxCMD.ST clear does, waits until the AXI
  manager has no transaction open, restores the register defaults, makes every port perform
  a COMRESET and clears itself.

Data widths
-----------

=================================== =================================================
boundary                            width
=================================== =================================================
AXI4 manager                        128 bits (storage-server), 64 (boot-drive)
AXI4-Lite                           32 bits
port-to-arbiter channels            AXI data width; requests ``fa_mem_req_t``
transport FIFOs, core side          AXI data width + sideband (``fa_rx_meta_t``)
transport FIFOs, link side          one dword
PHY                                 one dword + 4 K-character flags
=================================== =================================================

Flow control and credits
------------------------

* A port raises an AXI read only when it has reserved room for the whole response: transmit
  FIFO free space less the bytes of reads still outstanding, or room in its command or PRD
  buffer. It raises a write only when every beat can stream at one beat per cycle (the
  receive FIFO holds the whole burst, or the frame has ended). So no AXI transaction ever
  waits on a port, RREADY and BREADY never fall, and every ID returns to the pool whatever a
  port or its drive does.
* The arbiter returns read data and write completions to each port in that port's request
  order. A port that stops taking read data stalls only its own delivery.
* Each port has programmable caps on outstanding reads and writes and some IDs are reserved
  for urgent ports, so one port can never hold the whole pool.
* HOLDp: the receive FIFO's free-space watermark leaves room for the crossing latency plus the
  20 dwords a transmitter may still send after HOLDp (doc/fifo.rst gives the arithmetic). The
  transmitter sends HOLDp when its FIFO runs dry mid-frame.

Completion ordering
-------------------

Each port numbers the AXI writes its units issue (``fa_port_mem_mux``). A completion (a D2H
Register FIS that ends a command, an SDB FIS that clears PxSACT bits) is queued in fa_rfis
with the number of the last write accepted before it; the received-FIS write is issued only
after every earlier write of the port has its response, and PxCI or PxSACT bits clear, PxIS
bits set and the interrupt lines rise only after the received-FIS write's own response. The
PRDBC write-back is issued before the completion is queued, so it is among the writes the
fence waits for. This is stricter than "the same slot" and needs nothing of the
interconnect's ordering. The receive path does not stall on the fence: fa_rfis queues at
least two FISes and the transport FSM goes on to the next frame.

Register collisions: where a software write and a hardware update hit the same bit in the
same cycle, the software write wins, bit by bit; a software write of 0 to a write-1-to-set
or write-1-to-clear bit is no write. Hardware clears PxCI/PxSACT no later than it sets the
PxIS bit that reports it.

Errors
------

================================================== ============================================
event                                              action
================================================== ============================================
CRC or code error on a received non-data FIS       R_ERR; PxSERR; PxIS.INFS; port goes on
CRC error or R_ERR on a Data FIS, link protocol    PxSERR; PxIS.IFS; port stops fetching,
error in a data phase                              in-flight AXI drains; other slots stay set
D2H Register or SDB with ERR                       PxTFD; PxIS.TFES; no new command until ST is
                                                   cleared (FBS: only that device)
SLVERR or DECERR on a command, PRD or FIS access   PxIS.HBFS; port stops; transaction drained
SLVERR or DECERR on a data access                  PxIS.HBDS; port stops; transaction drained
Receive FIFO overflow (device ignored HOLDp)       R_ERR, PxSERR, PxIS.IFS
COMINIT while up, PhyRdy lost                      PxSERR DIAG X or N; PxIS.PCS or PRCS;
                                                   commands stop
PxCMD.ST cleared, COMRESET, GHC.HR                 stop new requests, discard ungranted ones,
                                                   drain granted ones, then clear PxCI,
                                                   PxSACT, CR
================================================== ============================================

A port never leaves an AXI transaction open and never reports a slot complete that did not
finish. A stopped port keeps its PxCI and PxSACT bits until software clears PxCMD.ST.

Scheduling and QoS
------------------

Within a port (fa_cmd): a slot is eligible when issued, not yet sent, its device context can
take a command, and no barrier stands before it. A non-queued command waits until every
earlier queued command has completed, and later commands wait for it. Among eligible slots
the scheduler picks the highest class (PxSCLS), then the oldest within the class (an age
matrix); a slot passed over more than the aging threshold (PxQOS.AGE) is promoted to the top
class.

Across ports (fa_axi_arb): reads and writes are arbitrated separately. Urgent ports
(PxQOS.URG) win over the rest, round-robin among themselves, while their token bucket has
tokens; the rest share by deficit-weighted round-robin counted in bytes with the weights of
PxQOS.WEIGHT. A per-port token bucket (PxTB rate and depth, tick from the QOS_TICK register)
makes a port ineligible when empty. AxQOS comes from PxQOS.AXQOS.

Configurations
--------------

=================== =============== ============
field               storage-server  boot-drive
=================== =============== ============
ports               8               2
slots per port      32              8
FBS contexts        16              2
AXI data width      128             64
outstanding reads   32              4
outstanding writes  32              4
receive FIFO        8 KB            512 B
transmit FIFO       2 KB            512 B
=================== =============== ============

Both use 64-bit AXI addresses (CAP.S64A = 1), a 12-bit AXI4-Lite address and a 500 MHz core
clock (``cycles_per_ms`` = 500,000). The OOB timeouts are counted in link cycles; tests pass a
copy of a shipped configuration with shorter ones.

Targets
-------

At storage-server with 200-cycle memory latency (each measured by a test under ``make test``
that fails when it misses; results in the README):

* eight ports streaming 8 KB Data FIS reads at Gen3 each sustain at least 95% of link payload;
* PxCI write to the first dword of the H2D Register FIS in the transmit FIFO: at most 40 core
  cycles beyond the two memory round trips;
* D2H FIS EOF to interrupt, coalescing off: at most 30 core cycles after the last write
  response;
* under saturation with AXI at half throughput, each port's share within 5% of its weight;
* a high-priority port's DMA grant waits at most 64 core cycles.

Layout: ASAP7 with a 500 MHz core clock and 150 MHz link clocks (``make pnr``, outside the
per-landing CI).
