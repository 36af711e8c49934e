Error and recovery unit (fa_err)
================================

One ``fa_err`` per port, in the core clock. It turns link events and the port units' error
events into PxSERR and PxIS bits, decides which errors are fatal, runs the port's stop
sequence (PxCMD.ST cleared, link lost, COMINIT from the device), reports PxCMD.CR and
PxCMD.FR, applies PxCMD.CLO and drives the link controls (``fa_link_ctl_t``). Ports are those
of the Interfaces chapter; no port was added. PxTFD and the Set Device Bits error handling are
built in fa_xport (completion actions through fa_rfis); fa_err sees their outcome as
``err_evt_i.dev_err``.

Sub-modules: ``fa_err_stop`` (stop state machine, CR, FR, fatal level); ``fa_err`` holds the
event mapping, CLO and the link controls.

::

   evt_i (link events) --+
   err_evt_i ------------+--> event map --> serr_set_o, is_set_o (registers)
   cmd/rfis/dma hb*_i ---+        |
                                  | fatal event, link stop trigger
                                  v
   reg2hw st, fre ------> fa_err_stop --> arb_block_o, flush_o, tx_flush_o,
   arb_blocked_i, idle_i,                 ci_clr_o, sact_clr_o, cr_o, fr_o, fatal_o
   arb_idle_i, tx_flush_done_i
   reg2hw clo ----------> CLO pulse   --> clo_o, clo_clr_o
   reg2hw sctl, port_reset -> link controls --> lctl_o

PxSERR and PxIS
---------------

Every output mask is registered: an event in cycle *t* shows on ``serr_set_o`` /
``is_set_o`` in cycle *t* + 1, one cycle wide. Events in one cycle are ORed. The table is
the whole mapping: no other event sets a PxSERR bit or one of these PxIS bits.

========================= ======================================== ========================
event                     PxSERR bits set                          PxIS bits set
========================= ======================================== ========================
evt_i.diag_n              DIAG.N                                   PRCS
evt_i.diag_w / b / c /    DIAG.W / B / C / H / S                   --
h / s
evt_i.diag_x              DIAG.X                                   PCS
evt_i.cominit             DIAG.X                                   PCS
evt_i.link_down           DIAG.N, ERR.C                            PRCS
evt_i.recovered      ERR.M                                    --
err_evt_i.proto_err       ERR.P, DIAG.T                            IFS (fatal)
err_evt_i.unknown_fis     DIAG.F                                   -- (UFS comes with the
                                                                   FIS's completion action)
err_evt_i.rx_nondata_err  ERR.T                                    INFS
err_evt_i.rx_data_err     ERR.T                                    IFS (fatal)
err_evt_i.rx_overflow     ERR.T                                    IFS (fatal)
err_evt_i.tx_retry        ERR.I                                    --
err_evt_i.tx_r_err        ERR.T, DIAG.H                            IFS (fatal)
err_evt_i.ovf             --                                       OFS (fatal)
err_evt_i.hbd, dma_hbd_i  ERR.E                                    HBDS (fatal)
err_evt_i.hbf, cmd_hbf_i, ERR.E                                    HBFS (fatal)
rfis_hbf_i, dma_hbf_i
err_evt_i.dev_err         --                                       -- (TFES comes with the
                                                                   FIS's completion
                                                                   action); fatal when
                                                                   PxFBS.EN = 0
========================= ======================================== ========================

DIAG.C, DIAG.B and DIAG.D of a bad frame come from the link's own events (it sees the CRC and
code errors); the core events add the ERR bits. PCS and PRCS are the AHCI mirrors of DIAG.X
and DIAG.N: the register unit sets the mirrored PxSERR bit on their ``is_set`` as well, so
PCS also rises for the COMINIT of a normal link start-up, as the AHCI specification (PxIS.PCS
reflects PxSERR.DIAG.X) defines. A COMINIT while the link was up additionally stops the port
(below). ``err_evt_i.dev_err`` with PxFBS.EN = 1 blocks only that device, which fa_fbs and
fa_xport do (``dev_block``); fa_err does nothing for it. CPDS is not built.

PxSERR bits and the events that set them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Serial ATA revision 3.x, section "SError register", and AHCI 1.3.1, section 3.3.12, define
the bits; this block sets them on these events (the unit that detects the event in brackets).

======== ====================================================================================
bit      set by
======== ====================================================================================
ERR.I    a command FIS answered with R_ERRp is retransmitted (fa_xport, ``tx_retry``; the
         transport's retry is the recovery action). If the last retry fails too, ERR.T,
         DIAG.H and IFS follow (``tx_r_err``).
ERR.M    PhyRdy lost in READY and regained without a COMRESET in between (fa_oob,
         ``recovered``, in the cycle PhyRdy rises again; ERR.C and DIAG.N were set at
         the loss).
ERR.T    a received frame with a bad end status (CRC, code error or receive FIFO overflow),
         data or non-data, and a transmitted frame whose final answer is R_ERRp.
ERR.C    PhyRdy lost while the link was up (``link_down``).
ERR.P    a transport protocol error: a FIS the port's state does not allow (fa_xport).
ERR.E    SLVERR or DECERR on any memory access of the port (HBDS and HBFS causes).
DIAG.N   every change of PhyRdy (both edges; fa_oob) and a link loss.
DIAG.I   never set: the PHY interface has no internal-error status, and the block has no
         elasticity buffer of its own (the PHY delivers receive data in the link clock).
DIAG.W   a COMWAKE received (fa_oob), also during a normal start-up.
DIAG.B   a received dword flagged ``rx_code_err`` (fa_link).
DIAG.D   never set: the PHY interface reports 8b/10b decode and disparity errors on the one
         ``rx_code_err`` flag, which the block reports as DIAG.B.
DIAG.C   a received frame with a CRC error (fa_link).
DIAG.H   R_ERRp sent for a received frame or received for a transmitted one (fa_link), and a
         transmitted frame whose final answer is R_ERRp (fa_xport).
DIAG.S   a link sequence error: a receive FIFO underflow in the link, or EOFp outside a frame
         (fa_link, doc/link.rst).
DIAG.T   a transport protocol error (with ERR.P).
DIAG.F   a FIS of unknown type received (fa_xport; PxIS.UFS reads this bit).
DIAG.X   a COMINIT received (fa_oob), in any state but OFFLINE, also in the listen mode of
         staggered spin-up and at a normal start-up (PxIS.PCS reads this bit).
======== ====================================================================================

INFS against IFS: a CRC or code error on a non-data FIS (``rx_nondata_err``: the link
answers R_ERRp, the FIS is dropped, the port goes on) sets ERR.T and PxIS.INFS only; the same
error on a Data FIS (``rx_data_err``) sets ERR.T and PxIS.IFS and is fatal.

Host bus errors by memory source
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

AHCI 1.3.1, sections 3.3.5 (PxIS.HBFS, PxIS.HBDS) and 6.1.2: a host bus error on a control
structure or a received-FIS write is a host bus fatal error; on data it is a host bus data
error. Both set ERR.E and are fatal (the port stops as below; PxCI and PxSACT keep their
bits; software clears PxCMD.ST to recover).

=============================== ============ ================================================
access (unit)                   PxIS         what the port still does
=============================== ============ ================================================
command header read (fa_cmd)    HBFS         nothing is sent for the slot
command FIS read (fa_cmd)       HBFS         nothing is sent for the slot
PRD entry read (fa_dma)         HBFS         no data of the command is moved
data read, memory to device     HBDS         the Data FIS in progress is ended (the
(fa_dma)                                     transmit FIFO is flushed at the stop)
data write, device to memory    HBDS         later bursts of the FIS are dropped
(fa_dma)
PRD byte-count write (fa_dma)   HBFS         the command does not complete
received-FIS write (fa_rfis)    HBFS         the FIS's completion action (PxCI/PxSACT
                                             clears, PxIS.DHRS/PSS/DSS/SDBS) is not
                                             applied; its register effects (PxTFD, PxSIG)
                                             are, as doc/xport.rst states
=============================== ============ ================================================

A bit that reports a finished part of the command is not withdrawn by a later host bus
error of the same command. In particular PxIS.DPS (AHCI 1.3.1, section 3.3.5: a PRD entry
with the I bit set has transferred all of its data) is set when that entry's data writes have
their OKAY responses, before the command's D2H Register FIS is written; a DECERR on that FIS
write then adds HBFS but leaves DPS set. So a READ DMA EXT whose first PRD entry has the I
bit and whose FIS-region write fails reads PxIS = HBFS | DPS | DHRS (0x20000021): DHRS
because the D2H Register FIS's register effects are applied, as for the PRD-table error.

Fatal errors
------------

A fatal event (IFS, OFS, HBDS, HBFS causes above, and ``dev_err`` with PxFBS.EN = 0) while the
port runs (state RUN, BLOCK, FLUSH or HALT) sets ``fatal``; ``fatal_o`` is high while
``fatal`` is set or the state is HALT. While ``fatal_o``: fa_cmd fetches, picks and hands out
nothing new, fa_xport takes no new descriptor; the units finish what is in flight, so every
granted AXI transaction drains. PxCI and PxSACT stay set. ``fatal`` clears when the stop
sequence of a PxCMD.ST clear completes. A fatal event while the state is IDLE (PxCMD.ST = 0)
sets its PxIS and PxSERR bits only.

Stop state machine (fa_err_stop)
--------------------------------

============ ============================================================================
state        outputs and transitions
============ ============================================================================
IDLE         ST = 0, nothing running. ``cr_o`` = 0. -> RUN when ``reg2hw_i.st``.
RUN          ``cr_o`` = 1. -> BLOCK (kind ST) when ``!st``; else -> BLOCK (kind LINK) on
             ``evt_i.link_down`` or ``evt_i.cominit``.
BLOCK        ``cr_o`` = 1, ``arb_block_o`` = 1. -> FLUSH when ``arb_blocked_i``;
             ``tx_flush_o`` pulses in the cycle of that transition.
FLUSH        ``cr_o``, ``arb_block_o``, ``flush_o`` = 1. Waits for ``tx_flush_done_i``
             (latched) and then for ``idle_i && arb_idle_i`` in the same cycle, at least
             two cycles after entry. -> CLEAR for kind ST, -> HALT for kind LINK.
CLEAR        one cycle: ``ci_clr_o`` and ``sact_clr_o`` = slots 0 .. NS-1, ``flush_o``
             and ``arb_block_o`` still 1, ``cr_o`` = 0; ``fatal`` clears. -> IDLE.
HALT         link stop done, ST still 1: ``cr_o`` = 1, ``fatal_o`` = 1, no flush, no
             block (FIS reception goes on, e.g. the device's signature after it comes
             back). PxCI/PxSACT keep their bits. -> BLOCK (kind ST) when ``!st``.
============ ============================================================================

ST falling while in BLOCK or FLUSH of a LINK stop turns it into an ST stop (CLEAR at the
end). The kind ST covers GHC.HR too: the register unit forces ST to 0.

``flush_o`` is released at the end of the stop (IDLE, or HALT), not held until ST is set
again: with ST = 0 and FRE = 1 the port must still receive FISes (the signature D2H Register
FIS after a COMRESET), which needs fa_xport and fa_rfis out of flush. No command can start in
IDLE (PxCI writes are ignored while ST = 0) or in HALT (``fatal_o``).

``cr_o`` is 1 in RUN, BLOCK, FLUSH and HALT: while ST = 1 and through the drain. It falls in
the cycle of the ``ci_clr_o`` pulse, so a driver that polls CR = 0 then reads PxCI = 0.

FR: ``fr_o`` is set while ``reg2hw_i.fre`` = 1; after FRE falls it stays 1 until ``idle_i``
(every unit of the port idle, so fa_rfis has no FIS write open), then falls.

Link controls and CLO
---------------------

``lctl_o`` (register): ``det``, ``spd``, ``ipm`` = PxSCTL fields of ``reg2hw_i``;
``reset_tgl`` toggles in the cycle after each ``reg2hw_i.port_reset`` pulse (fa_oob performs
one COMRESET per change).

CLO: while ``reg2hw_i.clo`` is 1 and not yet served, ``clo_o`` and ``clo_clr_o`` pulse
together for one cycle (registered: the cycle after CLO is seen); the served flag clears when
``reg2hw_i.clo`` reads 0, so each CLO write gives one pulse.

Ports
-----

All ports of the Interfaces chapter. All outputs are registers. Inputs act in the cycle they
arrive (events are one-cycle pulses; ``idle_i``, ``arb_*``, ``tx_flush_done_i`` as above).

Latency
-------

* Event to ``serr_set_o`` / ``is_set_o``: 1 cycle.
* Fatal event to ``fatal_o``: 1 cycle.
* ST falling (as seen on ``reg2hw_i.st``) to ``arb_block_o``: 1 cycle; ``arb_blocked_i`` to
  ``flush_o`` and ``tx_flush_o``: 1 cycle; the last of ``idle_i && arb_idle_i`` and the
  latched ``tx_flush_done_i`` to the ``ci_clr_o`` pulse with ``cr_o`` = 0: 1 cycle; ``flush_o``
  falls one cycle later.

Error behaviour and hazards
---------------------------

* ``flush_o`` never rises before ``arb_blocked_i`` was seen, so no grant can race with the
  flush; requests the units withdraw under flush were never granted.
* ``ci_clr_o``/``sact_clr_o`` pulse only at the end of an ST stop, after every unit and the
  arbiter reported idle, so no completion of the port can follow them.
* No timeout: a unit that never becomes idle holds the port in FLUSH with CR = 1. The
  transmit flush acknowledge comes from the link domain, so the stop needs the PHY clock of
  the port running.

Verification hooks
------------------

Observable: every output; internally ``u_stop.state_q`` (``fa_err_stop`` state, encoding
IDLE 0, RUN 1, BLOCK 2, FLUSH 3, CLEAR 4, HALT 5). Assertions carried: ``flush_o`` implies
``arb_block_o``; ``flush_o`` rises only after ``arb_blocked_i``; ``tx_flush_o`` only at the
rise of ``flush_o`` and one cycle wide; ``ci_clr_o``/``sact_clr_o`` only while ``flush_o``,
with ``cr_o`` = 0, one cycle wide; ``arb_block_o`` falls only together with ``flush_o``;
``clo_o`` only while PxCMD.CLO is set, one cycle wide, and once per CLO write (not again
until PxCMD.CLO has read 0); every PxSERR set pulse comes from an
event of the cycle before.

Not built yet
-------------

* PxIS.CPDS (no cold presence detection), PxIS.IPMS (no port multiplier status check),
  PxSERR.DIAG.I and DIAG.D (see the bit table: the PHY interface carries no such status).
* A link loss or a COMINIT while ST = 1 stops the port (HALT) whether or not commands are
  outstanding (fa_err does not see PxCI); software clears ST to restart the port.
