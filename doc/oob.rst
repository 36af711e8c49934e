OOB and speed control
=====================

``fa_oob`` (rtl/oob, one per port, link domain ``phy_clk``) sequences the out-of-band
signals and the speed negotiation of one port as the host side of the Serial ATA
specification (revision 3.x), section "OOB signaling" and the host Phy initialization state
machine, reduced to the digital PHY interface of doc/interfaces.rst. It reports PxSSTS and
the PxSERR.DIAG OOB events, owns the transmit line until communication is established and then
hands it to the link layer.

Ports
-----

``fa_oob #(CFG)``; ``clk`` is the port's ``phy_clk``, ``rst_n`` its synchronized reset.

====================== === ==================================================================
port                   dir meaning
====================== === ==================================================================
phy_tx_comreset_o      out level: the PHY sends COMRESET bursts
phy_tx_comwake_o       out level: the PHY sends COMWAKE bursts
phy_rate_sel_o[1:0]    out ``fa_rate_e`` rate the PHY locks to
phy_rx_cominit_i       in  pulse: COMINIT detected
phy_rx_comwake_i       in  pulse: COMWAKE detected
phy_rx_signal_detect_i in  level: device attached and signalling
phy_ready_i            in  level: PHY locked at ``phy_rate_sel_o``
sss_i                  in  strap CAP.SSS, quasi-static (synchronized inside)
phy_rx_data_i[31:0]    in  received dword (K character in byte 0)
phy_rx_charisk_i[3:0]  in  K flags of the received dword
phy_rx_valid_i         in  receive strobe
phy_tx_ready_i         in  transmit strobe: the dword on the pins is taken in this cycle
oob_tx_en_o            out the transmit pins carry ``oob_tx_data_o``/``oob_tx_charisk_o``
oob_tx_data_o[31:0]    out D10.2 (``FA_D10_2_DWORD``) or ALIGNp (``FA_PRIM_ALIGN``)
oob_tx_charisk_o[3:0]  out ``FA_DATA_CHARISK`` with D10.2, ``FA_PRIM_CHARISK`` with ALIGNp
phy_rdy_o              out level: Phy communication established (PhyRdy); the link owns the
                           line
link_up_i              in  level from the link layer (reported as ``lsts_o.up``)
lctl_i                 in  ``fa_link_ctl_t`` (PxSCTL.DET/SPD/IPM, PxCMD.SUD, ``reset_tgl``),
                           synchronized
lsts_o                 out ``fa_link_sts_t`` (registered)
evt_o                  out ``fa_link_evt_t`` pulses (registered); OOB bits only, others 0
====================== === ==================================================================

Ports as doc/interfaces.rst lists them, with ``sss_i`` (the CAP.SSS strap).

State machine
-------------

One state register and one shared down-counter (``timer_q``, loaded on entry to a timed state,
wide enough for the largest configured time). "Timeout" means the counter reached 0 in that
state. ``rate_q`` is the rate on ``phy_rate_sel_o``; ``max_rate`` is Gen3 limited by
``lctl_i.spd`` (1 = Gen1, 2 = Gen2, 0 or any other value = Gen3, the CAP.ISS limit).

============ ============================================ =======================================
state        outputs                                      transitions
============ ============================================ =======================================
RESET        (after rst_n only) line D10.2                next cycle: COMRESET
OFFLINE      no bursts, line ALIGNp, DET = 4              DET != 4: COMRESET (LISTEN while the
                                                          listen condition holds)
LISTEN       no bursts, line ALIGNp (staggered spin-up    leaves only through the overrides:
             listen mode)                                 SUD rising edge or DET = 1: COMRESET
COMRESET     ``phy_tx_comreset_o`` = 1, line D10.2        counter (``comreset_cycles``) expired
                                                          and DET != 1: AWAIT_COMINIT
AWAIT_CI     line D10.2                                   COMINIT: COMWAKE; timeout
                                                          (``cominit_timeout``): COMRESET, rate
                                                          back to max_rate
COMWAKE      ``phy_tx_comwake_o`` = 1, line D10.2         counter (``comwake_cycles``) expired:
                                                          AWAIT_CW
AWAIT_CW     line D10.2                                   COMWAKE (also one seen during COMWAKE):
                                                          AWAIT_READY; timeout
                                                          (``comwake_timeout``): COMRESET, rate
                                                          back to max_rate
AWAIT_READY  line D10.2 at ``rate_q``                     ``phy_ready_i``: AWAIT_ALIGN; timeout
                                                          (``rate_timeout``): rate one step down
                                                          (Gen1: back to max_rate) and COMRESET
AWAIT_ALIGN  line D10.2                                   in a cycle with ``phy_tx_ready_i``
                                                          after an ALIGNp was received:
                                                          SEND_ALIGN; ``phy_ready_i`` low:
                                                          AWAIT_READY; timeout (``align_timeout``
                                                          from entry to AWAIT_ALIGN): COMRESET,
                                                          rate back to max_rate
SEND_ALIGN   line ALIGNp                                  in a cycle with ``phy_tx_ready_i`` when
                                                          three non-ALIGN primitives have been
                                                          received back to back (ALIGNp skipped,
                                                          a data dword restarts the count until
                                                          it is complete) and the dword taken
                                                          now makes the number of ALIGNp sent
                                                          even: READY; ``phy_ready_i`` low:
                                                          AWAIT_READY; timeout (same counter as
                                                          AWAIT_ALIGN): COMRESET, rate back to
                                                          max_rate
READY        ``phy_rdy_o`` = 1, ``oob_tx_en_o`` = 0       ``phy_ready_i`` low: ``link_down``,
                                                          AWAIT_READY at the same rate; COMINIT:
                                                          ``cominit``, COMWAKE at max_rate
============ ============================================ =======================================

Overrides, checked before the table in every state, first match wins:

1. ``lctl_i.det`` = 4: OFFLINE (from any state).
2. Listen condition: ``sud`` = 0 and ``lctl_i.det`` = 0: LISTEN (from any state; a link that
   was up goes down with ``diag_n``; software clears PxCMD.ST before it clears SUD). ``sud`` is ``lctl_i.sud`` when
   the synchronized CAP.SSS strap (``sss_i``, through a two-flop cell) is 1 and constant 1
   otherwise, so a block strapped without staggered spin-up never listens.
3. A rising edge of ``sud`` (0 in the previous cycle, 1 now), ``lctl_i.reset_tgl``
   differs from its value in the previous cycle, or ``lctl_i.det`` = 1
   outside COMRESET: COMRESET (counter reloaded, rate back to max_rate). In COMRESET, DET = 1
   keeps the state; leaving needs DET != 1 and the counter expired, so COMRESET lasts at
   least ``comreset_cycles`` and as long as DET = 1. With ``sud`` = 0, DET = 1 still sends
   COMRESET (an explicit request); when DET returns to 0 the listen condition takes the port
   back to LISTEN. A ``reset_tgl`` change (GHC.HR) while the listen condition holds sends
   nothing: after GHC.HR, PxCMD.SUD reads 0 again and the port listens.
4. A COMINIT in COMWAKE, AWAIT_CW, AWAIT_READY, AWAIT_ALIGN or SEND_ALIGN (the device
   restarted): COMWAKE at max_rate. In COMRESET a COMINIT is ignored (the device answers the
   COMRESET after it ends).

RESET lasts four cycles after ``rst_n`` (the strap's synchronizer settles), then goes to
COMRESET, or to LISTEN when the listen condition holds.

Staggered spin-up (AHCI 1.3.1, sections 3.3.7 PxCMD.SUD and 10.10.1): with
the strap ``cap_sss_i`` = 1 (CAP.SSS is HwInit, doc/integration.rst), CAP.SSS reads 1, PxCMD.SUD is RW with reset 0, and every port
starts in LISTEN: no COMRESET leaves the port until software sets PxCMD.SUD (or writes
PxSCTL.DET = 1). In LISTEN a COMINIT from the device sets DIAG.X (PxIS.PCS) and PxSSTS.DET
reads 1 from then on (until the next COMRESET or OFFLINE) or while ``phy_rx_signal_detect_i``
is 1. Setting SUD starts one COMRESET and the normal sequence; clearing SUD with DET = 0
sends nothing and returns to LISTEN. PxCMD.POD: cold presence detection is not offered
(PxCMD.CPD = 0, CAP.SMPS = 0; the PHY interface has no device power control), so POD is
read-only 1, as the AHCI specification requires without cold presence detection.

Speed step-down: ``max_rate`` comes from PxSCTL.SPD (CAP.ISS = Gen3 when SPD = 0). When the
PHY does not lock at ``rate_q`` within ``rate_timeout`` in AWAIT_READY (the PHY refuses the
rate), the next COMRESET runs at one rate lower: Gen3, Gen2, Gen1, then back to
``max_rate``. Every other timeout, a COMINIT while up, and every software reset request
start again at ``max_rate``. A COMINIT during COMWAKE..SEND_ALIGN restarts COMWAKE at
``max_rate``. PxSSTS.SPD reports the rate of READY.

In OFFLINE the line carries ALIGNp: the PHY interface has no electrical-idle control yet
(power-state pins come with the next release), and a continuous ALIGNp stream carries nothing
a device link layer could take for data or a primitive.

The line: ``oob_tx_en_o`` = 1 and ``phy_rdy_o`` = 0 in every state except READY; in READY
``oob_tx_en_o`` = 0 and ``phy_rdy_o`` = 1. State changes that switch the line content or
hand it over (AWAIT_ALIGN to SEND_ALIGN, SEND_ALIGN to READY) happen only in cycles with
``phy_tx_ready_i``, so every dword the PHY takes is whole and the number of ALIGNp sent is
even (the device checks ALIGNp in pairs). The link layer inserts its ALIGNp pairs from the
first cycle of ``phy_rdy_o`` on (doc/link.rst).

Status and events
-----------------

``lsts_o`` (registered):

* ``det``: 4 in OFFLINE; 3 in READY; else 1 with ``phy_rx_signal_detect_i`` or, in
  LISTEN, after a COMINIT received there; else 0.
* ``spd``: ``rate_q`` + 1 in READY, else 0. ``ipm``: 1 in READY, else 0.
* ``present`` = ``phy_rx_signal_detect_i``; ``up`` = ``link_up_i`` (both registered).

``evt_o`` (one-cycle pulses, registered):

* ``link_reset``: a COMRESET starts (entry to COMRESET, including from RESET).
* ``diag_x``: a COMINIT was received (any state but OFFLINE).
* ``cominit``: a COMINIT was received in READY.
* ``diag_w``: a COMWAKE was received (any state but OFFLINE).
* ``diag_n``: ``phy_rdy_o`` changes (both edges).
* ``link_down``: ``phy_ready_i`` fell in READY.
* ``recovered``: READY entered again after a ``link_down`` with no COMRESET, OFFLINE
  or LISTEN in between (sets PxSERR.ERR.M).
* Every other bit of ``fa_link_evt_t`` is 0 (the link layer drives them).

Latency and timing
------------------

The PHY inputs are used directly (they come from PHY flops in the same clock); outputs are
flops. From a ``phy_ready_i`` rise to the line carrying D10.2 at the new rate: the line is
already D10.2. From the first ALIGNp received to ALIGNp on the line: at most one transmit
strobe. At 150 MHz the logic is one 32-bit compare (ALIGNp detection) plus a mux per stage;
the counter is at most 21 bits for the shipped times.

Hazards
-------

* ``lctl_i`` comes from ``fa_bus_sync`` and changes atomically; a ``reset_tgl`` change that
  arrives during COMRESET restarts the COMRESET (one more ``link_reset`` event).
* A device that keeps PhyRdy flapping during AWAIT_ALIGN/SEND_ALIGN returns to AWAIT_READY each
  time; the ``rate_timeout`` then steps the rate down.
* Hot unplug: ``phy_ready_i`` falls (``link_down``, ``diag_n``); without a device the port
  repeats COMRESET every ``comreset_cycles + cominit_timeout`` cycles and reports DET = 0.

Verification hooks
------------------

A unit test sees every output; internal probes: ``state_q`` (``fa_oob_state_e``), ``rate_q``,
``timer_q``. Assertions: ``phy_tx_comreset_o`` and ``phy_tx_comwake_o`` never together;
``phy_rdy_o`` rises only from SEND_ALIGN with the PHY locked and the three non-ALIGN
primitives seen, and only in a cycle after a transmit strobe; ``lsts_o.det`` = 3 only with
the PHY locked in the cycle before; SPD 1 to 3 and IPM 1 exactly while DET = 3, both 0
otherwise; ``phy_rate_sel_o`` never 3; every ``evt_o`` bit outside the OOB set is 0.

Not built
---------

Partial, Slumber and DevSleep (PxSCTL.IPM is passed on but not acted upon), BIST, the
asynchronous signal recovery of the AHCI specification, and an electrically idle line in
OFFLINE (ALIGNp is sent instead, see above).
