AXI arbiter and QoS regulator
=============================

``fa_axi_arb`` (rtl/axi) merges the read and write channels of the NP ports onto the one AXI4
manager. Per port, ``fa_port_mem_mux`` merges the port's units into that port's channel set
(doc/interfaces.rst).

Structure
---------

::

   port p requests --> allow (block, cap, ID reservation, tokens) --> fa_axi_pick (read)
                                                                 \--> fa_axi_pick (write)
   read grant  --> fa_axi_rd: read ID pool + AR slice --> AXI AR
                   AXI R --> R slice --> reorder buffer (fa_ram_1r1w) --> per-port delivery
   write grant --> fa_axi_wr: write ID pool + AW slice --> AXI AW
                   \--> W-order queue --> 8:1 W mux --> W slice --> AXI W
                   AXI B --> B slice --> done flags --> per-port in-order completion --> port

The five slices are ``fa_reg_slice`` (rtl/common): output register plus skid register, ready
from a flop. The R and B slices sit in ``fa_axi_arb``, the AR, AW and W slices in
``fa_axi_rd`` / ``fa_axi_wr``, where they are the address and write-data registers.

Modules: ``fa_axi_arb`` (top, token buckets, eligibility), ``fa_axi_pick`` (one per
direction), ``fa_axi_idpool`` (one per direction), ``fa_axi_outst`` (per-port outstanding-ID
counters, cap and reservation check; one in each of ``fa_axi_rd`` and ``fa_axi_wr``),
``fa_axi_rd``, ``fa_axi_wr``, ``fa_port_mem_mux`` (per port, instantiated in fa_port).

Eligibility
-----------

A port p may be granted in a direction when, in the previous cycle:

* it presented a request (``port_*_req_valid_i``) and ``block_i[p]`` was low;
* its token bucket had tokens (``qos.tb_en`` = 0, or the bucket count > 0);
* it held fewer IDs than its cap (``qos.rd_cap`` / ``qos.wr_cap``; 0 = no cap below the pool);
* free IDs of the pool, less the one allocated in that cycle, exceeded ``glb.urg_rd_ids`` /
  ``glb.urg_wr_ids`` (non-urgent ports) or were at least one (urgent ports);
* it was not granted in that cycle (its next request is not yet visible).

So one port gets at most one grant every two cycles per direction, and the pool always keeps
the reserved IDs for urgent ports. The URG_IDS register clamps each
field to the pool size less one (WARL, doc/registers.rst) and the arbiter uses it as stored:
with ``glb.urg_*_ids`` = pool - 1, non-urgent ports together hold at most one ID of that
pool, so no value closes a pool to them.

The cap and ID terms come from ``fa_axi_outst``: per port a count of held IDs, +1 in the
cycle a grant takes an ID, -1 in the cycle the ID returns to the pool (read: its last beat
is read from the reorder buffer; write: its completion is returned). Because eligibility
is registered and masks the port granted in the same cycle, the count a grant relies on is
never stale: a port's count cannot rise between its check and its grant.

Pick
----

Registered eligibility, then a one-hot pick in the next cycle, when the address slice can
take a request (``advance``: the slice's skid register empty, which is a flop, and an ID
free; the W-order queue always has room, one entry per write ID):

1. urgent eligible ports, round-robin;
2. otherwise weighted ports (weight > 0) with a positive deficit, round-robin; a grant
   subtracts the burst's bytes ((len + 1) x DW/8) from the port's deficit;
3. otherwise, if some weighted port is eligible, the cycle is a replenish: every weighted
   non-urgent port whose deficit is at or below zero earns weight x 256 bytes, whether it
   requests in that cycle or not, and nothing is granted in that cycle;
4. otherwise ports of weight 0, round-robin.

One rotating priority (``fa_rr_arb``) serves all classes. Deficits stay within
[-255, weight x 256]. The replenish does not look at the request: a real port shows its next
request one or two cycles after a grant (the DMA engine's request register empties first),
and the replenish falls exactly there, in the cycle after the grant that used up the last
positive deficit. With the request in the condition, the port whose grant ended a round
would miss the next round's quantum whenever its next request was not yet visible, a bias
against it at the top level that the unit bench's requesters, which never leave that gap,
do not show. Since only a port at or below zero earns, a port that stopped requesting banks
at most one quantum. For the same gap, a weighted non-urgent port granted in one of the last
three cycles (``GAP_CYCLES``) whose deficit is still positive holds the replenish off: the
cycle grants nothing, and the round ends only when that port has used its quantum or stayed
away for three cycles. Without it, the last positive port of a round, absent from the
registered eligibility for the cycles after each of its grants, would see the others earn a
new quantum while it still spent its old one, and would not earn in that replenish. Under saturation every backlogged weighted port receives weight x 256
bytes per round, so byte shares converge to weight / sum of weights, to within one burst
per port per round.

A grant is qualified by the port's request in the grant cycle, so a request withdrawn under
flush is never granted. ``port_*_req_ready_o`` is the grant.

Token buckets
-------------

One per port, shared by both directions. Every ``glb.qos_tick`` core cycles (0: never) the
bucket gains ``qos.tb_rate`` tokens of 16 bytes, up to ``qos.tb_depth``. A grant costs its
bytes in tokens, rounded up, charged one cycle after the grant; a bucket may overdraw by one
burst per direction. Eligibility compares the bucket less the cost still being charged, so
a grant is never followed by another on a stale count. Lowering ``glb.qos_tick`` below the
running tick count ticks at once. With ``qos.tb_en`` = 0 the bucket is held full.

A bucket limits a port only while its rate is below what the port gets otherwise: a port's
reads never exceed half a beat per cycle (delivery) nor what its held IDs carry at the
memory's latency. In boot-drive (64-bit bus, 4 read IDs) 4 tokens per 16 cycles, 4 bytes per
cycle, is at that ceiling; ``axi_arb_*_tick`` therefore uses DW/32 tokens per tick, a
quarter beat per cycle at the shortest period.

Read path (fa_axi_rd)
---------------------

* AR slice: takes the granted request and the pool's next free ID in the grant cycle;
  ARVALID is held until ARREADY. With ARREADY low it holds two requests (output and skid
  register) before ``advance`` falls.
  AxSIZE = log2(DW/8), AxBURST = INCR, AxCACHE/AxPROT from ``glb``, AxQOS
  from the granted port's ``qos.axqos``; the address is truncated to ``CFG.axi_addr_w``.
* Reorder buffer: ``CFG.max_rd_out`` x 256 bytes (512 x 130 bits in storage-server, 128 x 66
  in boot-drive). ID i owns entries [i x BEATS, (i + 1) x BEATS). Each R beat is written at
  {RID, beats of RID arrived so far}; R may come out of order across IDs and interleaved.
  RREADY is always 1.
* Delivery: each port has a queue of its read IDs in issue order. A port is a delivery
  candidate when its head ID has a beat that arrived and has not been read, and its 4-entry
  output FIFO has room for it and one more in flight; candidates are registered. A
  round-robin pick reads one beat per cycle from the RAM; the beat, its response, its tag and
  ``last`` go into the port's output FIFO, which drives ``port_rd_*_o``. A port picked in one
  cycle is not a candidate in the next. After the head's last beat is read, its ID returns
  to the pool.
* Latency: grant to ARVALID 1 cycle; an R beat on AXI reaches its port's output after at
  least 5 cycles (R slice, ROB write, pick register, RAM read, output FIFO). Throughput: one
  beat per cycle in total, half a beat per cycle per port.

Write path (fa_axi_wr)
----------------------

* AW slice as the AR slice.
* At the grant, in the cycle the AW slice takes the address, the burst's port joins the
  W-order queue; W beats are taken from the port at the head (``port_wd_ready_o`` high only
  for it) into the W slice until that port's ``wd_last``. So W order is grant order, which
  is AW order, and W does not wait for the AW handshake: the AMBA AXI4 specification (write
  transaction dependencies) lets a subordinate wait for WVALID before it raises AWREADY,
  and forbids the manager to wait for AWREADY before WVALID. The data of a write may go out
  before, with or after its address; a subordinate that holds AWREADY until the first W beat
  sees that beat one cycle after AWVALID. The W-order queue has one entry per write ID
  (an entry belongs to a write that holds an ID from grant to completion), so a grant always
  finds room; write addresses may run ahead of their data by the whole pool, and an urgent
  port's AW never waits for the data of earlier bursts.
* Latency: grant to AWVALID 1 cycle, to the first ``port_wd_ready_o`` 1 cycle, to WVALID 2
  cycles; one W beat per cycle.
* B: a response (through the B slice, +1 cycle) marks its ID done (BREADY is always 1).
  Each port has a queue of its write IDs in issue order; one completion per cycle is
  returned, round-robin over ports whose oldest write is done; ``port_wc_valid_o`` is
  registered; the ID then returns to the pool. B on AXI to ``port_wc_valid_o``: 3 cycles
  when the port's older writes are complete.

Port stop and status
--------------------

* ``blocked_o[p]`` = ``block_i[p]`` for two consecutive cycles: no grant to p can follow.
* ``port_idle_o[p]``: p holds no read or write ID and has nothing in its output FIFO or
  completion register.
* ``axi_idle_o``: both pools full, no AR, AW or W valid, nothing queued for delivery.

Error responses
---------------

SLVERR and DECERR travel per beat (reads) and per completion (writes) with the request's tag.
Every beat of an erroring read is delivered.

Freedom from deadlock
---------------------

A port may stop taking read data (``port_rd_ready_i`` low) for any time. The arbiter never
lets that stall the AXI bus or another port:

* RREADY and BREADY are always 1, so the memory never waits on the arbiter. Each read ID owns
  its 256-byte region of the reorder buffer from allocation to release, so every R beat has
  its place when it arrives, whatever the owning port does; each write ID has its done flag.
* Delivery is per port: a port's read IDs wait in its own queue and its beats in its own
  4-entry output FIFO. A port whose FIFO is full is not a delivery candidate and takes no
  reorder-buffer reads; the round-robin delivery pick serves the other ports every cycle.
  Its IDs stay held until it resumes; no other port's ID waits for it.
* Writes cannot be stalled by a port: a source raises a write only when it can offer every
  beat back to back (doc/interfaces.rst), the W-order queue has one entry per write ID and
  is written at the grant, so neither the AW handshake nor W waits for the other, and
  completions have no ready. A port's completion waits only for that port's older writes.
  A subordinate that holds AWREADY until it sees WVALID is served:
  ``axi_arb_*_aw_after_w*`` run the random and stop tests against such a memory (and hang
  on a manager whose W waits for the AW handshake).
* Caps and the reservation bound what a stalled port holds: at most its cap (``qos.rd_cap``,
  ``qos.wr_cap``) or, uncapped and non-urgent, the pool less ``glb.urg_*_ids``, since a
  non-urgent grant needs more free IDs than the reservation after the cycle's allocation.
  Urgent ports therefore always find the reserved IDs; other non-urgent ports share what the
  caps leave (with no cap on the stalled port, their reads wait until it resumes, but never
  their writes in the other pool). An urgent port without a cap may take the whole pool:
  give urgent ports a cap where they can stall.

So there is no cycle of waits: IDs return when the memory answers (always accepted) and, for
reads, when the owning port takes its data; the only wait on a port is for that port's own
IDs. When the port resumes, its output FIFO drains at half a beat per cycle, its IDs return
and the pool refills. ``axi_arb_*_deadlock`` checks this: one port holds its cap (then, with
no cap, every unreserved read ID) with ``rd_ready`` low, the others (an urgent one among
them) go on being granted and finishing, and all traffic drains after it resumes. The port
side (units reserve room before requesting, so a real port takes every beat) is described
in doc/interfaces.rst.

Deadlock argument: slot scheduler and arbiter together
------------------------------------------------------

The requirement asks that the slot scheduler and the arbiter be checked together for
deadlock when all IDs are held by a stalled port. The argument, with the memory assumed live
(a subordinate answers every transaction it has accepted, eventually):

1. *An ID returns whatever any port does.* A read ID is freed when its last beat is delivered
   to its port. The memory can always send (RREADY = 1, the ID's reorder-buffer region), and
   the port always takes it: every unit reserves room for the whole response before it
   requests (transmit FIFO space less outstanding read bytes, command-header, CFIS and PRD
   buffers; doc/interfaces.rst), so delivery waits at most for the port's own output FIFO,
   which drains into reserved room. A write ID is freed at its B: the write was requested only
   with every beat present (the receive FIFO holds the burst, or the received-FIS engine its
   FIS), W goes out in grant order without waiting for AW or for any port, and BREADY = 1.
   So the pools refill at the memory's pace alone.
2. *No port waits for another port except through the pools.* The shared resources are the
   two ID pools, the AR/AW/W slices, the W-order queue (one entry per write ID, never full
   while an ID is free), the reorder buffer (a region per ID) and the delivery and completion
   picks (round-robin over ports that can take a beat or a completion; a port that cannot is
   not a candidate). By 1 the pools depend on the memory only.
3. *Inside a port every wait ends on the memory or the drive, never on the arbiter's other
   clients.* The scheduler picks an issued slot (class, age; a non-queued command waits for
   the earlier queued ones to complete); command fetch and PRD reads are read requests of
   the port; the received-FIS write waits for the responses of the port's earlier writes
   (by 1, memory only); PxCI/PxSACT clear after that write's response; the next non-queued
   command waits for that completion. A drive that stops taking data fills the transmit FIFO,
   so the port stops requesting reads and holds no read ID once its reads have landed; a
   drive that stops sending empties the receive FIFO, so no write is requested. A port
   therefore holds IDs over a long time only when the memory withholds their responses.
4. *Eligible requests are granted within a bound.* Grants go to urgent ports first, then by
   DWRR with deficits in [-255, weight x 256]; one round grants every other port at most
   weight + 1 bursts, so an eligible non-urgent request waits at most one round plus a
   replenish cycle, while urgent ports are bounded by their token buckets. The bench checks a
   bound on every top-level row (grant-bound probe, doc/testplan.rst).
5. *A stalled port cannot take the others' IDs.* Caps (PxQOS.RDCAP/WRCAP) bound what a port
   holds; uncapped, a non-urgent port holds at most the pool less URG_IDS, since a non-urgent
   grant needs more free IDs than the reservation. Urgent ports always find the reserved IDs.
   An uncapped stalled port can leave the other non-urgent ports without IDs of that pool
   until the memory answers it (starvation for the stall's length, not deadlock: by 1 its IDs
   return when the memory answers); with caps the others keep the pool less the caps of
   stalled ports and the reservation.
6. *A stop completes.* PxCMD.ST = 0 blocks the port's requests (no grant two cycles after
   ``block_i``), discards ungranted requests, and waits for the granted ones, which finish by
   1; then the port is idle and CR falls. So a stop ends when the memory answers.

Hence no cycle of waits contains only ports and the arbiter: every chain ends at the memory.
Checked in the unit bench by ``axi_arb_*_deadlock`` (passing); at the top level by the rows
``qos_deadlock`` (a port holding its six write IDs while the memory
withholds its B responses, and a drive holding HOLDp mid-frame; the others keep their rate;
recovery; PxCMD.ST clear with the IDs held) and ``qos_urgent`` (urgent requests served while
the others hold every ID they may take). In the run of 2026-12-19 (``make test``) neither
reached its condition (the stalled port kept moving data; the other ports never held every
ID): both are known issues (README).

Timing boundary
---------------

No AXI input reaches the grant logic or a port in the cycle it arrives: ARREADY, AWREADY and
WREADY end in the AR, AW and W slices (their enables and skid flags), and R and B are
registered on entry, so the RID mux of the arrival counts, the ROB write address and the
BID decode start at flops. ``advance`` is the AND of two flops (slice ready, ID available),
``port_wd_ready_o`` a function of flops only (the W-order queue's head and count, the W
slice's ready), and the W slice keeps one beat per cycle. Added latency: one cycle on each R
beat and each B, none on AR, AW or W (the slices are the address and write-data registers).
At the top level the PxCI-to-H2D figure (``pxci_latency``, two reads) measures 32 cycles
beyond the two memory round trips in storage-server and 34 in boot-drive (target 40), two
of them from the R slice.

``port_*_req_ready_o`` is the grant: ``advance`` AND the round-robin pick over registered
eligibility (flops: eligibility, deficits, the rotating priority) AND the port's own
request valid. The only term from outside the arbiter is that valid, through the final AND,
in parallel with the pick, so the path is the longer of the pick and the port's request
path plus one gate, not their sum. A flop for it is not taken:

* the pick would have to be made one cycle ahead, on eligibility one cycle older: request
  to grant 3 cycles instead of 2, and one port could be granted only every third cycle in a
  direction instead of every second (its next request is visible only after the handshake);
* the grant for the next cycle would be decided before this cycle's ARREADY / AWREADY
  shows whether the address slice frees a place, so the slice would need a third entry, or
  would let only one address through every second cycle;
* the AND with the request valid is what keeps a request withdrawn under a port stop from
  being granted, and it would still be needed on the allocation side.

Assertions
----------

One-hot grants and picks; grants only to eligible ports and only with an address slice
free; requests that waited are still offered unchanged; AR, AW and W payload stable while
valid and not ready; R beats only for open IDs, no more than the burst, RLAST on the last;
B only for an open, unanswered ID; the W-order queue never overflows and never holds more
writes than IDs are held; the R and B slices always ready (RREADY/BREADY tied high); caps
respected; ID
allocation only of free IDs, release only of held ones, free count consistent and within
the pool, the next ID the lowest free one; per-port held counts equal to the ID and
completion queue lengths, adding up with the free IDs to the pool, no release from a port
holding none, no grant at the cap, and no non-urgent grant into the reservation. Inside
generate loops the previous-cycle values are explicit registers (Verilator 5.052 shares
``$past`` state across generate iterations).

Formal proofs
-------------

SymbiYosys proves, by k-induction, the same properties as immediate assertions
(``make formal``, dv/formal):

* ``axi_idpool``: ``fa_axi_idpool`` against a reference mask of held IDs, the environment
  keeping the pool's contract (allocate only while ``avail_o``, release only a held ID): no
  ID handed out twice, free mask and count consistent, never more than the pool,
  ``avail_o`` and ``all_free_o`` right, ``next_id_o`` the lowest free ID. Pools of 4, 8 and
  32 IDs.
* ``axi_outst``: ``fa_axi_outst`` with ``fa_axi_pick`` and ``fa_axi_idpool`` connected as
  in ``fa_axi_rd`` / ``fa_axi_wr``, with free requests, costs, weights, address-register
  readiness and releases of any held ID in any order; caps, urgent bits and the reservation
  constant after reset. Proven: grants one-hot, requested and only with an ID; no ID twice;
  each port's count equal to the IDs it owns (reference of owners) and all counts plus the
  free IDs equal to the pool; no port above its cap or granted at it; non-urgent grants
  leave the reserved IDs free, so non-urgent ports together hold at most the pool less the
  reservation. Run for 2 ports and 4 IDs (boot-drive), 3 and 8, 8 and 8. Not run: 8 ports
  with 32 IDs (the induction did not finish in five minutes); the 32-ID pool itself is
  proven in ``axi_idpool``.

Targets
-------

* Urgent grant wait (request valid to AxVALID): 3 cycles plus the wait for the address
  slice and an ID. The reserved IDs keep an ID free for urgent ports; the address slice
  frees every cycle the memory takes an address, so the wait under saturation is bounded by
  the memory's AR/AW backpressure (at most two addresses wait in the slice). Measured by
  ``axi_arb_*_urgent``: at most 3 cycles in storage-server and 2 in boot-drive, at full and
  at half memory throughput (at least 100 samples per direction and phase; boot-drive, with
  one reserved ID per direction, needs 100000-cycle phases to collect them).
* Shares within 5% of weight / sum of weights under saturation: DWRR rounds of
  weight x 256 bytes; measured in the unit bench by ``axi_arb_*_share`` (README); at the
  eight-port top the rows ``qos_share.*`` measure it and miss it (worst deviations 37.5%,
  41.5%, 37.5%, -14.9%; README, known issues).
* Urgent wait at the eight-port top under saturation and with the other ports holding every
  ID they may take: ``qos_urgent`` (stimulus does not fill the pool yet); token bucket rate:
  ``qos_bucket`` (passes).
* 0.6 beats per cycle for eight Gen3 ports: one AR/AW per cycle, one ROB read per cycle.

Verification hooks
------------------

The unit testbench drives the per-port channels and the AXI4 manager port. Internal state
useful to a test: ``u_rd_pick.deficit_q``, ``g_bucket[p].tok_q``, ``u_rd.u_outst.held_q``,
``u_wr.u_outst.held_q``.
