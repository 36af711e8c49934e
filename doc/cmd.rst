Command fetch and slot scheduler (fa_cmd)
=========================================

One ``fa_cmd`` per port, in the core clock. It mirrors PxCI and PxSACT, fetches the command
header of every issued slot, keeps the header fields per slot, picks the next slot to send
under the NCQ and non-queued ordering rules by class and age, prefetches the chosen slot's
command FIS (CFIS) and ATAPI command (ACMD) into one of two CFIS buffers and hands a
descriptor (``fa_cmd_desc_t``) to ``fa_xport``. Ports are those of the Interfaces chapter;
no port was added.

Names: ``NS`` = ``CFG.num_slots``, ``DW`` = ``CFG.axi_data_w``, ``DWB`` = ``DW/8``, ``NDW`` =
``DW/32``. The *context* of a slot is ``PxFBS.EN ? header PMP : 0`` (``reg2hw_i.fbs_en``);
"device" below means a context.

Block diagram
-------------

::

   reg2hw ci_set/sact_set   cpl_ci_clr/cpl_sact_clr   fbs_dec (registered: dec)
          |                       |                         |
          v                       v                         v
   +------------------------------------------------------------------+
   | fa_cmd_slots: per slot CI, SACT, queued, non-queued, header       |
   |   needed / in flight / discard, header valid, picked; the header  |
   |   fields in flops; two read ports (descriptor fields, sinfo)      |
   +----+----------------+--------------------+-----------------------+
        | header needed  ^ header beats       | cand, barriers, ctx
        v                |                    v
   +---------------------+---+   +---------------------------------+
   | fa_cmd_fetch             |   | fa_cmd_age: NS x NS issue order |
   |  request register        |   +----------------+----------------+
   |  (CFIS before header)    |                    | older
   |  read tracking FIFO      |                    v
   |  beat input register     |   +---------------------------------+
   |  response routing, HBF   |   | fa_cmd_sched                    |
   +----+---------------+-----+   |  E: eligibility register        |
        | rd_req        ^ CFIS    |  P1: oldest per class (4)       |
        v               | beats   |  P2: class priority, pick       |
    fa_port_mem_mux     |         |  aging counters                 |
                        |         +----------------+----------------+
                        |                          | pick slot
                        |                          v
                   +----+----------------------------------------+
                   | fa_cmd_cfis: two CFIS buffers (fa_ram_1r1w), |
                   |  buffer states, descriptor hand-out,         |
                   |  per-device busy, CCS                        |
                   +----+------------------+----------------------+
                        | desc             ^ cfis_rd_*, cfis_release,
                        v                  | dev_release, dev_block
                     fa_xport

Sub-modules: ``fa_cmd_slots``, ``fa_cmd_age``, ``fa_cmd_sched``, ``fa_cmd_fetch``,
``fa_cmd_cfis``; ``fa_cmd`` holds the glue (PxFBS.DEC register, ``dec_clr_o``, ``sinfo_o``
register).

Slot state
----------

Per slot (flops, reset to 0):

============ =================================================================================
bit          meaning
============ =================================================================================
ci           issued: set by ``ci_set``; cleared by ``cpl_ci_clr_i``, PxFBS.DEC, ``flush_i``
sact         PxSACT mirror: set by ``sact_set``; cleared by ``cpl_sact_clr_i``, DEC, flush
queued       set at issue when the slot's PxSACT bit is set (``sact`` or ``sact_set`` in the
             issue cycle: the driver sets PxSACT before PxCI); cleared with ``sact``. A
             queued command is outstanding until its PxSACT bit clears
nonq         set at issue when the slot is not queued; a non-queued command is outstanding
             while ``ci`` is set
hdr_need     the header must be fetched: set at issue, cleared when its read is requested
hdr_busy     a header read for the slot is in flight: set when the read is loaded into the
             request register, cleared by its last beat, or when a flush withdraws it
             before the arbiter took it (not cleared by flush otherwise)
hdr_drop     discard the next header response of the slot (set when the slot is re-issued,
             dropped or flushed while ``hdr_busy``)
hdr_valid    the header fields are known: set by an error-free header response that is not
             discarded; cleared at issue and by flush
picked       the scheduler chose the slot (its CFIS is being fetched, waits in a buffer or
             was handed to fa_xport); cleared at issue and by flush
============ =================================================================================

A ``ci_set`` bit always starts a new issue of that slot (the register unit pulses it only for
a new command), whatever the slot's state: the slot's state is reset as above and a header
read still in flight for its previous command is discarded. A set and a clear of ``ci`` or
``sact`` in the same cycle: the set wins. ``ci_set`` and ``sact_set`` are ignored while
``flush_i`` is high.

Header fields kept per slot (``fa_cmd_desc_t`` / ``fa_slot_info_t`` fields): CFL, A (atapi),
W (write), P, R, B, C, PMP, PRDTL from DW0 and CTBA (bits 63:7) from DW2/DW3. PRDBC (DW1) is
read but not kept. The fields stay valid until the slot is issued again, so ``sinfo_o`` is
good for the whole data phase of a queued command.

Header fetch
------------

For every slot with ``hdr_need`` and not ``hdr_busy`` (a re-issued slot waits until the read
of its previous command has returned), ``fa_cmd_fetch`` issues one read of the 16 bytes at
``clb + slot*32``: address ``{clb[63:10], slot, 5'b0}`` (no adder), one beat (DW = 128) or
two beats (DW = 64). The lowest-numbered such slot goes first. Requests go out back to back,
one per cycle, while the read tracking FIFO has room: up to ``RD_OUT`` reads (header and CFIS
together) are in flight, ``RD_OUT`` = 16 when NS >= 14, else NS + 2 (16 / 10 in the shipped
configurations). The destination of header data (slot flops) and CFIS data (a buffer
allocated before the request) always has room, so every read beat is accepted.

Tag: ``src = FA_SRC_CMD``, ``idx[3]`` = 1 for a CFIS read (``idx[0]`` = buffer), 0 for a
header read. Read data return in request order (the arbiter reorders), so the tracking FIFO
(entry: kind, slot or buffer) says where each beat goes; the tag is only checked by an
assertion.

Header dword k is in beat ``k / NDW``, lane ``k % NDW``. A header response with SLVERR or
DECERR on any beat leaves ``hdr_valid`` at 0 (the slot is never scheduled) and pulses
``hbf_o``.

Scheduler
---------

Candidates and barriers
~~~~~~~~~~~~~~~~~~~~~~~

``cand[i] = ci[i] & hdr_valid[i] & !picked[i]``. Slot *j* is "older" than slot *i* when it was
issued earlier (age matrix below). Two slots have the "same device" when their contexts are
equal, or when either header is not known yet (an unknown context counts as the same, so a
barrier can only disappear as headers arrive, never appear). Slot *i* is blocked by a barrier
when

* an older non-queued command of the same device is outstanding (``ci & nonq``): every
  command issued after a non-queued command waits until that one has completed
  (``cpl_ci_clr_i``), or
* *i* is non-queued and an older queued command of the same device is outstanding
  (``queued``): a non-queued command waits until every earlier queued command of its device
  has completed (its PxSACT bit cleared, ``cpl_sact_clr_i``).

Cost and timing. The same-device relation is symmetric: ``fa_cmd_sched`` compares each pair
of slot contexts once (NS * (NS - 1) / 2 comparators of ``FA_PMP_W`` bits, 496 at NS = 32)
and mirrors the result; the barrier of a slot is then two AND-ORs of NS bits, registered in
E (compare, AND, a 32-input OR and the eligibility AND: about ten gate levels). Per-device
outstanding masks (``nonq_out`` and ``queued_out`` split by context) were weighed and not
taken: the barrier needs the older row of a slot against its own device's mask, so every
slot would select one of ``num_ctx`` masks of NS bits (NS * NS multiplexers of ``num_ctx``
inputs, 16:1 in storage-server), larger than the pairwise comparators and no shallower; the
exact age-ordered rule needs a pairwise relation in any form.

With PxFBS.EN = 0 every slot has context 0, so both rules are port-wide. With PxFBS.EN = 1
they apply per device: the devices behind a port multiplier run independently, and a device
stopped by an error does not hold up the commands of the others.

Device condition
~~~~~~~~~~~~~~~~

Per device *d*: ``busy[d]`` is set when a descriptor of *d* is handed to fa_xport and cleared
by ``dev_release_i`` with ``dev_release_ctx_i = d`` (a set and a release in the same cycle:
set wins), by PxFBS.DEC of *d* and by flush. ``pend[d]``: a CFIS buffer holds or is fetching a
picked, not yet handed-out slot of *d*. ``pend_any``: any buffer does. The pick condition of
*d* is::

   dev_ok[d] = !dev_block_i[d] & !pend[d] & (!busy[d] | !pend_any)

So at most one slot per device is picked ahead, and a slot of a busy device may be picked
ahead (its CFIS is fetched while the device still works on its previous command) only when no
other pick is waiting; the other buffer then stays available to an idle device. The rule
"a device takes no new command from the moment one is handed to fa_xport until
dev_release_i" is applied at the hand-out: a descriptor is offered only while its device is
not busy and not blocked.

``eligible[i] = run & cand[i] & !barrier[i] & dev_ok[ctx[i]]`` with
``run = !fatal_i & !flush_i & !stop`` (``stop``: a header or CFIS read answered with an error
since the last flush).

Class and age
~~~~~~~~~~~~~

The effective class of slot *i* is ``reg2hw_i.slot_class[i]`` (3 = highest), or 3 when the
slot is promoted. Aging: per slot a pass counter. At every pick, each slot that was eligible
in that pick and not chosen is *passed over*: if it has already been passed over at least
``qos.age_thresh`` times it is promoted, else its counter counts up. So a slot passed over by
more than ``age_thresh`` picks competes as class 3 (oldest first among class 3).
``age_thresh = 0`` turns aging off (no counting, promotion ignored). Counter and promotion
reset at issue.

Age matrix (``fa_cmd_age``): ``older[i][j] = 1`` when slot *j* was issued before slot *i*.
When the set S of slots is issued in one cycle, row *i* (i in S) becomes "every slot except
the slots of S numbered i or higher" and column *i* is cleared in every row outside S. So
slots issued in the same cycle are ordered by slot number (lower is older), and the relation
is exact between any two outstanding slots; entries of slots that are not outstanding are
never used. No search loop: the oldest of a set C is the slot *i* in C with
``(older[i] & C) == 0`` (one AND-OR per slot).

Pick pipeline
~~~~~~~~~~~~~

===== ======== ===========================================================================
stage output   computes
===== ======== ===========================================================================
E     register barrier (AND-OR of the older row with the outstanding vectors), device
               condition (16:1 mux of ``dev_ok``), ``eligible``, effective class
P1    register for each class c: the oldest eligible slot of class c (one-hot), and
               whether class c has an eligible slot
P2    pick     highest class with a slot and its one-hot winner, re-checked against the
               current ``cand`` (drops a slot completed, dropped or re-issued in flight);
               encode; pick when a CFIS buffer is free and ``run``
===== ======== ===========================================================================

A pick in cycle *t* invalidates the E and P1 registers (they were computed before the pick
took effect), so the next pick comes at *t* + 3 at the earliest: one pick every three cycles.
P2 acts on E and P1 values computed from state one and two cycles old. That is safe:
barriers only disappear over time (an unknown context counts as the same device), the device
conditions can turn against a pick only through another pick (whose invalidation covers
them), and P2 re-checks the winner against the current candidates.

CFIS prefetch and buffers
-------------------------

Two buffers of ``BPB = 80 / DWB`` beats (5 at DW = 128, 10 at DW = 64) in one ``fa_ram_1r1w``
of ``2 * BPB`` words of DW bits; buffer *b* beat *k* is word ``b * BPB + k``. Beat *k* holds
bytes ``k*DWB`` .. ``k*DWB + DWB - 1`` of the command table from CTBA; the ACMD (byte 0x40)
is in beat ``0x40 / DWB`` (4 or 8).

Buffer states: FREE, ALLOC (picked in the previous cycle), REQ (descriptor fields captured,
read to be requested), FILL (read in flight), FULL (CFIS complete), OUT (handed to
fa_xport).

* P3 (cycle after the pick): the slot's fields are read from the slot table into the buffer
  (``fa_cmd_desc_t`` with ``slot``, ``queued``, ``cfis_buf``), ALLOC -> REQ. Length: with
  A = 0, ``ceil(CFL * 4 / DWB)`` beats (CFL 0 counts as 1, CFL above 16 as 16); with A = 1,
  ``BPB`` beats (CFIS and ACMD in one burst: 80 bytes from a 128-byte-aligned CTBA never
  cross a 256-byte boundary).
* ``fa_cmd_fetch`` takes a REQ buffer's read before any header read (the older pick first),
  REQ -> FILL.
* The last beat of the read: FILL -> FULL; with an error response: FILL -> FREE, ``hbf_o``
  pulses and ``stop`` is set (nothing new is requested, picked or handed out until flush).
* Hand-out: a FULL buffer is offered (``desc_valid_o``) while its device is not busy and not
  blocked (``dev_block_i``), ``run`` holds and no PxFBS.DEC of its device is being processed.
  When both are offerable the older pick goes first. Once offered, the same buffer stays
  offered until taken. On ``desc_valid_o & desc_ready_i``: FULL -> OUT, ``busy[d]`` set,
  ``ccs_o`` = the slot.
* ``cfis_release_i`` frees the oldest OUT buffer (OUT -> FREE). A release with no OUT buffer
  is ignored.

CFIS read port: ``cfis_rd_data_o`` is the word at ``cfis_rd_buf_i * BPB + cfis_rd_beat_i``
one cycle after the address; the RAM is read only while the addressed buffer is FULL or OUT
(otherwise the data hold). Beats at or above ``BPB`` read beat ``BPB - 1``. Only the beats
covered by the read are defined (``ceil(CFL*4/DWB)``, or all with A = 1).

Descriptor stream exception: ``desc_valid_o`` falls without a handshake in a cycle where
``fatal_i``, ``flush_i`` or ``dev_block_i`` of the offered descriptor's device is high (these
gate it combinationally), or when PxFBS.DEC drops the slot; it may come back (the same
descriptor) when the condition goes away. fa_xport takes a descriptor only in a cycle with
``desc_valid_o`` high. The payload never changes while ``desc_valid_o`` stays high.

Completion and PxFBS.DEC
------------------------

``cpl_ci_clr_i`` and ``cpl_sact_clr_i`` clear ``ci`` and ``sact``/``queued`` as in the table.
A completion or re-issue of a slot that waits in a buffer (ALLOC .. FULL) drops the buffer
(FILL: the data are discarded when they arrive). In the same cycle as a hand-out of that
buffer, the hand-out wins (neither event happens in a correct flow).

PxFBS.DEC (``reg2hw_i.fbs_dec`` with ``fbs_en``) is registered; in the next cycle every
outstanding slot (``ci`` or ``queued``) whose header is known and whose context equals
``fbs_dev`` is forgotten (``ci``, ``sact``, ``queued``, ``hdr_need`` cleared; a buffer
holding it dropped; ``busy[fbs_dev]`` cleared). The slots among them not yet handed to
fa_xport (not picked, or picked and still in a buffer) are reported one cycle later in
``dec_clr_o`` (a one-cycle mask; fa_port clears those PxCI and PxSACT bits; the sent ones are
cleared through fa_fbs). Slots whose header has not arrived at the DEC are not dropped: their
device is unknown, and software issues no command to a device in error before DEC.

Stop
----

``flush_i``: ``ci_set``/``sact_set`` are ignored; the request register is withdrawn
(``rd_req_valid_o`` is gated by ``flush_i`` and cleared; the slot or buffer of a withdrawn
read is told that no data will come); every slot is forgotten (all bits but ``hdr_busy``;
slots with a header read in flight get ``hdr_drop``); buffers FREE, except FILL buffers whose
read was taken by the arbiter, which stay FILL with their data discarded until their last
beat; ``busy`` cleared; the pick pipeline emptied; ``stop`` cleared. Read beats still
arriving are routed by the tracking FIFO and discarded. ``idle_o`` = no request in the
request register, tracking FIFO empty and no beat in the input register. fa_xport must not
release a buffer after a flush that it took before the flush. A flush of one cycle is enough
for correctness (reads in flight stay tracked and are discarded whenever they arrive); the
error unit holds it until ``idle_o``.

``fatal_i`` (level): no new header or CFIS read, no pick, no descriptor offered. A request
already in the request register stays valid until the arbiter takes it (it may be withdrawn
only under flush); its data are stored normally.

``hbf_o``: one-cycle pulse (registered) at the last beat of a header or CFIS read that had
SLVERR or DECERR on any beat, unless ``flush_i`` is high.

Ports
-----

All ports of the Interfaces chapter; timing of each output:

================== ======================================================================
port               timing
================== ======================================================================
rd_req_valid_o     register ``&& !flush_i && tracking FIFO not full`` (the FIFO count only
                   falls until this request is taken, so valid holds)
rd_req_o           register
desc_valid_o       buffer state register gated by ``dev_block_i``, ``fatal_i``,
                   ``flush_i`` (short combinational path from those inputs)
desc_o             register (2:1 mux of the buffer registers, select from flops and the
                   gating above)
cfis_rd_data_o     RAM output, one cycle after ``cfis_rd_buf_i``/``cfis_rd_beat_i``
sinfo_o            register, one cycle after ``sinfo_slot_i``
ccs_o, dec_clr_o,  registers
hbf_o, idle_o
================== ======================================================================

``rd_valid_i``, ``rd_data_i``, ``rd_resp_i``, ``rd_last_i`` are registered on entry (one
cycle). ``cpl_*``, ``ci_set``, ``sact_set`` act at the end of the cycle they arrive in.

Latency and throughput
----------------------

Cycle counts from the ``ci_set`` pulse (cycle 0), with an idle port, one slot, the arbiter
accepting at once:

==== ==============================================================================
0    ``ci_set``: ``ci``, ``hdr_need`` set
1    header request selected, loaded into the request register
2    ``rd_req_valid_o`` (header read)
h    last header beat at ``rd_*`` (h - 2 = first memory round trip as seen here)
h+1  beat in the input register: header fields and ``hdr_valid`` written
h+2  E register (eligible)
h+3  P1 register
h+4  P2: pick, buffer ALLOC
h+5  P3: descriptor fields into the buffer, REQ
h+6  CFIS read loaded into the request register
h+7  ``rd_req_valid_o`` (CFIS read)
c    last CFIS beat at ``rd_*`` (c - (h+7) = second memory round trip)
c+1  beat in the input register, written to the RAM, buffer FULL
c+2  ``desc_valid_o``; fa_xport may read the CFIS from this cycle on
==== ==============================================================================

fa_cmd's own share is 2 + 7 + 2 = 11 cycles beyond the two round trips (as seen at its
memory port). The port's 40-cycle budget from the PxCI write to the first CFIS dword in the
transmit FIFO also covers the register unit (PxCI write to ``ci_set``), the arbiter's request
and data paths and fa_xport (``desc_valid_o`` to the first transmit FIFO entry).

Throughput: header requests one per cycle up to ``RD_OUT`` in flight; one pick every three
cycles; one descriptor hand-out per cycle per buffer. A device's next command is prefetched
while it works on its current one (pick ahead), so with one device ``desc_valid_o`` for the
next command can rise in the cycle after ``dev_release_i``.

Hazards and ordering
--------------------

* Header responses for a slot that was re-issued, dropped or flushed while the read was in
  flight are discarded by ``hdr_drop``; a re-issued slot's new header read waits until the
  old one returned, so responses per slot are never confused.
* CFIS responses for a dropped buffer are discarded (the buffer stays FILL until the last
  beat), so a buffer is never reused while a read into it is in flight.
* The RAM is never read and written at one address in one cycle: writes go only to FILL
  buffers, reads only to FULL or OUT buffers.
* Picks are at least three cycles apart, so the pick pipeline never sees its own pick late.
* A slot's header fields change only at a header response for a new issue of that slot.

Error behaviour
---------------

SLVERR/DECERR on a command header or CFIS read: ``hbf_o`` (fa_err sets PxIS.HBFS, a fatal
error), the slot is never sent, ``stop`` holds until flush. Header CFL outside 2..16 is not
reported; the read length is clamped as above and fa_xport sends what CFL says.

Verification hooks
------------------

Observable at the ports: the memory read requests (address, length, tag) and their order,
``desc_*`` (the hand-out order is the pick order), ``dec_clr_o``, ``ccs_o``, ``hbf_o``,
``idle_o``, the CFIS buffer contents through ``cfis_rd_*``, ``sinfo_o``. Internal signals a
test may probe hierarchically: ``u_sched.pick_o`` and ``u_sched.pick_slot_o`` (each pick),
``u_slots.cand_o`` (candidates), ``u_cfis.st_q`` (buffer states), ``u_cfis.busy_q`` (devices
busy), ``u_sched.prom_q`` (promoted slots). Assertions carried:

* fa_cmd: ``ci_set`` only below NS; no descriptor offered under ``fatal_i`` or ``flush_i``;
  no read request under ``flush_i``.
* fa_cmd_fetch: request valid held and payload stable until taken (outside flush); no push
  into a full tracking FIFO; every read beat has a tracking entry (no pop when empty); read
  tag source is ``FA_SRC_CMD``; a header response has exactly the header's beat count.
* fa_cmd_cfis: descriptor payload stable while offered; at most one buffer in ALLOC; a pick
  only with a free buffer; CFIS beats below ``BPB`` and only into a FILL buffer;
  ``cfis_release_i`` only with a buffer OUT; no hand-out to a busy device.
* fa_cmd_sched: each class's P1 winner one-hot; the pick belongs to its eligible set; picks
  at least three cycles apart.
* fa_cmd_age: diagonal zero; slots issued in the same cycle ordered by slot number.
* fa_cmd_slots: a header beat only for a slot with a read in flight; a header request only
  for a slot that needs one; a pick only of a candidate.

Not built yet
-------------

* Command-based switching across port-multiplier devices with PxFBS.EN = 0 is the
  transport FSM's: fa_cmd treats all slots as context 0.
* CFL values outside 2..16 are not flagged as an error.
