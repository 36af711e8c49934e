Scatter-gather DMA engine (fa_dma)
==================================

One ``fa_dma`` per port, in the core clock. It executes the operations that ``fa_xport``
hands it, one at a time and in order: the payload of one received Data FIS written to
memory (``FA_DMA_OP_RX``), the payload of one transmitted Data FIS read from memory
(``FA_DMA_OP_TX``) and the PRD byte-count write-back (``FA_DMA_OP_PRDBC``). Each operation
(``fa_dma_cmd_t``) is answered by exactly one ``fa_dma_rsp_t``. The data-phase position
(PRD index, byte offset in the entry, bytes so far) travels in the command and returns in
the response; the engine keeps no per-slot state. Its only memory of earlier operations is
the PRD prefetch window, a cache keyed by slot, CTBA and PRD index.

Names: ``DW`` = ``CFG.axi_data_w``, ``DWB`` = ``DW/8`` (bytes per beat), ``NDW`` = ``DW/32``,
``LW`` = log2(``DWB``), ``MAXB`` = 256 / ``DWB`` (beats of a 256-byte burst: 16 at
storage-server, 32 at boot-drive). "Lane" is a byte position inside a beat or a FIFO entry.

Block diagram
-------------

::

                 dcmd / drsp (fa_xport)
                        |
   +--------------------v---------------------------------------------------+
   | fa_dma: command register, operation sequencing, result and response,    |
   |  read-request select (PRD first, held while offered), write completion  |
   |  count, DPS fences (wseq), hbd/hbf pulses, idle                         |
   +---+-----------------+----------------+-------------------+--------------+
       | start/next      | start, abort   | burst offers (RX)  | burst offers (TX)
       v                 v                v                    v
   +----------+    +------------+   +-----------------+   +-----------------+
   |fa_dma_prd|<-->|fa_dma_plan |-->| fa_dma_wr       |   | fa_dma_rd       |
   | 4-entry  |ent | offset walk|   |  receive ingest |   |  credit check   |
   | PRD      |    | burst split|   |  staging FIFO   |   |  read request   |
   | window,  |    | 256 B, PRD |   |  write desc FIFO|   |  read desc FIFO |
   | fetch    |    | end, limit |   |  beat generator |   |  packer/rotator |
   +----+-----+    +------------+   |  rotator, strobe|   |  tx out FIFO    |
        | rd PRD                    |  write req queue|   +---+--------+----+
        v                           |  write data FIFO|       | rd     | tx FIFO
   fa_port_mem_mux                  +--+-----------+--+       | DATA   | write
                                       | wr_req    | wd       v        v
                                       v           v
                                      fa_port_mem_mux

Sub-modules: ``fa_dma_prd`` (PRD window and fetch), ``fa_dma_plan`` (position walk and
burst planning, shared by RX and TX), ``fa_dma_wr`` (memory write path: receive FIFO to
write bursts, and the PRDBC beat) with ``fa_dma_wr_in`` (its ingest: receive FIFO to the
staging FIFO, frame state, the U and E byte accounting and the descriptor take decision),
``fa_dma_rd`` (memory read path: read bursts to the transmit FIFO), ``fa_dma_wcpl`` (write
completions: outstanding count, completions still due to earlier operations, HBDS/HBFS
pulses and the two DPS records). ``fa_dma`` sequences the operation, selects the read request
and builds the response.

Ports
-----

All ports of doc/interfaces.rst, with these widths: ``rx_avail_i`` has
``$clog2(fa_rx_fifo_entries(CFG)) + 1`` bits and ``tx_free_i``
``$clog2(fa_tx_fifo_entries(CFG)) + 1`` bits (the ``fa_async_fifo`` count widths);
``wseq_acc_i`` and ``wseq_done_i`` have ``FA_WSEQ_W`` bits. ``reg2hw_i`` is read for
``clb`` only. There is no ``rd_ready``: every read beat is accepted.

Ports added
~~~~~~~~~~~

============ === ===========================================================================
port         dir meaning
============ === ===========================================================================
``hbd_o``    out pulse: a data write (src ``FA_SRC_DATA``) completed with SLVERR or DECERR
``hbf_o``    out pulse: a PRD byte-count write (src ``FA_SRC_PRDBC``) completed with SLVERR
                 or DECERR
============ === ===========================================================================

Both pulse one cycle after the completion, whether or not the operation that issued the
write is still open. Most write completions return after the operation was answered
(an RX operation is answered when its bursts are accepted, not completed), so only these
pulses can report them; they are meant for ``fa_err`` (HBDS and HBFS) and, ORed, for
``fa_rfis.wr_err_i`` (see doc/rfis.rst), which then withholds PxCI/PxSACT clears.

Assumptions on the neighbours
-----------------------------

* ``rx_avail_i`` and ``rx_frame_avail_i`` are registered and already count every pop up to
  the previous cycle, as ``fa_async_fifo.rd_count_o`` does: ``rx_avail_i`` = k guarantees k
  pops in k consecutive cycles; ``rx_frame_avail_i`` = 1 says an eof entry is among those k.
  ``rx_frame_avail_i`` may rise up to two cycles after the eof entry is first counted in
  ``rx_avail_i`` (the frame token and the entry pointer cross separately, doc/fifo.rst), so
  ``rx_frame_avail_i`` = 0 says only that no eof entry was among the entries counted two
  cycles earlier.
* ``tx_free_i`` is registered and already less every push up to the previous cycle (the
  ``fa_async_fifo.wr_free_o`` timing).
* Receive entries of a Data FIS payload are full (``ndw`` = ``NDW``) except the eof entry,
  which holds 0 to ``NDW`` dwords; the header entry has been popped by ``fa_xport`` before the
  RX command is offered (doc/fifo.rst).
* ``fa_xport`` keeps ``rx_sel_dma_o`` (RX) or ``tx_sel_dma_o`` (TX) high from the command
  handshake until the response; the transmit header entry of the Data FIS is already in the
  transmit FIFO when a TX command is offered.

Operations
----------

A command is accepted (``dcmd_ready_o`` = 1) when no operation is open, ``flush_i`` is low
and the sub-units are free for a new operation (planner idle, no write burst still being
generated, every read burst of the last TX operation returned). The response
``drsp_valid_o`` is a one-cycle pulse with ``drsp_o`` registered.

Common to RX and TX: the position walk
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

PRD entry ``i`` is the 16 bytes at ``ctba + 0x80 + 16 * i``: DW0 = DBA (bit 0 ignored: 2-byte
aligned buffers), DW1 = DBAU, DW2 reserved, DW3 = ``{I, reserved, DBC}``. The entry size is
``DBC + 1`` bytes with DBC bit 0 forced to 1 (an even count), 2 bytes to 4 MB. ``prdtl`` is
the number of entries (0 to 65535).

The planner starts at ``(prd_idx, prd_off)`` of the command. While ``prd_idx < prdtl`` and
``prd_off`` is at or beyond the entry size it subtracts the size from ``prd_off`` and advances
to the next entry, one entry per cycle while the entries are in the window (a DMA Setup
buffer offset arrives as ``prd_idx = 0, prd_off = offset``; the offset may be any even
byte count, larger than one entry or than several, and end anywhere inside an entry). It then cuts the rest of the
operation into bursts: each burst starts at ``DBA + prd_off``, and covers
``min(256 - addr[7:0], entry bytes left, operation limit)`` bytes, so a burst never crosses a
256-byte boundary (hence never 4 KB) and never passes the end of a PRD entry. At the end of
an entry the walk goes to the next entry with ``prd_off = 0``.

Operation limits: TX ``max_bytes``; RX 8192 bytes (the Serial ATA maximum Data FIS payload)
and the payload bytes of the frame. The returned position is normalised: ``prd_off`` is
inside entry ``prd_idx``, or ``prd_idx = prdtl`` and ``prd_off = 0`` when the table is used up
(``prd_end = 1``). ``pos.byte_cnt`` = command ``byte_cnt`` + ``bytes``; ``bytes`` = payload
bytes written (RX) or read (TX) by this operation.

FA_DMA_OP_RX (device to memory)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. Ingest. While the operation is open, ``fa_dma_wr`` pops receive entries (lane 0 first)
   into a staging FIFO of ``MAXB + 4`` entries (flops) until it has popped the eof entry;
   it never pops past the eof entry. It counts the payload bytes (4 x ``ndw`` per entry,
   saturating at 16383) and keeps the eof entry's status.
2. Availability. ``U`` = bytes popped and not yet given to a burst; ``E`` = ``DWB`` x the
   smallest of ``rx_avail_i`` of this cycle and of the two cycles before, each less the pops
   since and this cycle's pop (the chain restarts at the RX start), registered, and 0 once
   the eof entry was popped or while ``rx_frame_avail_i`` = 1 (the entries counted in ``E``
   are then all full payload entries of this frame, whatever the lag of
   ``rx_frame_avail_i``). A write burst of ``b`` bytes is taken from the planner only when
   ``b <= U + E``: every byte of it is already in the staging FIFO or in the receive FIFO,
   so its beats can stream at one per cycle. Once the eof entry was popped, the planner's
   limit is ``U`` (exactly the payload bytes not yet planned).
3. Bursts. Address ``addr & ~(DWB-1)``, ``len`` = beats - 1, tag ``{FA_SRC_DATA, 0}``.
   Strobes cover exactly the burst's bytes. Write descriptors wait in a 2-entry FIFO.
4. Beat generator. Per beat: first lane (``addr mod DWB`` for the first beat, else 0),
   byte count, whether the beat needs the next staging entry (at most one pop per beat),
   whether its bytes span the previous and the current entry, and the rotate amount
   ``(stream lane - memory lane) mod DWB`` (constant within a burst). Registered; the next
   stage rotates the two held entries (two barrel rotators and a lane select) and builds
   the strobes, and pushes the beat into a 4-entry write data FIFO. The write request is
   pushed into a 2-entry request queue together with the burst's first beat, so a request
   is offered only when its first beat is ready, and its beats follow back to back.
   ``wd_valid_o`` is high only for beats of accepted requests.
5. End. When planning has finished (limit reached, table end, or error), the generator
   pops and drops the rest of the frame up to and including the eof entry. More payload
   than the PRD table (or more than 8192 bytes) gives ``FA_DMA_OVERFLOW``: nothing is written
   past the table.
6. Answer once planning has finished, the eof entry has been popped and every write burst
   of the frame has been accepted by the port mux (not completed). ``rx_status`` is the eof
   entry's status; any bit set gives ``FA_DMA_FRAME_ERR`` (the data were written anyway:
   cut-through).

FA_DMA_OP_TX (memory to device)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. Bursts from the planner up to ``max_bytes`` or the table end. A read burst of ``n``
   beats is requested only when ``tx_free_i - owed >= n`` and fewer than 4 data reads are
   in flight. ``owed`` is an upper bound of the entries the engine may still push for reads
   already requested: beats requested and not arrived, plus the beat in the packer input
   register, plus entries in the 4-entry output FIFO, plus one for a partly filled packer
   accumulator, plus one for a pending final entry. A burst of ``n`` beats never yields more
   than ``n`` entries beyond that (``owed`` is registered one cycle late, which only
   overestimates it). Four 256-byte bursts in flight cover 1 KB, more than the 240 bytes
   of 200 cycles at the Gen3 rate.
2. Read data arrive in request order (tag ``{FA_SRC_DATA, 0}``). Packer input stage: per
   beat the first lane and byte count of the burst's bytes in it, the rotate amount
   ``(first lane - fill) mod DWB`` and whether the beat completes an entry. Second stage:
   barrel rotate, merge with the accumulator, push a full entry (``ndw = NDW``).
3. The first entry starts at lane 0 (the Data FIS header entry was written by
   ``fa_xport``); no entry has ``sof``. The last entry has ``eof``; if the payload ends
   inside an entry it is pushed one cycle after the last beat with ``ndw = ceil(bytes/4)``
   and zero bytes from the payload end to the end of the entry (the payload is a whole
   number of dwords: a PRD table ending mid-dword is padded with zeros).
4. Answer once planning has finished, every read burst has returned and the last entry
   has left the output FIFO. A TX operation with nothing to send (``max_bytes = 0`` or the
   position at the table end) pushes nothing and answers with ``bytes = 0``; ``fa_xport``
   must not start such a Data FIS.

FA_DMA_OP_PRDBC
~~~~~~~~~~~~~~~

One write beat of 4 bytes, ``pos.byte_cnt``, at ``clb + slot * 32 + 4`` (``clb`` is 1 KB
aligned, so the address is ``{clb[63:10], slot, 5'h04}`` with no adder), tag
``{FA_SRC_PRDBC, 0}``, ``len = 0``; the data is ``byte_cnt`` replicated in every dword lane,
strobes on bytes 4 to 7 of the beat. It is offered from the start cycle on and enters the
write request queue and the write data FIFO directly (not through the generator, which is
idle whenever a command is taken), behind every earlier RX burst in request and data order.
Answer in the cycle its request is accepted (``drsp_valid_o`` the cycle after):
``result = OK``, ``pos`` = the command's, ``bytes = 0``, ``prd_end = 0``.

PRD prefetch window (fa_dma_prd)
--------------------------------

Four entry slots, slot = index mod 4, holding a contiguous window ``[cur, cur + cnt)`` of
entries (``cnt`` <= 4, requested or arrived) of one key (slot, CTBA). ``cur`` follows the
planner: ``start`` loads it, ``next`` advances it (and frees the slot of the entry left).

* At an operation start the window is kept if the key matches, the command is not a new
  one, no fetch is in flight and ``prd_idx - cur < cnt`` (entries below ``prd_idx`` are
  dropped); otherwise it is emptied and refilled from ``prd_idx``. A command with
  ``byte_cnt = 0`` (the first data of a command, or the first Data FIS after a DMA Setup)
  always empties it: software may have rewritten the table of a reused slot.
* Fetch (one PRD read in flight at a time, only while an RX or TX operation is planning
  and still needs entries: not in END or DONE, nor in a WALK that ends the operation, so an
  empty TX operation reads no PRD; a fetch is dropped before its slots are reserved when
  that is no longer so, and once reserved it completes even if the operation ends):
  when ``cnt < 4`` and ``cur + cnt < prdtl``, read entries ``f = cur + cnt`` to
  ``min(f | 3, cur + 3, prdtl - 1)``: one burst within one aligned 64-byte group (a
  four-entry burst when the window is empty and aligned), so it never crosses 256 bytes and
  never reads past the table. Steps: first index and ``(f + 8) * 16`` (one add; in the start
  cycle itself when a start empties the window); count and low address add
  ``CTBA[31:0] + (f + 8) * 16``; high address add with the carry; request (tag
  ``{FA_SRC_PRD, 0}``); beats. 128-bit: one beat per entry; 64-bit: two beats (DBA/DBAU,
  then DW2/DW3). A fetch made stale while its request waits stays stale when it is
  accepted.
* An entry whose beats carry SLVERR/DECERR is marked bad; when the walk needs a bad entry
  (an offset to skip in it, or bytes to move into it) the operation ends with
  ``FA_DMA_PRD_ERR``. A bad entry that is never used reports nothing: an operation that ends
  exactly at the end of the entry before it neither waits for it nor reports it (the next
  operation, which starts there, does).
* A window emptied while a fetch is in flight marks that fetch stale: its beats are
  dropped.

Cost of a miss: one memory round trip per four entries walked.

Planner (fa_dma_plan)
---------------------

State machine (all registers reset; one burst at most every second cycle):

========= ==================================================================================
state     action and transitions
========= ==================================================================================
IDLE      ``start``: load ``idx``, ``off``, limit, ``prdtl`` -> WALK
WALK      at table end (``idx = prdtl``), or ``off = 0`` with the limit used up (as in SIZE)
          -> END, without waiting for the entry. Entry bad and needed (``off > 0``, TX, or
          RX with ``U > 0``) -> DONE (PRD error); bad and not yet needed (RX, ``off = 0``,
          no payload waiting) -> stay. Entry present and good: ``d = off - size``; no
          borrow: ``off = d``, ``next`` -> WALK; borrow: ``rem = size - off``,
          ``{c, lo} = DBA[31:0] + off`` -> ADDR
ADDR      ``hi = DBA[63:32] + c`` -> SIZE
SIZE      limit used up (TX: ``lim = 0``; RX: ``lim = 0`` or eof popped and ``U = 0``)
          -> END. Else ``bytes = min(256 - lo[7:0], rem, lim, eof popped ? U : 256)``,
          ``ends_entry``, ``last`` (TX) -> OFFER
OFFER     offer the burst for one cycle. Taken: ``lo += bytes`` (carry ``c``), ``rem -=
          bytes``, ``lim -= bytes``, ``off += bytes``, ``planned += bytes``; entry ended:
          ``idx += 1``, ``off = 0``, ``next`` -> WALK; carry -> CARRY; else -> SIZE. Not
          taken -> SIZE (recomputed with fresh ``U``)
CARRY     ``hi += 1`` -> SIZE
END       TX, or RX with the eof entry popped -> DONE (RX: ``U > 0`` = overflow). RX: wait
          for the eof entry to be popped
DONE      ``done`` pulse with ``idx``, ``off`` (0 at table end), ``planned``, flags -> IDLE
========= ==================================================================================

``abort`` (flush, data error, PRD error) leads from any state to DONE. The internal burst
offer is a one-cycle offer, not a held valid/ready stream: the consumer takes it or the
planner recomputes it.

Write path (fa_dma_wr)
----------------------

Staging FIFO (``fa_sync_fifo``, ``MAXB + 4`` x ``(DW + 1)``, data and eof), write descriptor
FIFO (2), generator (stages G1: beat control and pops, G2: rotate and strobes), write
request queue (2 x ``fa_mem_req_t`` + DPS flag), write data FIFO (4 x ``(DW + DWB + 1)``).
G1 issues a beat only when ``count + (G2 busy) < 4`` in the data FIFO and, for a first beat,
the request queue has room; a beat needing a pop waits for a staging entry. With the last
beat of a burst of two beats or more G1 takes the next descriptor, so bursts follow without
a gap (after a one-beat burst one idle cycle: its request is built from the G1 registers
when its first beat reaches G2). The PRDBC beat bypasses G1 and G2 (see above).

Counters: ``wq_count`` = requests pushed and not accepted (0..2), ``acc_open`` = accepted
bursts whose last beat was not yet taken.

Read path (fa_dma_rd)
---------------------

Read request register (loaded when a burst is taken from the planner), read descriptor FIFO
(4 x ``{first lane, bytes, I flag, last}``), packer input register P1, accumulator, output
FIFO (4 x ``{DW data, ndw, eof}``), ``owed`` and ``rd_open`` (bursts accepted by the mux and
not returned).

Latency and throughput
----------------------

* RX: a burst is planned every second cycle at most (a 256-byte burst streams in 16 or 32
  cycles). From the eof entry's pop to ``drsp_valid_o``: 2 to 4 cycles when the last request
  is already accepted. Write data: one beat per cycle inside a burst, and back to back
  across bursts while the next burst's bytes are counted in ``U + E`` in time. When the
  frame is already complete in the receive FIFO (``rx_frame_avail_i`` = 1, so ``E`` = 0)
  a burst is taken only once all its bytes are in the staging FIFO: after a short burst the
  next 256-byte burst waits for its ``MAXB`` entries to be popped (up to ``MAXB`` cycles,
  once per operation at most, as the staging FIFO then runs ahead). The receive FIFO count
  cannot tell how many of its entries belong to the current frame, so this wait stays; it
  costs nothing at the link rate (a Gen3 link fills the FIFO at 1.2 bytes per core
  cycle). The frame's last burst, when it ends before its 256-byte block (or entry end, or
  limit), is sized only once the eof entry is popped (until then the planner offers the
  block-sized burst, which the payload does not cover): it waits for the eof entry to
  arrive. At the link that is a few cycles (the last payload dword and EOFp arrive
  together, the CRC dword between them), but a receive FIFO that holds the eof entry back
  delays the tail by as much.
* TX: read data enter the transmit FIFO two cycles after their beat (one more for a final
  partial entry). Read requests: one per two cycles at most, 4 in flight.
* PRDBC: request offered 2 cycles after the command handshake; ``drsp_valid_o`` the cycle
  after its acceptance.
* PRD: a window hit costs nothing; on a miss at an operation start the PRD read request is
  offered 4 cycles after the command handshake (3 after the start cycle), then the memory
  round trip and one cycle for the entry to reach the planner.

Hazards and ordering
--------------------

* Write data follow write-request order: RX data beats and the PRDBC beat share one
  request queue and one write data FIFO.
* The staging FIFO is flushed at each RX start; it is empty then anyway (the previous RX
  operation popped through its eof entry).
* Beats of a write burst are generated from data that is known to be present (``U + E``),
  and the request is offered only after its first beat is in the data FIFO; an assertion
  checks that ``wd_valid_o`` never drops inside an accepted burst.
* Read beats are never stalled: the credit rule reserves transmit FIFO room before every
  read request, and the output FIFO never overflows (assertion).
* PRD I bit (DPS): RX: the burst that ends an entry with I = 1 carries a flag; one cycle
  after its write request is accepted ``wseq_acc_i`` is recorded (two records; a third
  merges into the second); ``dps_o`` pulses when ``wseq_done_i`` reaches the oldest record
  (modulo compare: reached when ``done - rec`` is below 128), that is when the entry's writes
  and every earlier write of the port have their responses. TX: ``dps_o`` pulses the cycle
  after the last beat of the burst that ends an entry with I = 1 (no error).

Error behaviour
---------------

Result priority: STOPPED > PRD_ERR > DATA_ERR > FRAME_ERR > OVERFLOW > OK.

* PRD read error on an entry the walk reaches: ``FA_DMA_PRD_ERR``; planning stops; RX drains
  the frame through eof, TX waits for its outstanding reads; then the answer.
* Data read error (TX): ``FA_DMA_DATA_ERR``; planning stops; the erroring beat and every
  later beat of the operation are dropped; no eof is pushed (the transmit frame stays open
  for the port stop to abort); answer once every read returned.
* Data write error (RX) while the operation is open: ``FA_DMA_DATA_ERR``; planning stops;
  accepted bursts still stream; the frame is drained. Every data write error also pulses
  ``hbd_o``, every PRDBC write error ``hbf_o``.
* ``flush_i``: the planner aborts, ungranted requests are withdrawn (write requests in the
  queue, a read or PRD request not yet accepted), an accepted write burst streams to its
  end (its data are in the staging or receive FIFO), beats of unaccepted write bursts are
  dropped, read data still arriving are dropped, nothing more is pushed into the transmit
  FIFO. An open operation is answered ``FA_DMA_STOPPED`` (also one whose answer would fall in
  the first flush cycle: it is answered once, STOPPED): TX at once, RX and PRDBC once no
  accepted burst is still being generated (the generator may still need receive entries,
  so the receive FIFO must stay with ``fa_dma`` until then). Acceptance is taken from a
  register, not from ``wr_req_ready_i``: in the first flush cycle a burst not yet known as
  accepted holds (no beat generated, counted as busy), from the next cycle on it streams if
  its request was accepted by then and ends otherwise. The rest of the frame stays in
  the receive FIFO for ``fa_xport``'s reader to drop. ``idle_o`` (registered): no operation
  open, no read in flight, no write request or beat pending, every accepted write
  completed.

Not built
---------

* The prefetch window fetches only while an operation is planning; it does not read ahead
  across operations.
* Offsets far into a table walk at four entries per memory round trip.
* One PRD read in flight: after the first fill the window refills one to three entries per
  memory round trip, so PRD entries consumed faster than about one per 70 cycles (at a
  200-cycle latency: entries below about 80 bytes at the Gen3 rate, or the engine catching
  up at one beat per cycle through small entries) make the planner wait in WALK. A window
  of eight entries with two reads in flight is the planned change.
* Every TX operation drains its read pipeline before the next one is taken: one memory
  round trip without transmit data between two Data FISes out (about 3% of an 8 KB Data FIS
  at Gen3 with a 200-cycle latency).
* A Data FIS longer than 8192 payload bytes is treated as overflow.

Verification hooks
------------------

Observable: ``rd_req_*`` (address, len, tag src PRD or DATA), ``wr_req_*``, ``wd_*`` beats
and strobes, ``tx_*`` entries, ``rx_ready_o`` pops, ``drsp_*``, ``dps_o``, ``hbd_o``,
``hbf_o``, ``idle_o``, ``dcmd_ready_o``. Probes: ``u_plan.state_q`` (planner state),
``u_prd.cnt_q`` and ``u_prd.cur_q`` (window), ``u_prd.fst_q`` (fetch state),
``u_wr.gst_q`` (generator state), ``u_wr.wq_count``, ``u_wr.acc_open_q``, ``u_wr.have_q``
(``U + E``), ``u_wr.stg_count``, ``u_wr.wd_count``, ``u_rd.owed_q``, ``u_rd.rd_open_q``.
Assertions carried:

* fa_dma: request payload stable and valid held while not accepted (outside flush) on
  ``rd_req`` and ``wr_req``; ``drsp_valid_o`` only with an operation open; read beats only
  with a read open of their source; write completions only with writes open; no response
  while no command; one response per command; read-request lock one-hot.
* fa_dma_prd: PRD beats only while a fetch is in flight; ``cnt_q <= 4``; ``next`` only on a
  present entry.
* fa_dma_plan: ``bytes`` of an offered burst between 1 and 256 and inside one 256-byte block;
  ``rem`` never below ``bytes``.
* fa_dma_wr: no push into a full staging, descriptor, request or data FIFO; no pop from an
  empty staging FIFO; no pop past the eof entry; ``wd_valid_o`` held from an accepted
  request's first beat to its last beat; ``wd_last_o`` on the burst's last beat; strobes
  never zero; no beat needs a staging entry past the frame's eof entry; the PRDBC beat
  enters only while the generator is idle.
* fa_dma_rd: no push into a full output or descriptor FIFO; ``rd_last_i`` exactly on the
  descriptor's last beat; ``owed`` never below the true pending count.
