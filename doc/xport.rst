Port transport FSM (fa_xport)
=============================

Function
--------

``fa_xport`` (``rtl/xport``, one per port, core clock) is the transport layer of the port and
the AHCI port state machine of the Serial ATA AHCI specification 1.3.1, section 5, in its
final state structure: one machine per port that sends command FISes, reacts to every FIS
the device sends, runs the data phases through ``fa_dma`` and turns every register effect
into a request to ``fa_rfis``. With a port multiplier and PxFBS.EN = 1 each frame is handled
in the device context named by its PMP field; the contexts live in ``fa_fbs`` (see
doc/fbs.rst). With PxFBS.EN = 0 every frame uses context 0.

``fa_xport`` never touches memory itself. It reads the receive FIFO (FIS headers and the
bodies of non-data FISes), writes the transmit FIFO (command FISes, Data FIS header dwords,
ATAPI command packets) and hands the FIFO read or write port to ``fa_dma`` for Data FIS
payloads (``rx_sel_dma_o``, ``tx_sel_dma_o``).

Block diagram
-------------

::

   rx FIFO --> fa_xport_rx ----frame----> fa_xport_ctl <---------- desc / txs / evt / clo
               (header, body buffer,      |  dispatch, sequencing, FIFO selects,
                16 dwords, discard)       |  flags (halt, signature, after-reset busy)
                     ^ ack/discard        |
                     +--------------------+--> fa_xport_work: working register
                                          |      fa_xport_fis (non-data FIS effects)
                                          |      fa_xport_op  (status, reset, CLO, DMA answer)
                                          |      DMA command register, slot lookup
                                          +--> fa_xport_txs: status queue (fa_sync_fifo),
                                          |      outstanding CFIS, ATAPI packet
   tx FIFO <-- fa_xport_tx <--request-----+----> dcmd/drsp (fa_dma)
               (CFIS, Data FIS header,    +----> rreq (fa_rfis)
                ATAPI packet)             +----> ctx_rd/ctx_wr (fa_fbs), sinfo (fa_cmd)

Sub-modules (one file each in ``rtl/xport``):

============== ==============================================================================
module         function
============== ==============================================================================
fa_xport       unit top: instances, elaboration checks, interface assertions
fa_xport_rx    receive FIFO reader: header entry, body collection into a 16-dword buffer,
               frame length and end status, payload discard
fa_xport_tx    transmit FIFO writer: CFIS from the CFIS buffer with the PMP field patched,
               Data FIS header dword, ATAPI command packet as a Data FIS
fa_xport_fis   combinational effect of one received non-data FIS on its device context: new
               context, fa_rfis request, error events, follow-up
fa_xport_op    combinational effect of the other operations: transmit status, link reset,
               CLO, DMA answer (position, PIO end)
fa_xport_work  the working register (result of the current operation's compute cycle), the
               DMA command register and the slot looked up in the scheduler
fa_xport_txs   transmit status queue (an ``fa_sync_fifo`` of ``CFG.num_ctx + 1`` entries:
               kind and context of every frame written and not yet acknowledged), the
               outstanding CFIS with its retry count, the pending ATAPI packet and
               ``cfis_release_o``
fa_xport_ctl   the port state machine: state register, dispatch, FIFO selects, writer
               requests, context and fa_rfis outputs, events
fa_xport_next  next-state logic of the state machine (combinational; the transitions of the
               table below)
fa_xport_flags port-level flags: pending link-reset and CLO actions, signature arming,
               after-reset busy of context 0, halt, devices in error, ``dev_block_o``
fa_xport_pkg   unit package: the state encoding ``state_e`` shared by fa_xport_ctl and
               fa_xport_next (first in ``rtl/xport/xport.f``)
============== ==============================================================================

Device context use
------------------

The context fields of ``fa_ctx_t`` are used as follows (``fa_xport`` is their only writer
apart from the clears of ``fa_fbs``):

=============== =============================================================================
field           meaning as maintained by fa_xport
=============== =============================================================================
state           ``FA_DEV_BUSY``: a command was sent (R_OK) and the device has not released
                it yet (no D2H with BSY = DRQ = 0, no PIO end, no C-bit completion).
                Otherwise ``FA_DEV_DATA_IN`` / ``FA_DEV_DATA_OUT`` while a data phase is
                open (``dp_valid``, direction ``dp_write``), else ``FA_DEV_IDLE``.
                ``FA_DEV_ERROR`` after a D2H, SDB or PIO E_Status with ERR; it is left only
                by a flush or PxFBS.DEC (the context is then cleared).
active          slots sent to the device (R_OK) and not yet completed
nq_active       the command awaiting release (``nq_slot``) is non-queued
nq_slot         slot of the last command sent (the one a D2H with BSY = 0 releases)
dp_valid        a data phase is open for ``dp_slot``: opened at R_OK of a non-queued
                command with PRDTL != 0 (closed at its completion) or by a DMA Setup FIS
                (closed when an SDB clears that slot or by the next DMA Setup)
dp_write        data phase direction: 1 = memory to device
dp_pos          DMA position handed to and returned by fa_dma
dp_remain       bytes left: DMA Setup transfer count, PIO Setup transfer count, or
                0xFFFFFFFF (unknown) for a non-queued DMA command
pio_active      a PIO Setup was received; ``pio_estatus`` is applied at the end of its data
pio_estatus     E_Status of that PIO Setup
pio_irq         that PIO Setup had I = 1 (and no ERR): PxIS.PSS is set at its PIO end
tfd_sts,        the device's last status and error as the host knows it; BSY is set in
tfd_err         ``tfd_sts`` at R_OK of a command (not written to PxTFD)
=============== =============================================================================

The context of a frame is ``fbs_en ? PMP : 0``; the context of a command is
``fbs_en ? desc.pmp : 0``. A frame with PxFBS.EN = 1 and PMP >= ``CFG.num_ctx`` is dropped
with ``err_evt_o.proto_err``.

Receive FIFO reader (fa_xport_rx)
---------------------------------

States:

========= =========================================================================== ========
state     action                                                                      ready
========= =========================================================================== ========
P_HDR     pop one entry. An entry without sof is dropped (stray). An sof entry:        yes
          dword 0 is stored in buffer word 0, length = 1. If the entry also has eof:
          -> P_HOLD. Else Data FIS type (0x46) -> P_DHOLD, other types -> P_BODY.
P_BODY    pop entries; lane l of an entry is stored in buffer word length + l while    yes
          below 16; the length counts every dword (saturating at 63). eof entry:
          store its status -> P_HOLD.
P_HOLD    a complete non-data frame is offered to fa_xport_ctl; on ack -> P_HDR.       no
P_DHOLD   a Data FIS header is offered; ack -> P_HDR (the DMA engine now owns the      no
          FIFO), ack with discard -> P_DISC.
P_DISC    pop entries up to and including the eof entry -> P_HDR.                      yes
========= =========================================================================== ========

``rx_ready_o`` is high in the "yes" states while ``rx_sel_dma_o`` is low. A discard request
(flush while a Data FIS was already handed over but its DMA command not yet accepted) moves
the reader from P_HDR to P_DISC as well. The buffer and the header are registers that stay
stable from P_HOLD until the ack, so the ``fis`` field of the fa_rfis request is driven
straight from them.

Transmit FIFO writer (fa_xport_tx)
----------------------------------

One request at a time, accepted only when idle (the controller never asks otherwise):

* CFIS: ``n = clamp(cfl, 1, 16)`` dwords from CFIS buffer ``buf``, beats 0.. of
  ``cfis_rd_beat_o``; each beat becomes one transmit entry of ``min(NDW, left)`` dwords; the
  first entry has sof and its dword 0 bits 11:8 replaced by the command header's PMP, the
  last has eof.
* Data FIS header: one entry, ``ndw = 1``, sof, no eof, dword
  ``{16'h0, 4'h0, pmp, 8'h46}``. ``fa_dma`` writes the payload and the eof entry after it.
* ATAPI packet: the header entry as above, then ``n`` (1..4) dwords of the command packet
  from byte 0x40 of the CFIS buffer (beat ``0x40 / DWB``), last entry with eof.

The CFIS buffer read has one cycle of latency; the writer issues a beat address only when
its output register is empty or being emptied in that cycle, so an entry leaves at most
every second cycle. The first read is issued in the cycle the request is accepted, so the
first CFIS entry is on ``tx_valid_o`` two cycles after the descriptor handshake.
``tx_valid_o`` and the entry are registered. A flush drops the entry in the output register
and ends the request (nothing is written to the transmit FIFO while ``flush_i`` is high; the
error unit's transmit flush discards what was written before).

Control state machine (fa_xport_ctl)
------------------------------------

One operation runs at a time. Every operation that needs a context presents the context
index on ``ctx_rd_idx_o`` in the dispatch cycle and uses ``ctx_rd_i`` in the next cycle;
the new context is kept in a working register and written back with ``ctx_wr_o`` before
the machine returns to S_IDLE.

Dispatch in S_IDLE, in this priority:

1. ``txs_valid_i``: the status is popped. With the status queue empty, or while quiescent
   (``flush_i`` or halted, see below), it is dropped; otherwise the queue head is popped,
   its context read, -> S_TXS.
2. a pending link reset (``evt_i.link_reset`` seen) -> S_LRST.
3. a pending CLO (``clo_i`` seen): context 0 read -> S_CLO.
4. a frame from fa_xport_rx: bad-PMP frames are dropped (proto_err, or rx_nondata_err if
   their status is bad); a non-data frame -> S_FRM; a Data FIS header -> S_DHDR (context
   read).
5. ``desc_valid_i`` when not quiescent, ``fatal_i`` low, no CFIS outstanding, no ATAPI
   packet pending and the status queue not full: ``desc_ready_o``, the descriptor is kept,
   the writer starts the CFIS -> S_CFIS.

States and transitions:

============== ======================================================================
state          action and next state
============== ======================================================================
S_IDLE         dispatch (above)
S_CFIS         wait for the writer; then push a CFIS entry on the status queue
               -> S_IDLE. Flush: abandon the CFIS -> S_IDLE.
S_TXS          handle the status of the queue head (table below) -> S_WB, S_CFIS
               (retransmission) or S_IDLE
S_LRST         action PxTFD = 0x7F/0x00, PxSIG = 0xFFFFFFFF (post = 0); context 0 := idle
               with ``tfd_sts`` = 0x7F; arm the signature; context 0 busy after reset
               -> S_WB
S_CLO          context 0: BSY and DRQ cleared in ``tfd_sts``, state idle, no data phase,
               ``nq_active`` cleared; action PxTFD update (post = 0); device released
               -> S_WB
S_FRM          effect of the non-data frame from fa_xport_fis (table below) -> S_WB
S_DHDR         Data FIS header: if the context has a device-to-memory data phase open
               (and is not in error, not quiescent): ack the reader, ``rx_sel_dma_o``,
               look up ``dp_slot`` on ``sinfo_slot_o`` -> S_RX_SINFO. Otherwise ack with
               discard (proto_err unless quiescent or the context is in error) -> S_IDLE
S_RX_SINFO     build ``FA_DMA_OP_RX`` (slot, CTBA, PRDTL, ``dp_pos``) -> S_RX_CMD
S_RX_CMD       ``dcmd_valid_o`` until ``dcmd_ready_i`` -> S_RX_WAIT. Flush: withdraw,
               drop ``rx_sel_dma_o``, discard the payload in the reader -> S_IDLE
S_RX_WAIT      on ``drsp_valid_i``: ``rx_sel_dma_o`` drops; result OK: ``dp_pos`` :=
               returned position, ``dp_remain`` -= bytes (saturating), PIO end if
               ``pio_active`` -> S_WB; result error: event, halt -> S_IDLE; STOPPED
               -> S_IDLE
S_WB           write the context back, pulse ``dev_release_o`` if the device was
               released -> S_PRDBC_SINFO (PRDBC needed), S_RREQ (request pending),
               S_FU
S_PRDBC_SINFO  build ``FA_DMA_OP_PRDBC`` (slot, byte count of the context) -> S_PRDBC_CMD
S_PRDBC_CMD    ``dcmd_valid_o`` until ready -> S_PRDBC_WAIT
S_PRDBC_WAIT   on ``drsp_valid_i`` -> S_RREQ (result STOPPED: the request's ci_clr and
               sact_clr are removed)
S_RREQ         ``rreq_valid_o`` until ``rreq_ready_i`` -> S_FU
S_FU           ack the frame in the reader (non-data frames); follow-up: data out or
               PIO out -> S_DO_HDR; ATAPI packet -> S_ACMD; none -> S_IDLE. A follow-up
               with the status queue full is dropped with proto_err.
S_DO_HDR       writer sends the Data FIS header; push a data entry on the status queue;
               build ``FA_DMA_OP_TX`` (``max_bytes = min(dp_remain, 8192)``) -> S_DO_CMD.
               Flush: abandon -> S_IDLE
S_DO_CMD       ``tx_sel_dma_o``, ``dcmd_valid_o`` until ready -> S_DO_WAIT. Flush:
               withdraw -> S_IDLE
S_DO_WAIT      on ``drsp_valid_i``: ``tx_sel_dma_o`` drops; OK: ``dp_pos``,
               ``dp_remain`` updated -> S_WB; OK with 0 bytes (nothing left in the PRD
               table; the header entry is in the transmit FIFO without payload):
               proto_err, halt -> S_IDLE; error: event, halt -> S_IDLE
S_ACMD         writer sends the ATAPI packet; push a PIO-data entry on the status queue;
               ``cfis_release_o`` -> S_IDLE
============== ======================================================================

Transmit status handling (S_TXS):

========== ==================== =======================================================
entry      result               effect
========== ==================== =======================================================
CFIS       R_OK, C = 0          context: slot added to ``active``, ``nq_slot`` = slot,
                                ``nq_active`` = !queued, state BUSY, BSY set in
                                ``tfd_sts``; non-queued with PRDTL != 0: data phase
                                opened at position 0, ``dp_remain`` = 0xFFFFFFFF.
                                ATAPI (non-queued): the CFIS buffer is kept for the
                                packet; otherwise ``cfis_release_o``.
CFIS       R_OK, C = 1          completion at once: request (post = 0) with ci_clr of
                                the slot and PxTFD = ``tfd_sts`` with BSY cleared;
                                device released; ``cfis_release_o``.
CFIS       R_ERR, aborted,      retransmit from the CFIS buffer (the buffer is still
           flushed              held) up to 3 times; the fourth failure:
                                ``err_evt_o.tx_r_err``, halt.
Data       R_OK                 nothing (the position was updated at the DMA response)
PIO data   R_OK                 PIO end (below)
Data, PIO  R_ERR, aborted,      ``err_evt_o.tx_r_err``, halt
           flushed
========== ==================== =======================================================

The ``dmat`` flag of a status is not used: a Data FIS ended early by DMATp counts as sent
with the bytes ``fa_dma`` produced.

PIO end (after the Data FIS of a PIO Setup, in either direction; only while
``pio_active``): ``tfd_sts`` := E_Status, request (post = 0) PxTFD = {E_Status, ``tfd_err``}
and PxIS.PSS if ``pio_irq`` (so the interrupt follows the data's write responses);
``dp_remain`` := 0xFFFFFFFF (the PIO count ends with its block, so the DMA data phase of an
ATAPI command after its packet has no count);
``pio_active`` cleared; E_Status ERR: PxIS.TFES, ``dev_err``, state ERROR; else E_Status
BSY = 0 and DRQ = 0: completion of the non-queued command (below).

Completion of a non-queued command (D2H with BSY = DRQ = 0 or PIO end, state BUSY and
``nq_active``): if a data phase is open for ``nq_slot`` a PRDBC write-back with
``dp_pos.byte_cnt`` is issued and answered first; then the request carries ci_clr of the
slot. The context drops the slot from ``active``, closes the data phase, clears
``nq_active`` and ``pio_active``; the device is released.

Received non-data FIS effects (fa_xport_fis)
--------------------------------------------

Frames whose end status has crc_err, code_err, overflow or aborted are dropped:
``err_evt_o.rx_nondata_err`` (and ``rx_overflow`` for overflow). A known type whose length
is not its FIS length (D2H 5, SDB 2, PIO Setup 5, DMA Setup 7, DMA Activate 1 dwords; a
Data FIS without payload) is dropped with ``proto_err``. ``post`` is PxCMD.FRE. "I" is dword
0 bit 14. A posted request carries the frame's PMP and its dwords (``fis``); a request with
post = 0 carries PMP 0 and zero dwords.

============ =================================================================================
FIS          effect
============ =================================================================================
D2H Register post RFIS (5 dwords); PxTFD = {status, error}; PxIS.DHRS if I and no ERR;
(0x34)       signature armed: PxSIG = {LBA high, LBA mid, LBA low, count} and disarm. ERR:
             PxIS.TFES (not DHRS), ``dev_err``, state ERROR. Else BSY = DRQ = 0 with state
             BUSY: non-queued command: completion; queued: ci_clr of ``nq_slot`` (PxSACT
             stays), state leaves BUSY, device released. BSY = DRQ = 0 also ends the
             after-reset busy of context 0.
Set Device   post SDBFIS (2 dwords); sact_clr = SActive & ``active``; PxTFD status bits 6:4
Bits (0xA1)  and 2:0 from the FIS, 7 and 3 kept from ``tfd_sts``, error from the FIS;
             PxIS.SDBS if I and no ERR; N (bit 15): ``sntf_set`` bit PMP; ERR: TFES (not
             SDBS), ``dev_err``, state ERROR. The cleared slots leave ``active``; a data
             phase of a cleared slot closes.
PIO Setup    post PSFIS (5 dwords); PxTFD = {status, error}. Needs state BUSY with
(0x5F)       ``nq_active`` (else proto_err): ``pio_active``, ``pio_irq`` = I and no ERR in
             the status (PxIS.PSS is set at the PIO end, once the data of this PIO Setup
             has been transferred: AHCI 1.3.1, section 3.3.5, PxIS.PSS),
             ``pio_estatus`` = E_Status (dword 3 bits 31:24), ``dp_remain``
             = transfer count (dword 4 bits 15:0). D = 1: the next Data FIS goes to fa_dma
             (RX), then PIO end. D = 0: follow-up ATAPI packet if this context's packet is
             pending
             (``ceil(count/4)`` dwords, 1 to 4), else PIO out: a Data FIS of
             ``min(count, 8192)`` bytes by ``FA_DMA_OP_TX``; PIO end at its R_OK. A
             count of 0 with D = 0 is a proto_err (no follow-up).
DMA Setup    post DSFIS (7 dwords); PxIS.DSS if I. Tag (dword 1 bits 4:0) must be in
(0x41)       ``active`` (else proto_err). Opens the data phase of slot = tag: position
             {prd_idx 0, prd_off = buffer offset (dword 4), byte_cnt 0}, ``dp_remain`` =
             transfer count (dword 5), direction !D. A = 1 with D = 0 and a non-zero count:
             data out at once (auto-activate).
DMA Activate not posted. Needs a memory-to-device data phase open with ``dp_remain`` != 0
(0x39)       (else proto_err): data out, one Data FIS of ``min(dp_remain, 8192)`` bytes.
other types  post UFIS (``min(length, 16)`` dwords, at most 64 bytes); PxIS.UFS;
             ``unknown_fis``. This covers BIST Activate (not built) and H2D types.
============ =================================================================================

A context in ERROR, and every frame while quiescent, gets the register effects only (post,
PxTFD, PxSIG, the PxIS bits of I (without ERR) and of ERR, ``sntf_set``): no completions (ci_clr and
sact_clr zero), no data phases, no follow-up. While quiescent the context is not written
at all; in ERROR only ``tfd_sts``/``tfd_err`` change. Data FISes of a context in ERROR are
discarded without an event.

Native Command Queuing and the other protocols: behaviour seen by software
---------------------------------------------------------------------------

This section is the behaviour the reference model and the top-level tests are written from.
It restates, for this HBA, the Serial ATA AHCI specification 1.3.1 (sections 3.3.13 PxSACT,
3.3.14 PxCI, 3.3.15 PxSNTF, 5 port operation and the port state machine, 6 error and
recovery) and the Serial ATA specification revision 3.x (the DMA Setup, DMA Activate, Set
Device Bits, PIO Setup and Data FIS layouts and the FPDMA QUEUED, PIO data-in and data-out,
DMA and PACKET protocols). "After the fence" below means: in the cycle after the write
response of the FIS write into the received-FIS region, which is issued only when every
earlier AXI write of the port has its response (doc/rfis.rst); with PxCMD.FRE = 0 nothing
is written and the action applies once every earlier write of the port has its response.

What was run: ``make lint-verilator`` and ``make lint-slang`` on both configurations with
this behaviour built. The top-level rows written from this section (``ncq_*``, ``pio_out``,
``atapi``, ``ufis``; doc/testplan.rst) had not been run to a result when it was written, so
none of the behaviour below is shown by a test yet.

Issuing a queued command
~~~~~~~~~~~~~~~~~~~~~~~~

* Software builds the command (header W bit, PRDTL, CFIS READ FPDMA QUEUED 0x60 or WRITE
  FPDMA QUEUED 0x61 with the tag in the count field bits 7:3, tag = slot number), then writes
  the slot's PxSACT bit, then its PxCI bit (AHCI 1.3.1, section 3.3.13). A slot is *queued*
  when its PxSACT bit reads 1 by the cycle its PxCI bit is set (the two may be written in
  one cycle by no AXI-Lite transaction, so PxSACT must be written first); otherwise it is
  *non-queued*, whatever its CFIS says. The HBA does not decode the command code.
* PxSACT and PxCI writes are ignored while PxCMD.ST = 0. Writing 1 to a bit that reads 1
  and is not being cleared in that cycle has no effect.

PxCI, PxSACT, PxSNTF and the collision rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* PxCI of a queued slot clears after the fence of the D2H Register FIS with BSY = 0, DRQ = 0
  and ERR = 0 that the device sends in answer to the command FIS (the device accepted the
  command and released the bus; SATA 3.x FPDMA QUEUED protocol). The slot's PxSACT bit stays
  1. PxCI of a non-queued slot clears at the command's completion, after the fence (and,
  for a data command, after the PRD byte count write-back).
* PxSACT bits clear only from a Set Device Bits FIS: the bits of its SActive field that
  belong to commands sent to that device and not yet completed clear after the SDB's fence.
  SActive bits of slots not sent, already completed, or at or above the slot count are
  ignored. One SDB may clear any number of bits at once.
* The stop sequence (PxCMD.ST 1 -> 0, COMRESET, GHC.HR) clears PxCI and PxSACT (AHCI 1.3.1,
  sections 3.3.13 and 3.3.14); those clears are not completions.
* PxSNTF (section 3.3.15): an SDB with the N bit sets bit PMP of PxSNTF (PMP 0 without a
  port multiplier), after the fence like every other effect of that SDB. Software clears by
  writing 1. PxSNTF raises no interrupt of its own.
* Collision, bit by bit: the register unit applies hardware clears one cycle after the
  completion pulse. In the cycle a hardware clear and a software write reach the same
  register, a bit written as 1 reads 1 afterwards (software wins: for PxCI and PxSACT that
  is a new issue of the slot), every other bit cleared by hardware reads 0 afterwards and is
  never set again by the write, and every bit neither written as 1 nor cleared keeps its
  value. The same holds for PxSNTF and PxIS (RW1C): a bit hardware sets in the cycle
  software writes 1 to it reads 0. PxCI and PxSACT clear no later than the PxIS bit that
  reports them sets (they ride in the same completion action), so a driver that reads PxIS
  and then PxSACT never sees a reported completion whose bit still reads 1.

Command transmission and the device's release
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* One command is sent to a device at a time: after a command FIS (R_OK) the next command for
  that device waits for the D2H Register FIS that releases it (BSY = 0), for a queued and a
  non-queued command alike. Data phases of earlier queued commands may run between.
* The order in which command FISes leave is the scheduler's pick order (doc/cmd.rst): with
  every issued slot eligible, the highest effective class first, the oldest issued first in
  a class, aging after PxQOS.AGE picks; a non-queued command waits until every earlier
  queued command of its device has cleared its PxSACT bit, and a queued command waits until
  every earlier non-queued command of its device has completed. The drive sees no
  non-queued command while it has queued commands outstanding.
* Pick-ahead: the next command of a device is chosen while the device works on the current
  one (one pick ahead per device). A test that wants a predictable order over a set of slots
  makes them all eligible at once, for example by issuing them behind an outstanding
  non-queued command (the barrier holds them until that command completes) or while the
  device has not released the previous command and no pick is waiting.

DMA Setup
~~~~~~~~~

Device to host DMA Setup FIS (SATA 3.x): dword 0 bit 13 D (1 = device to memory), bit 14 I,
bit 15 A (auto-activate); dword 1 bits 4:0 the tag (DMA buffer identifier low); dword 4 the
DMA buffer offset; dword 5 the DMA transfer count.

* The tag must name a slot that was sent to this device and has not completed (in its
  context's active set), else the FIS is a protocol error (PxSERR.ERR.P and DIAG.T,
  PxIS.IFS, fatal; see Errors).
* Posted to DSFIS (offset 0x00, 7 dwords) when PxCMD.FRE = 1; PxIS.DSS when I = 1. The
  DSFIS copy is written in arrival order with the other FISes of the port and is not
  ordered behind the data phase it opens.
* It opens the data phase of the tag: the PRD walk of that slot starts at byte ``offset`` of
  its PRD table, counting the entries' sizes from entry 0 (the offset may end anywhere in an
  entry, also on an even byte that is not a multiple of the entry size; it is not limited to
  one entry); the phase may move ``count`` bytes. Each DMA Setup starts again from its own
  offset: nothing is kept per tag between rounds, so the device may interleave rounds of
  several tags and split one command into rounds in any order.
* D = 1 (read): the Data FISes that follow are written at the current position, each
  advancing it. D = 0 (write): with A = 1 and ``count`` != 0 the first Data FIS is sent
  at once; with A = 0 the HBA waits for DMA Activate. Each DMA Activate sends one Data FIS of
  ``min(bytes left of count, 8192)`` bytes. A DMA Activate with nothing left of the count,
  or without an open memory-to-device phase, is a protocol error.
* Transfer count check: a received Data FIS whose payload exceeds the bytes left of the
  count is a protocol error (fatal; its payload up to the frame end, at most 8192 bytes, and
  within the slot's PRD table, has been written to that slot's buffers only). Data beyond
  the slot's PRD table is an overflow (PxIS.OFS, fatal). Fewer bytes than the count before
  the next DMA Setup or the SDB is not an error.
* PRDBC is not written back for queued commands (the SDB reports completion).

Set Device Bits
~~~~~~~~~~~~~~~

SDB FIS (SATA 3.x): dword 0 bits 14 I, 15 N, 22:20 status high, 18:16 status low, 31:24
error; dword 1 SActive.

* Posted to SDBFIS (offset 0x58, 2 dwords) when FRE = 1.
* PxTFD.STS bits 6:4 and 2:0 from the FIS, bits 7 and 3 keep their value; PxTFD.ERR = the
  FIS error byte.
* PxSACT bits clear as above; the data phase of a cleared tag closes.
* PxIS.SDBS when I = 1 and ERR = 0; PxSNTF as above when N = 1.
* ERR = 1 (status bit 0): the NCQ error below. The SActive bits of the same FIS still
  clear (the device reports the commands that finished before the error).

NCQ error and what software must do
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An SDB with ERR, or a D2H Register FIS with ERR for a queued command:

* PxIS.TFES (not SDBS or DHRS), PxTFD = status and error of the FIS, after the fence.
* The port stops issuing: no command FIS is sent on the port (with PxFBS.EN = 1: to that
  device) until software clears PxCMD.ST; Data FISes and DMA Setups of the device are then
  discarded; later FISes update PxTFD and the FIS region only.
* PxSACT keeps every failed or aborted tag (the drive aborts all outstanding queued
  commands); PxCI keeps every slot not yet accepted. PxCMD.CR stays 1, PxCMD.CCS is the last
  slot sent.
* Software recovery (AHCI 1.3.1, section 6.2.2): read PxCI and PxSACT; clear PxCMD.ST and
  wait for CR = 0 (hardware then clears PxCI and PxSACT); clear PxSERR and PxIS; if PxTFD
  shows BSY or DRQ, set PxCMD.CLO and wait for it to clear (or COMRESET); set ST; issue READ
  LOG EXT (0x2F) log 10h as a non-queued PIO data-in command to learn the failing tag
  (byte 0 bits 4:0; bit 7 NQ); reissue the other commands.

Data FIS errors while queued commands are active
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A received Data FIS with a CRC, code or overflow error (the link answers R_ERRp), or a
transmitted Data FIS answered with R_ERRp or aborted (AHCI 1.3.1, section 6.1.2, interface
fatal error):

* PxSERR.ERR.T and DIAG.C (received) or DIAG.H (transmitted); PxIS.IFS; fatal.
* The received frame's payload went, cut-through, only into the failing slot's buffers at
  its data-phase position; no other slot's buffers and nothing outside the PRD table is
  written. Every AXI burst already granted completes (no transaction is left open);
  nothing further is requested for the data phase.
* No slot completes after the error: PxCI and PxSACT keep the failing slot and every other
  outstanding slot, also if the device sends SDBs for them afterwards (they update PxTFD and
  SDBFIS only). Software treats every bit still set as not completed: it clears ST, resets
  the device (COMRESET, or READ LOG EXT if the device reports an NCQ error) and reissues
  them.

PIO data-out
~~~~~~~~~~~~

Per DRQ block the device sends a PIO Setup FIS with D = 0 and a transfer count (1 to 8192
bytes, even); the HBA sends one Data FIS of that many bytes, taken from the PRD table at the
position where the previous block ended (blocks continue through the table). At the Data
FIS's R_OK (data-in: after the write responses of its payload), PxTFD.STS := E_Status and,
when the PIO Setup had I = 1 and ERR = 0, PxIS.PSS (AHCI 1.3.1, section 3.3.5: PSS is set
once the data of that PIO Setup has been transferred, also when E_Status has ERR); E_Status
with BSY = 0 and DRQ = 0 completes the command (PRDBC write-back, then PxCI clears after the
fence); E_Status with BSY = 1 waits for the next block's PIO Setup; E_Status with ERR is a
task-file error (TFES). PIO data-in is the same with D = 1 and the Data FIS coming from the
device.

ATAPI
~~~~~

A command whose header has A = 1 is a PACKET command (PxCMD.ATAPI is stored and does not
change the protocol; it tells the HBA that the device is ATAPI, section 3.3.7). After the
command FIS the device asks for the packet with a PIO Setup (D = 0); the HBA sends the ATAPI
command from the ACMD area at byte 0x40 of the command table as one Data FIS of
``ceil(count / 4)`` dwords, at most 16 bytes (PxIS.PSS at its R_OK if I). The data phase
follows: DMA
(Data FISes from the device, or DMA Activate for data to the device) or PIO (PIO Setup and
Data FIS per block), exactly as for ATA commands; a D2H Register FIS completes it. ATAPI
commands are non-queued.

Unknown FIS
~~~~~~~~~~~

A received FIS of a type other than 0x34, 0xA1, 0x5F, 0x41, 0x39 and 0x46 with good CRC is
posted to UFIS (offset 0x60, its first 64 bytes) when FRE = 1; PxSERR.DIAG.F is set and with
it PxIS.UFS (which reads DIAG.F and is cleared by clearing DIAG.F). The error is not fatal:
the port goes on.

Registers, completions and ordering
-----------------------------------

* Every register effect is a fa_rfis request (``fa_rfis_req_t``); fa_rfis applies it after
  every earlier write of the port (and after the FIS write with post = 1), so PxCI/PxSACT
  clear and PxIS bits set in arrival order and behind the data.
* A completion is queued only after fa_dma has answered every operation of the command:
  operations are strictly sequential (one ``dcmd`` open, the machine waits for each
  ``drsp``), and the PRDBC write-back of a non-queued data command is answered before the
  completion request is presented.
* ``dev_release_o`` pulses (with ``dev_release_ctx_o``) in S_WB when a context leaves BUSY:
  D2H with BSY = DRQ = 0 (queued or not), PIO end with completion, C-bit completion, CLO.
* ``dev_block_o[i]``: context i is in ERROR (kept in fa_xport, cleared by PxFBS.DEC for
  device i and by flush); bit 0 also while context 0 is busy after a link reset
  (PxFBS.EN = 0 only) until a D2H with BSY = DRQ = 0 or CLO, so no command is sent to a
  device that has not sent its signature.
* Transmit statuses return in frame order; the status queue holds the kind and context of
  every frame written and not yet acknowledged. At most one CFIS is outstanding, and every
  device has at most one host-to-device Data FIS outstanding, hence ``num_ctx + 1``
  entries.
* A received frame can arrive before the status of a frame sent earlier (collision: the
  device wins and our frame goes after it). The status of a frame sent before a received
  frame began is always at the core before that frame is complete, and statuses have the
  highest dispatch priority, so a context sees the R_OK of a command before any FIS the
  device sent in answer to it.

Quiescent operation: flush, fatal, halt
---------------------------------------

* ``flush_i`` (level, from the error unit): no descriptor is taken; a CFIS, Data FIS header
  or packet being written is abandoned (nothing more goes into the transmit FIFO); a DMA
  command not yet accepted is withdrawn (the Data FIS payload is then discarded by the
  reader); an accepted one is waited for (fa_dma answers STOPPED); the status queue,
  the held CFIS, the pending ATAPI packet and ``dev_block_o`` are cleared (fa_fbs clears
  the contexts). While ``flush_i`` stays high every transmit status is dropped, Data FISes
  are discarded, and non-data FISes still produce their register effects (PxTFD, PxSIG,
  FIS posting), so a signature after a COMRESET with PxCMD.ST = 0 reaches the registers.
  ``cfis_release_o`` does not pulse while ``flush_i`` is high.
* ``fatal_i``: no new descriptor is taken; everything else goes on.
* Halt: after a fourth CFIS transmission failure, a Data FIS transmit error or a DMA error
  result the machine is quiescent (as under flush, without clearing) until ``flush_i``.
* ``idle_o`` (registered): S_IDLE, the reader in P_HDR, the writer idle, no DMA
  ownership, no pending link-reset or CLO action.
* ``evt_i.link_reset``: recorded and handled in S_IDLE (S_LRST), also while quiescent; the
  signature arming and the after-reset busy of context 0 survive a flush.
* PxFBS.DEC (``reg2hw_i.fbs_dec`` with PxFBS.EN): the working context, if it is device
  ``fbs_dev``, is cleared in the same cycle as fa_fbs clears the table entry, so a later
  write-back cannot restore it; ``dev_block_o`` bit ``fbs_dev`` clears; a pending ATAPI
  packet of that device is dropped and its CFIS buffer released.

Errors
------

============================================== ====================================
condition                                      err_evt_o
============================================== ====================================
bad end status on a non-data FIS (dropped)     rx_nondata_err (+ rx_overflow)
DMA RX result FRAME_ERR                        rx_data_err (+ rx_overflow), halt
DMA RX result OVERFLOW                         ovf, halt
DMA result DATA_ERR                            hbd, halt
DMA result PRD_ERR                             hbf, halt
4th CFIS failure; R_ERR/abort on a Data FIS    tx_r_err, halt
DMA TX answer with 0 bytes (frame left open)   proto_err, halt
DMA RX answer beyond the transfer count left   proto_err, halt
FIS out of place or of wrong length, bad PMP   proto_err (frame dropped)
unknown FIS type                               unknown_fis (posted to UFIS)
D2H / SDB / PIO E_Status with ERR              dev_err, dev_err_pmp = context
============================================== ====================================

Events are registered one-cycle pulses. PxSERR and PxIS error bits other than TFES are the
error unit's.

Latency and throughput
----------------------

* Descriptor handshake to the first CFIS entry on ``tx_valid_o``: 2 cycles (measured); each
  further entry follows two cycles later (a 5-dword CFIS is 2 entries at DW = 128, 3 at
  DW = 64).
* Data FIS header entry popped to ``dcmd_valid_o`` (RX): 4 cycles (measured);
  ``rx_sel_dma_o`` rises 3 cycles after the pop and falls one cycle after ``drsp_valid_i``;
  the reader pops the next header in that cycle. At Gen3 an 8 KB Data FIS takes about
  6,800 core cycles on the link, so the hand-over costs well under 0.5%.
* Non-data FIS: eof entry popped to ``rreq_valid_o``: 4 cycles (5 with a PRDBC, plus its
  DMA answer). The reader takes the next frame as soon as the request is accepted;
  fa_rfis's queue absorbs two.
* DMA Activate eof to ``dcmd_valid_o`` (TX): about 8 cycles.

Ports
-----

As listed for fa_xport in doc/interfaces.rst, with one port added:

============== === ==========================================================================
port           dir meaning
============== === ==========================================================================
``dispatch_o`` out level, combinational from the state register: the machine is in S_IDLE.
                   No operation is open then: every DMA operation of an earlier frame is
                   answered, so all its write requests (data and PRDBC) are accepted. fa_fbs
                   records the PxFBS.DEC fence in such a cycle.
============== === ==========================================================================

Notes on use:

* ``rx_valid_i`` / ``tx_ready_i`` are expected gated by the select lines in fa_port; the
  unit also never raises ``rx_ready_o`` while ``rx_sel_dma_o`` or ``tx_valid_o`` while
  ``tx_sel_dma_o``.
* ``dev_block_o`` has the after-reset meaning for bit 0 described above in addition to
  "device in error".
* ``lsts_i`` is not used (kept for the interface).
* ``cfis_rd_beat_o`` / ``cfis_rd_buf_o`` are driven continuously; the data is taken one
  cycle later.
* ``sinfo_slot_o`` is combinational from the context read port in S_DHDR and registered
  otherwise.

Not built
---------

* BIST Activate (posted as an unknown FIS), power management FISes and states.
* Resuming a Data FIS cut short by DMATp (the cut-off bytes are not resent).
* Retransmission of Data FISes after R_ERR (reported as tx_r_err, fatal in the error unit).
* More than one ATAPI command awaiting its packet: while one is pending no descriptor is
  taken (other devices behind a port multiplier wait).
* A FIS longer than 64 bytes of an unknown type is posted truncated to 16 dwords.
* PxIS.PSS when the PIO data transfer itself fails (R_ERRp, DMA error): the PIO end is not
  reached, so PSS is not set (AHCI 1.3.1, section 3.3.5, sets it also then); the fatal error
  bits report the failure.
* A received Data FIS beyond the DMA Setup transfer count is written into the slot's PRD
  table up to the frame's end (at most 8192 bytes) before the protocol error is raised: the
  DMA engine's RX limit is the Data FIS maximum, not the count.
* Each DMA Setup walks the PRD table from entry 0 to its offset (four entries per memory
  round trip): rounds deep into a table of small entries cost one round trip per four
  entries.

Verification hooks
------------------

Observable from a unit test: ``u_ctl.state_q`` (enum ``fa_xport_pkg::state_e``),
``u_rx.state_q``, ``u_tx.state_q``, the status queue count ``u_ctl.u_txs.count``,
``u_ctl.u_flags.stopped_q`` (halt), ``u_ctl.u_flags.sig_armed_q``,
``u_ctl.u_flags.rst_busy_q``, ``u_ctl.u_txs.acmd_pend_q`` and every port.
Assertions carried (``ifndef SYNTHESIS``): valid held and
payload stable until ready on ``rreq``, ``dcmd`` (outside flush) and ``tx`` (writer, outside
flush); ``drsp_valid_i`` only while a DMA operation is open; ``rx_sel_dma_o`` and
``tx_sel_dma_o`` never both high; no ``rx_ready_o`` while ``rx_sel_dma_o``; no ``tx_valid_o``
while ``tx_sel_dma_o``; ``desc_ready_o`` only with ``desc_valid_i``; context write index
below ``CFG.num_ctx``; ``dev_release_o`` and ``cfis_release_o`` are single-cycle and never
under flush; writer requests only when the writer is idle and one-hot; no status queue push
when full, no pop when empty; one CFIS outstanding at a time and none taken while a packet
waits; the reader's buffer and length stable while a frame is offered; the working
register's selects and follow-ups one-hot; writer output held and stable until accepted
(outside flush), never an empty entry; a link-reset or CLO action dispatched only while
pending and run in the next cycle; a halt held until the flush.
