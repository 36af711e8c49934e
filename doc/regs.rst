Register and interrupt unit
===========================

``fa_regs`` (rtl/regs, one instance, core clock) holds every software-visible register, drives
the interrupt lines and runs command completion coalescing and the GHC.HR sequence. The
register semantics are in doc/registers.rst; this chapter describes how they are built.

Function
--------

* AXI4-Lite subordinate, 32-bit data, one transaction at a time, WSTRB per byte, every
  response OKAY.
* Global register bank (CAP..BOHC, vendor registers), IS, GHC.HR sequence, ``irq_o``.
* One port bank per implemented port: the port registers, ``reg2hw`` (``fa_port_reg2hw_t``)
  towards the port, ``hw2reg`` (``fa_port_hw2reg_t``) from it, ``irq_port_o[p]``.
* Command completion coalescing (CCC_CTL, CCC_PORTS): completion count and timeout.

Parameters and ports
--------------------

``fa_regs #(CFG, axil_req_t, axil_rsp_t)``, as doc/interfaces.rst fixes them:

============== ====== ======================================================================
port           dir    meaning
============== ====== ======================================================================
clk, rst_n     in     core clock, active-low asynchronous reset
axil_req_i     in     AXI4-Lite request (``FA_AXIL_TYPEDEF`` fields: aw, aw_valid, w,
                      w_valid, b_ready, ar, ar_valid, r_ready)
axil_rsp_o     out    AXI4-Lite response (aw_ready, w_ready, b_resp, b_valid, ar_ready, r,
                      r_valid)
glb_o          out    ``fa_glb_reg2hw_t``: GHC.IE, HR in progress, AxCACHE, AxPROT, token
                      tick, urgent ID reservations (all flops)
glb_i          in     ``fa_glb_hw2reg_t``: ``axi_idle``
port_o[NP]     out    ``fa_port_reg2hw_t`` per port (all flops)
port_i[NP]     in     ``fa_port_hw2reg_t`` per port (registered on entry)
irq_o          out    level interrupt
irq_port_o[NP] out    level interrupt per port
============== ====== ======================================================================

No ports are added to the list of doc/interfaces.rst.

The capability constants that are "not yet built" (``CAP_SNCQ``, ``CAP_SSNTF``, ``CAP_SPM``,
``CAP_FBSS``, ``CAP_CCCS``) are localparams at the top of ``fa_regs`` and are passed down to the
banks as parameters.

Block diagram
-------------

::

  axil_req_i --> fa_regs_axil --(wr/rd request, decoded, registered)--+--> fa_regs_glb
  axil_rsp_o <--      ^                                               |      | IS, GHC, CCC,
                      |                                               |      | BOHC, vendor,
                      +--- OR of the bank read words (registered) <---+      | HR FSM, irq_o
                                                                      |      v
                                                                      +--> fa_regs_port [NP]
                                                                             | PxCLB..PxSCLS1
  port_i[p] --> (input flops) --> fa_regs_port[p] --> port_o[p], irq_port_o[p]
                                        | pend[p], stopped[p]  --> fa_regs_glb
                                        | cpl[p] (32-bit mask) --> fa_regs_ccc --> IS[INT]
  glb_i.axi_idle --> (flop) --> fa_regs_glb --> glb_o, irq_o

Sub-modules (one module per file):

* ``fa_regs_axil``: AXI4-Lite handshake, transaction FSM, address decode, final read OR.
* ``fa_regs_glb``: global registers, IS, HR sequence, ``glb_o``, ``irq_o``, global read mux.
* ``fa_regs_port``: one port's registers, its ``reg2hw``, the ``hw2reg`` input flops, its
  read pre-mux, ``irq_port_o``, the pending flag and the completion mask for coalescing.
* ``fa_regs_ccc``: the coalescing pipeline (completion count, millisecond timer).

Access pipeline
---------------

``fa_regs_axil`` runs one transaction at a time through this FSM:

============ ======================================================================== ==========
state        action                                                                   next
============ ======================================================================== ==========
IDLE         accept a write (aw_valid and w_valid together: aw_ready = w_ready = 1 in   DEC
             that cycle) or a read (ar_valid: ar_ready = 1); when both wait, the kind
             not served last goes first. Address, data and strobes are registered.
DEC          decode: global window (addr < 0x100), port p window (addr[11:7] = 2 + p,  ACC
             p < NP, addr bits above 11 zero), word index addr[7:2]; writes are
             dropped here while GHC.HR is in progress. Registered.
ACC          write: the selected bank applies the write at the end of this cycle.      WRSP or
             Read: every bank registers its read word (0 when not selected).           FIN
FIN          read only: the OR of the bank words is registered as R data.              RRSP
WRSP         b_valid = 1 (OKAY) until b_ready.                                         IDLE
RRSP         r_valid = 1 (OKAY) until r_ready.                                         IDLE
============ ======================================================================== ==========

Latency: write handshake (AW and W) in cycle 0, the write applied at the end of cycle 2, B
valid from cycle 3 (the written value reads back from cycle 3; ``reg2hw`` strobes such as
``ci_set`` pulse in cycle 3). Read handshake in cycle 0, R valid from cycle 4. With the
manager always ready, a write takes 4 cycles and a read 5 cycles per transaction.

Timing: the address decode is one stage; each bank's read pre-mux (a case over a registered
5- or 6-bit word index, at most 22 words) is one stage; the final stage is an OR of NP + 1
registered 32-bit words. Write next-state logic per bit is a 3:1 choice among hold, software
value and hardware value.

Port bank (fa_regs_port)
------------------------

* **hw2reg input flops.** ``port_i[p]`` is registered every cycle (reset to 0): the unit is
  placed apart from the ports and the ports OR several units' masks into ``hw2reg``. All
  hardware updates therefore apply one cycle after they appear at ``port_i`` ("the hardware
  update of cycle *t*" in the collision rule is the one that appeared at ``port_i`` in cycle
  *t* - 1). CR, FR, CCS, CPS and PxSSTS read these registered levels.
* **Next state.** One short always_comb block per register: for RW bits ``(q & ~wmask) |
  (wdata & wmask)``; for RW1C ``(q | hw_set) & ~(wdata & wmask)``; for RW1S ``(q & ~hw_clr)
  | (wdata & wmask)``; for RW1 ``sw_set ? 1 : hw_clr ? 0 : q``. ``wmask`` is the byte-strobe
  mask of a write to that word in the ACC cycle. The software term is applied last, so
  software wins bit by bit, and a written 0 is no write.
* **PxIS mirrors.** UFS, PCS and PRCS are read from PxSERR.DIAG.F, DIAG.X and DIAG.N;
  ``is_set`` of those bits is ORed into the PxSERR set mask.
* **Issue strobes.** ``ci_set`` (``sact_set``) = written-as-1 bits, while ST = 1, below NS,
  and (``~PxCI | ci_clr``), registered: it pulses in the cycle PxCI first shows the bits.
* **Interrupt.** ``pend = |(PxIS_read & PxIE & ~coalesced)`` from the register contents;
  ``irq_port_o`` is a flop of ``GHC.IE & pend``. ``pend`` goes to the IS bit in the global
  bank.
* **Completions for coalescing.** ``cpl = ST & ((ci_clr & PxCI & ~PxSACT) | (sact_clr &
  PxSACT))`` with the registered ``hw2reg`` clears and the current register contents.
* **stopped** = ``~CR & ~FR`` (registered levels) for the HR sequence.
* **PxFBS.DEC.** ``reg2hw.fbs_dec`` pulses with the accepted write; ``reg2hw.fbs_dev`` carries
  PxFBS.DWE, the device whose error DEC clears as the AHCI specification defines DEC (the
  package comment names PxFBS.DEV; DEV is the device of the next command issue and not what
  DEC acts on).
* **HR.** ``hr_start`` (from the global bank, in the cycle the HR write applies) clears ST,
  FRE and SDE; ``hr_restore`` loads every reset value and, one cycle later, pulses
  ``port_reset``.

Global bank (fa_regs_glb)
-------------------------

* GHC.IE, CCC_CTL (EN, CC, TV), CCC_PORTS, BOHC, QOS_TICK, AXI_ATTR, URG_IDS, CCC_TICK are
  flops with the next-state forms above; CAP, PI, VS, CAP2, CFG0 and CFG1 are constants of
  ``CFG``.
* URG_IDS clamp: each written field is compared with the pool size less one (a 5-bit
  constant compare) and the smaller value is stored, so the clamp costs one compare and a mux
  in the write cycle and the arbiter never sees a value that closes the pool to non-urgent
  ports.
* CCC_TICK: 24 bits, reset ``CFG.cycles_per_ms``; a written 0 is stored as 1
  (``ccc_tick_o`` to fa_regs_ccc).
* IS: ``is_d[p] = clr[p] ? 0 : is_q[p] | pend[p]`` for p < NP, bit NP from the coalescing
  event. ``irq_o`` is a flop of ``IE_d & |is_d``, so it always equals GHC.IE & ``|IS``.
* HR state machine:

  ========= =============================================================== =========
  state     action                                                          next
  ========= =============================================================== =========
  IDLE      a GHC write with bit 0 = 1 (byte 0) applies: pulse ``hr_start``  SETTLE
            (ports clear ST, FRE), HR reads 1, the settle counter loads 15
  SETTLE    count down; covers a port that saw ST = 1 for a few cycles and  WAIT at 0
            has not yet raised CR
  WAIT      when every port is stopped (CR = 0, FR = 0) and ``axi_idle``     IDLE
            (registered): pulse ``hr_restore``: every register of every
            bank, the CCC state and HR return to reset
  ========= =============================================================== =========

  ``glb_o.hr`` is a flop that is 1 in SETTLE and WAIT. HR takes at least 17 cycles from the
  write to HR reading 0.

Coalescing (fa_regs_ccc)
------------------------

Pipeline (each stage registered; reset and ``hr_restore`` clear it):

=== =========================================================================================
S1  per port: ``cpl[p]`` masked with EN and CCC_PORTS[p] (32 bits per port)
S2  per port: popcount of each byte (four 4-bit counts)
S3  per port: sum of the four byte counts (6 bits)
S4  sum over the ports (9 bits, a balanced tree of small adders)
S5  ``sum = count + S4``; ``count_evt = CC != 0 && sum >= CC``; the timer: a prescaler down-counter
    loaded with CCC_TICK - 1 (at the timer start and at each tick) counts core cycles; each
    time it reaches 0 (a tick) the millisecond counter decrements; that counter is loaded with
    TV at the first completion while stopped; ``timer_evt`` when it reaches 0 from 1.
    On an event the count and the timer restart; the event flop is set for that cycle.
    Otherwise the count takes ``sum``, saturated at 255: with CC = 0 it keeps counting, so
    that a CC written later at or below the count raises the event in the next cycle, and
    255 compares with any CC like a larger count.
=== =========================================================================================

Events can come in successive cycles: with CC completions counted in each of two cycles
(CC = 1 and completions in back-to-back cycles, or a timeout followed by CC completions in the
next cycle) the event flop is 1 in both. Both set IS[INT], a level, so software sees one
coalescing interrupt. The timer never expires in the cycle after an event, as the event
stops it.

The event sets IS bit INT one cycle later: a completion pulse at ``port_i`` in cycle *t* sets
IS[INT] (and ``irq_o``) in cycle *t* + 7 when it reaches CC. The timer expires TV x
CCC_TICK cycles after the first completion reached S5.

Hazards and ordering
--------------------

* PxCI/PxSACT issue: a software set and a hardware clear of the same bit in one cycle leave
  the bit 1 and report it in ``ci_set``; the consumer sees the clear (through its own
  completion path) and the new issue in the same cycle and must retire before it issues.
* Hardware clears of PxCI/PxSACT and sets of PxIS that arrive together apply together; the
  input flops delay all of them equally, so "clear no later than the status set" holds at the
  registers as it does at ``port_i``.
* GHC.HR drops every software write from the HR write to the restore cycle, so ST cannot be set
  again during the wait; hardware updates keep applying until the restore cycle, in which
  the reset values win.
* The read pre-mux samples the registers in ACC; a hardware update in the same cycle is seen by
  the next read.

Error behaviour
---------------

There are no error responses: reserved and unimplemented addresses read 0 and ignore writes.
Out-of-range values written to fields (PxSCTL.DET values other than 0, 1, 4, PxSCTL.SPD above
3, ICC) are stored (ICC is not) and their meaning is defined by the consumer (doc/oob.rst).

Verification hooks
------------------

Observable without internal probes: every register through AXI4-Lite, ``port_o``, ``glb_o``,
``irq_o``, ``irq_port_o``. Internal signals a unit test may probe: ``u_glb.hr_state_q``
(HR FSM), ``u_ccc.count_q``, ``u_ccc.run_q``, ``u_ccc.ms_q`` (coalescing state),
``u_ccc.evt_q`` (coalescing event). Assertions (SVA, ``ifndef SYNTHESIS``):

* AXI4-Lite front end: ``b_valid`` held until ``b_ready``; ``r_valid`` held with stable data
  until ``r_ready``; never B and R valid together; never AW and AR accepted together;
  ``aw_ready`` equals ``w_ready``; at most one bank selected; never a read and a write access
  in the same ACC cycle.
* Port bank: ``ci_set``/``sact_set`` only inside the slot mask, ``ci_set`` only after a cycle
  with ST = 1, and only for bits that read 1 in the same cycle; PxCI and PxSACT never have
  bits at or above NS; the DEC pulse only with EN and SDE; PxFBS.EN stays 0 while CAP.FBSS
  = 0; ST and FRE are 0 after ``hr_start``.
* Global bank: ``irq_o`` equals GHC.IE & ``|IS``; ``hr_restore`` only in WAIT with every port
  stopped and the AXI manager idle; HR reads 1 after ``hr_start``; no write reaches the banks
  while HR is in progress.
* Coalescing: after an event the count is 0 and the timer stopped; the timer never expires
  in the cycle after an event; an event in the cycle after an event needs CC completions
  counted in that one cycle (no completion counts twice); the prescaler never passes
  ``cycles_per_ms`` - 1; EN = 0 clears the count and the timer.

Not built
---------

See "Not yet built" in doc/registers.rst. The coalescing logic is built but CAP.CCCS reads 0
until it is tested at the top level.
