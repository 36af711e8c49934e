PHY and SATA drive models
=========================

Two bus-functional models stand at the device end of each port: ``fa_phy_model`` (one per
port) plays the PHY and the wire, ``fa_drive_model`` (one per port) plays the drive. Both are
written from the Serial ATA specification (revision 3.x) and from doc/interfaces.rst, not from
the RTL, so that they check the design as an independent implementation. Primitive dwords and
FIS type codes are those of the thesis "Implementing a SATA disk controller on a Virtex5
FPGA", section 2, tables "Primitive Types" and "FIS Types".

Files (list: ``dv/agents/agents_phy_drive.f``, paths relative to the repository root):

============================== =================================================================
file                           content
============================== =================================================================
drive/fa_drive_pkg.sv          package: primitives, FIS types, ATA codes, CRC-32, scrambler,
                               random generator; includes the files below
drive/fa_drive_fis.svh         FIS field structs, builders, parsers, host-to-device framing check
drive/fa_drive_frame.svh       class ``fa_drive_frame``: one frame, its options and its result
drive/fa_drive_media.svh       class ``fa_drive_media``: sparse 512-byte-sector media image
drive/fa_drive_link.svh        class ``fa_drive_link``: device-side link layer
drive/fa_drive_model.sv        module ``fa_drive_model``: transport, ATA device, NCQ, API
phy/fa_phy_model.sv            module ``fa_phy_model``: clock, strobes, OOB, speed, code errors
============================== =================================================================

Connection
----------

The design's PHY pins of one port connect to ``fa_phy_model`` under the names of
doc/interfaces.rst ("PHY pins"); the drive side connects to ``fa_drive_model``:

=================== ============ ===============================================================
signal              direction    meaning
=================== ============ ===============================================================
phy_clk             PHY out      the port's clock; also ``clk`` of the drive model
dev_strobe          PHY to drive one dword slot (same cycles as ``tx_ready``)
dev_link_up         PHY to drive ``phy_ready``
dev_reset           PHY to drive pulse: COMRESET received, power-on or hot plug
dev_rx_valid/data/  PHY to drive host dword of this slot (after ``link_delay`` slots)
charisk
dev_tx_data/charisk drive to PHY drive dword; the PHY takes it in the next slot
=================== ============ ===============================================================

``fa_phy_model`` parameters: ``PORT``, ``SEED``, ``CLK_HALF_PS`` (3333: 3333 and 3334 ps halves
alternate, 150 MHz), ``CLK_OFFSET_PS`` (time of the first edge, so that ports and the core
clock are out of phase) and ``CLK_JITTER_PS`` (each half period varies by up to that many ps).
Plusargs of ``fa_phy_model``, read at time 0: ``+phy_offset_ps=N`` replaces ``CLK_OFFSET_PS``
(N above 100: the top-level testbench's reset falls at 100 ps, before the first edge of any
clock), ``+phy_skew_ps=N`` adds ``N * PORT`` to it; so one build runs the ports at any
phase against the core clock and against each other.
``fa_drive_model`` parameters: ``PORT``, ``SEED``. All randomness comes from seeded xorshift
generators inside the models, so a run repeats exactly for the same parameters.

PHY model
---------

Strobes: ``tx_ready`` and ``rx_valid`` pulse together every cycle at Gen3 (``rate_sel`` = 2),
every second cycle at Gen2 and every fourth at Gen1. The design's dword is taken at the end of
a cycle with ``tx_ready`` = 1; ``rx_data`` is valid in a cycle with ``rx_valid`` = 1. Dwords
travel ``link_delay`` slots each way; ``rx_valid`` stays 0 while ``phy_ready`` is 0.

OOB line and its timing check (Serial ATA revision 3.x, section "OOB signaling", OOB signal
times and gap detection windows). The design's ``tx_comreset`` and ``tx_comwake`` are levels
(doc/interfaces.rst); the model is the PHY that turns them into the line signal and the
device end that measures it, in ``phy_clk`` cycles of 6,667 ps:

1. Host transmitter. While a level is high the line carries bursts of 160 UI_OOB (16 cycles,
   106.7 ns), separated by gaps of 480 UI_OOB (48 cycles, 320 ns) for COMRESET and 160 UI_OOB
   (16 cycles) for COMWAKE. A burst starts when the level rises and after each gap while the
   level is still high; a started burst and the gap after it always complete.
   ``host_gap_pct`` scales the gaps (a faulty line, for rows that need a rejected signal).
2. Device receiver. Each gap between bursts is classified: above 35 ns and below 175 ns a
   COMWAKE gap, above 175 ns and below 525 ns a COMRESET gap, else out of window. Four
   burst/gap pairs of one kind qualify the signal (a qualified COMRESET holds the drive in
   reset); it ends when the line stays idle 175 ns after a qualified COMWAKE, else 525 ns.
   A signal that never qualified, that held an out-of-window gap, or that had fewer than six
   bursts (Serial ATA: six bursts at least) is rejected: no answer, ``oob_reject_count``
   counts it, and it is a model error unless ``oob_expect_reject`` = 1. So every top-level
   row checks the block's COMRESET and COMWAKE lengths (the shipped 480 and 240 link cycles
   give eight bursts each; the bench no longer shortens them).
3. COMRESET ended: the drive is reset (``dev_reset``) and, ``cominit_delay`` cycles later,
   the device sends COMINIT on its line; ``no_answer`` = 1 or no drive gives no answer. The
   COMWAKE after COMINIT (also one that ends while COMINIT is still sent) is answered
   ``comwake_delay`` cycles after it ended by the device's COMWAKE.
4. Device transmitter and host detector: six bursts at the nominal gaps; with ``oob_random``
   six to eight bursts with every gap drawn anywhere inside the detection window (180 to 520
   ns for COMINIT, 40 to 173 ns for COMWAKE) and the answer delays and the ALIGNp burst drawn
   between 0 and twice (half and twice) their knob values. ``rx_cominit`` and ``rx_comwake``
   pulse at the fifth burst (four burst/gap pairs seen, as a host PHY detects).
5. After its COMWAKE the device sends ALIGNp for ``align_cycles`` cycles; then ``phy_ready``
   rises once ``rate_sel`` has been a rate the device accepts (at most ``max_rate`` and not
   in ``refuse_rates``) and unchanged for ``phy_ready_delay`` cycles. A refused rate keeps it
   low (the design times out and steps down). A change of ``rate_sel`` drops ``phy_ready``
   and starts the count again. ``rate_log`` records ``rate_sel`` at each start of
   negotiation (end of the ALIGNp burst), so a test sees the order of the rates tried.
6. Once ``phy_ready`` is up, the drive's link layer sends ALIGNp until it has received
   ``host_align_needed`` ALIGNp from the host, then SYNCp.

``rx_signal_detect`` follows ``present``. Checks: while ``phy_ready`` is up, a transmit dword
with ``tx_charisk`` other than 0000 or 0001, or 0001 without K28.5/K28.3 in byte 0;
``rate_sel`` = 3; ``rate_sel`` above ``rate_limit`` (the PxSCTL.SPD limit a test sets);
``tx_comreset`` and ``tx_comwake`` high together; a rejected host OOB signal (above).

================== ======= ========================================================================
knob               default meaning
================== ======= ========================================================================
present            1       drive attached; 0 = unplug; 0 to 1 = plug in (reset, then COMINIT)
no_answer          0       ignore COMRESET
power_on_cominit   0       send one COMINIT after time 0 without a COMRESET
max_rate           2       highest rate the drive supports (0 Gen1, 1 Gen2, 2 Gen3)
refuse_rates       000     bit r: the drive never locks at rate r
rate_limit         2       a ``rate_sel`` above it is an error
oob_random         0       device OOB signals anywhere inside the windows, delays varied
host_gap_pct       100     scale of the host's OOB gaps on the line, in percent
oob_expect_reject  0       a rejected host OOB signal is counted, not an error
cominit_delay      64      cycles from the end of COMRESET to the device's COMINIT
comwake_delay      64      cycles from the end of the host's COMWAKE to the device's COMWAKE
align_cycles       256     cycles of the device ALIGNp burst
phy_ready_delay    64      cycles of a stable, supported ``rate_sel`` before ``phy_ready``
link_delay         2       dword slots of latency in each direction
code_err_ppm       0       random ``rx_code_err`` per received dword, per million
code_err_in_frame  1       random errors only on payload dwords between SOFp and EOFp
code_err_corrupt   1       a flagged dword also has random bits flipped
quiet              0       errors are printed without ``$error`` (tests of the model itself)
================== ======= ========================================================================

Tasks: ``set_present(p)`` (hot-plug removal and insertion), ``send_cominit()`` (unsolicited
COMINIT: the drive resets and sends COMINIT; the design answers with COMWAKE),
``drop_phy_ready(n)`` (``phy_ready`` low for n cycles, then relock without OOB),
``inject_code_err(n)`` (``rx_code_err`` on the n-th valid receive dword from now),
``wait_ready()``. Counters: ``err_count``, ``comreset_count`` and ``comwake_count`` (host
signals accepted), ``oob_reject_count``, ``host_burst_count``, ``host_bursts_last`` (bursts
of the last host signal that ended), ``cominit_count``, ``ready_count``, ``code_err_count``,
``cycle``; ``rate_log``.

Drive link layer (``u_drive.link``)
-----------------------------------

``fa_drive_link.step()`` runs once per slot. Receive: ALIGNp is removed; CONTp makes every
following data dword a repeat of the primitive before it until the next primitive other than
ALIGNp; payload dwords between SOFp and EOFp are descrambled, the last one is the CRC.
Transmit: state output, then CONTp suppression (a primitive sent twice is followed by CONTp and
scrambled junk from a second LFSR), then ALIGNp insertion (a pair in every ``align_period``
dwords; the state machine does not advance in those slots). HOLDp and HOLDAp sent while the
drive transmits a frame are never CONTp-suppressed, because payload follows them and a receiver
ignores data dwords after CONTp; data the host resumes directly after junk is discarded as junk
(the frame then fails its CRC and the message says so).

Protocol: idle SYNCp (at least one before X_RDYp); X_RDYp/R_RDYp, SOFp, scrambled payload and
CRC, EOFp, WTRMp until R_OKp, R_ERRp or SYNCp; as receiver SYNCp for ``rx_rdy_delay`` slots,
R_RDYp, R_IPp, R_IPp for ``rok_delay`` slots after EOFp, then R_OKp or R_ERRp until SYNCp.
HOLDp from the host is answered with HOLDAp (as transmitter after ``hold_react_dw`` more
payload dwords); collision: when both sides send X_RDYp the drive keeps X_RDYp and counts a
collision (the host must back off); DMATp from the host ends a transmitted frame with CRC and
EOFp (``dmat_honor``); SYNCp from the host ends any frame (escape).

Checks (each raises ``$error`` and counts in ``err_count``): CRC of every received frame,
framing against the FIS type (``fis_check_en``: H2D Register 5 dwords, Data FIS 2 to 2049,
BIST 3, DMA Setup 7; device-to-host and unknown types rejected), frames over 2049 dwords,
payload dwords in states where none may come, unknown primitives, bad ``charisk``, CONTp
without or after a non-repeatable primitive, the host's ALIGNp pairs (even runs, at most
``align_check_max`` dwords apart), more than ``hold_latency_max`` payload dwords after the
drive's HOLDp before HOLDAp, X_RDYp without SYNCp after a frame status, no answer to WTRMp
within ``wtrm_timeout`` slots. A bad frame is answered with R_ERRp.

================== ======= ========================================================================
knob               default meaning
================== ======= ========================================================================
cont_tx_en         1       CONTp suppression on transmit
align_period       256     ALIGNp pair spacing on transmit; 0 = no ALIGNp
align_check_en     1       check the host's ALIGNp
align_check_max    256     most dwords between two host ALIGNp pairs
host_align_needed  1       host ALIGNp to receive after link up before sending SYNCp
rx_rdy_delay       0       SYNCp slots before R_RDYp
rok_delay          0       R_IPp slots between EOFp and R_OKp/R_ERRp
idle_min           1       SYNCp slots in idle before X_RDYp (at least 1)
wtrm_timeout       200000  slots in WTRMp before the drive escapes with SYNCp (an error)
rx_hold_every/len  0/32    receiving: HOLDp for ``len`` slots after every ``every`` payload dwords
rx_hold_rand       0       receiving: chance per payload dword to start HOLDp, per mille
hold_latency_max   20      payload dwords the host may send after the drive's HOLDp
tx_hold_every/len  0/8     sending: HOLDp (no data) for ``len`` slots every ``every`` dwords
tx_hold_rand       0       sending: chance per payload dword, per mille
hold_react_dw      0       sending: payload dwords still sent after the host's HOLDp (<= 20)
dmat_honor         1       end a transmitted frame early on DMATp
rx_dmat_after      0       one shot: DMATp after n payload dwords of the next received Data FIS
rx_escape_after    0       one shot: SYNCp escape after n payload dwords of the next frame
rerr_next          0       answer R_ERRp to the next n good frames
rerr_rand          0       chance to answer R_ERRp to a good frame, per mille
fis_check_en       1       framing check of received frames (0 for pure link tests)
stray_eof_next     0       send EOFp outside a frame in the next n idle slots (link sequence error)
quiet              0       errors printed without ``$error``
================== ======= ========================================================================

Frames: ``send(f)`` queues an ``fa_drive_frame`` (``dw`` = FIS dwords; options
``corrupt_crc``, ``escape_after``); the link fills ``status`` (``FR_OK``, ``FR_RERR``,
``FR_SYNC``, ``FR_ESCAPED``, ``FR_LINK_DOWN``, ``FR_FLUSHED``), ``done``, ``sent_dw`` (FIS
dwords sent; fewer after DMATp), ``dmat_seen``, ``collision``, ``t_start``/``t_end`` (slot
counts). Received frames go to ``rx_q`` with ``dw``, ``crc_ok``, ``fis_ok``, ``aborted``,
``answered_ok``, ``forced_rerr``, ``hold_count``, ``why``. Counters: ``tx_frames``, ``tx_ok``,
``tx_rerr``, ``tx_sync``, ``rx_frames``, ``rx_good``, ``rx_bad``, ``rx_aborted``,
``rx_escaped``, ``collisions``, ``host_holds_tx``, ``host_holds_rx``, ``own_holds_tx``,
``own_holds_rx``, ``dmat_rx``, ``dmat_tx``, ``cont_rx``, ``cont_tx``, ``align_rx``,
``align_tx``, ``link_ups``, ``err_count``, ``now``; ``state`` (``link_state_e``).

Drive device (``u_drive``)
--------------------------

After every device reset (COMRESET, hot plug, SRST through a C = 0 Register FIS) and link up
the drive sends its signature in a D2H Register FIS: status 0x50, error 0x01, and
``signature`` = {LBA high, LBA mid, LBA low, sector count} (0x00000101, a disk). Commands
(H2D Register FIS with C = 1), after ``resp_delay`` slots:

========================= ======================================================================
command                   protocol
========================= ======================================================================
IDENTIFY DEVICE 0xEC      PIO Setup (D = 1, I = 1, status 0x58, E_Status 0x50, 512 bytes), one
                          Data FIS of 512 bytes: 48-bit LBA, queue depth 32, NCQ, Gen1-3,
                          capacity from ``media.capacity``, checksum word 255
READ DMA (EXT) 0xC8/0x25  Data FISes of at most ``data_fis_bytes`` (a FIS cut by DMATp is
                          continued in the next), then D2H status 0x50 with I = 1
WRITE DMA (EXT) 0xCA/0x35 DMA Activate, one host Data FIS (at most 8192 bytes), repeated until
                          the count is reached, then D2H status 0x50
READ/WRITE FPDMA QUEUED   D2H release (status 0x50, I = ``ncq_release_irq``; tag = Count bits
0x60/0x61                 7:3, sectors in Features); later per tag DMA Setup rounds (tag in the
                          buffer id, byte offset = bytes moved so far, count = the round; I =
                          ``ncq_dsetup_irq``; write: A = ``ncq_auto_activate``, else DMA
                          Activate; a DMA Activate before every further Data FIS of the round),
                          the round's data in Data FISes of at most ``data_fis_bytes``, and at
                          the end an SDB FIS (I = ``ncq_sdb_irq``, N while
                          ``ncq_sdb_notify_next``) with the SActive bits of ``ncq_sdb_batch``
                          completions. Rounds: whole command, ``ncq_round_bytes``, random of 4 to
                          ``ncq_round_rand`` bytes, or one Data FIS (``ncq_interleave``); after a
                          round the tag goes to the back of the queue, so rounds of different
                          tags interleave. The next tag: ``ncq_order`` (arrival, newest first,
                          random, LBA elevator: lowest LBA at or above the last position, then
                          wrap)
READ LOG EXT 0x2F         page 10h only: the NCQ error log (tag, status, error, LBA, count; NQ
                          when there is none); reading it ends the NCQ error state
WRITE SECTORS (EXT)       PIO data out: per DRQ block (1 sector; ``multi_sectors`` for WRITE
0x30/0x34, WRITE MULTIPLE MULTIPLE) a PIO Setup (D = 0, I = 1 except the first block, status
(EXT) 0xC5/0x39           0x58, E_Status 0xD0), one host Data FIS of the block; after the last
                          block D2H status 0x50, I = 1; SET MULTIPLE MODE 0xC6 sets the block
PACKET 0xA0               ATAPI: PIO Setup (D = 0, 12 bytes, E_Status 0xD0), the command packet
                          in one host Data FIS; READ(10) of ``atapi_block_bytes`` blocks from the
                          media at block * block_bytes / 512: Features bit 0 = 1 DMA (Data
                          FISes), else PIO (per Data FIS a PIO Setup D = 1, I = 1, at most the
                          byte count limit of LBA mid/high); D2H status 0x50, I = 1, count 03h.
                          Other packets: D2H 0x51 ABRT. The signature knob gives EB140101h
FLUSH CACHE (EXT),        D2H status 0x50
SET FEATURES
others                    D2H status 0x51, error ABRT
========================= ======================================================================

Error behaviour: a Data FIS answered with R_ERRp ends the command with status 0x51, error
ICRC|ABRT (queued: SDB with ERR). A non-data FIS answered with R_ERRp is sent again up to
``tx_retry_max`` times. A queued-command failure sends an SDB with ERR and the completions
gathered so far, aborts every outstanding queued command and refuses new ones (error) until
READ LOG EXT page 10h. A non-queued command received while queued commands are outstanding
is rejected as a drive does: D2H with status 0x51 and ABRT, every queued command dropped, the
error log then reads NQ; it counts in ``nonq_rejects`` and, with ``nonq_reject_err`` (default),
as a protocol error (the host must not send it). ``ncq_fail_tags`` makes chosen tags fail with
``err_status``/``err_error`` when they are served (SDB with ERR). Collision knobs: with
``ncq_sdb_hold`` (``ncq_rel_hold``) set, a completion SDB (the releasing D2H) waits, with
``ncq_sdb_waiting`` (``ncq_rel_waiting``) = 1, until the test clears the knob, and leaves at
the next slot. An unknown FIS is sent on demand with ``send_raw``.

Checks (``$error``, ``err_count``): FIS types other than H2D Register and Data from the host,
a C = 0 FIS that is not an SRST set or clear, a non-queued command while queued commands are
outstanding, a queued command on a tag already outstanding or before the error log was read, a
host Data FIS longer than the remaining count or with another PMP, no Data FIS within
``data_timeout`` slots, a DMA Activate not accepted.

================== ========== =====================================================================
knob               default    meaning
================== ========== =====================================================================
signature          0x00000101 signature FIS contents
sig_irq            0          I bit of the signature FIS
resp_delay         16         slots from command receipt to the first response
data_fis_bytes     8192       payload of each Data FIS sent (multiple of 4)
tx_retry_max       1          resends of a non-data FIS answered with R_ERRp
data_timeout       2000000    slots to wait for a host Data FIS
allow_ctrl_fis     1          accept SRST through C = 0 Register FISes
device_en          1          0: the ATA device is off, frames stay in ``link.rx_q`` (link tests)
err_next_cmd,      0, 0x51,   the next command fails with this status and error; a read first
err_status,        0x04, 0    sends ``err_after_dw`` payload dwords (``set_cmd_error``)
err_error,
err_after_dw
no_answer_next     0          ignore the next n commands completely
corrupt_crc_next,  0, 0       corrupt the CRC of the next n FISes sent (of this type; 0 = any)
corrupt_crc_type
ncq_order          0          0 arrival, 1 newest first, 2 random, 3 LBA elevator
ncq_interleave     0          one Data FIS per DMA Setup round, switching tags
ncq_round_bytes    0          bytes per DMA Setup round (multiple of 4; 0 = the whole command)
ncq_round_rand     0          non-zero: rounds of a random 4 to this many bytes
ncq_auto_activate  0          A bit in the DMA Setup of queued writes
ncq_gather         0          slots to wait for more commands before a data phase
ncq_sdb_batch      1          completions per SDB FIS
ncq_release_irq    0          I bit of the D2H release
ncq_sdb_irq        1          I bit of completion SDBs
ncq_sdb_notify_next 0         the next n completion SDBs carry N = 1
ncq_dsetup_irq     0          I bit of DMA Setup
ncq_max_tags       32         queue depth reported (IDENTIFY word 75); a higher tag is an error
ncq_fail_tags      0          tags that fail when served (SDB with ERR, err_status/err_error)
ncq_sdb_hold,      0          hold the next completion SDB / the next D2H release (collisions)
ncq_rel_hold
nonq_reject_err    1          a rejected non-queued command also counts as an error
multi_sectors      4          DRQ block of WRITE MULTIPLE (SET MULTIPLE MODE sets it)
atapi_block_bytes  2048       logical block of the ATAPI READ(10)
quiet              0          errors printed without ``$error``
================== ========== =====================================================================

Functions and tasks: ``set_hold_rx(every, len, rand_pm)``, ``set_hold_tx(every, len,
rand_pm)``, ``set_cmd_error(status, error, after_dw)``, ``corrupt_next_crc(n, type)``,
``rerr_next_rx(n)``, ``send_raw(fis)`` (queue any FIS, returns its frame), ``errors()`` (device
plus link errors). Media (``u_drive.media``): ``write_dword(lba, i, v)``, ``read_dword(lba,
i)``, ``write_byte``, ``read_byte``, ``fill(lba, count, seed)``, ``read_sectors(lba, count)``,
``default_dword(lba, i)`` (the value of a never-written dword), ``clear()``, ``capacity``,
``reads``/``writes`` (dwords moved by commands). Records: ``last_h2d`` (``h2d_fis_t``) and
``last_h2d_valid``, ``rx_fis_log`` (every accepted FIS, ``log_rx_fis``), counters
``cmd_count``, ``cmd_by_op[256]``, ``ctrl_fis_count``, ``rx_fis_count``, ``rx_data_fis``,
``rx_bad_frames``, ``tx_fis_count``, ``tx_data_fis``, ``tx_fail``, ``sig_count``,
``ncq_cmds``, ``ncq_done``, ``sdb_count``, ``reset_count``, ``err_count``, ``nonq_rejects``,
``ncq_peak`` (most queued commands outstanding at once), ``pio_out_blocks``, ``atapi_cmds``,
``atapi_last_cdb``. Logs the top-level software layer drains every core cycle
(``dv/tb/fa_sw_ncq.svh``): ``tx_fis_log`` (every non-data FIS the host answered with R_OKp, in
order: what the reference model predicts the FIS region and registers from), ``rx_cmd_log``
(commands received in order: the tag of a queued one, 32 for a non-queued one; the order the
command FISes left the host's PHY pins), ``dsetup_log`` (DMA Setup rounds: tag, offset,
count, direction, A), ``ncq_done_log`` (tags in completion order), ``sdb_log`` (SActive field
of every SDB).

A test fails on any model error: the models raise ``$error`` (which stops a Verilator run) and
a test should also check ``u_drive.errors()`` and ``u_phy.err_count`` before it prints PASS.

Link-layer unit testbench
-------------------------

``dv/unit/link/`` tests the design's ``fa_link`` with ``fa_port_cdc`` (transport FIFOs and
clock crossing) against the drive's link layer through the PHY model. File list
``dv/unit/link/link.f``, top module ``fa_link_tb``; parameter ``CFG_SEL`` selects
storage-server (0, default) or boot-drive (1). Build with the test flags of the repository
(``--binary --timing --assert``, random initial state) and ``--timescale 1ns/1ps`` (the models
carry a timescale, the RTL does not). Plusargs: ``+test=<name>``, ``+seed=<n>`` (stimulus),
``+rate=<0..2>`` (tests without a rate in their name), ``+max_cycles=<n>`` (watchdog in core
cycles, default 40,000,000), ``+trace`` (state changes of both link layers).

The testbench is the core side of ``fa_port_cdc``: it writes frames into the transmit FIFO in
entries of random size with random stalls, pops the receive FIFO with random stalls (checking
the entry format: sof entry alone, full data entries, eof with status), takes every transmit
result and counts the link events. A small OOB sequencer drives COMRESET, COMWAKE and
``rate_sel``; the link owns the pins once ``phy_ready`` is up. The drive's ATA device is off
(``device_en`` = 0) and its framing check too (``fis_check_en`` = 0): frames are arbitrary
dwords with a sequence number in dword 0. The scoreboard ``fa_link_sb`` pairs each host frame
result with the drive's record of that frame and each drive frame result with the frame the
core popped, and checks content and status (see the class header). Every test ends with zero
errors from the scoreboard, the drive (including its checks of CRC, ALIGNp spacing and pairs,
CONTp use and HOLDp latency) and the PHY.

=================== ============================================================================
test                what it checks
=================== ============================================================================
link_random_gen3,   random frames of 1 to 2049 dwords both ways at one rate; random drive HOLDp
link_random_gen2,   both ways and 20 dwords of HOLDp reaction; host HOLDp at the receive
link_random_gen1    watermark (core read stalls) and as transmitter (transmit-FIFO underruns);
                    CONTp both ways; X_RDYp collisions; ALIGNp seen; no error events
link_crc            drive frames with a corrupted CRC get R_ERRp and ``crc_err``; drive-forced
                    R_ERRp on host frames is reported as R_ERR; diag_c and diag_h events
link_code_err       ``rx_code_err`` on random payload dwords (with and without corruption):
                    R_ERRp and ``code_err`` on exactly the flagged frames, the others pass;
                    diag_b events
link_dmat           DMATp from the drive part-way through host Data FISes: R_OK with ``dmat``
                    and a prefix of the frame at the drive, 20 of 20
link_escape         SYNCp escape by the drive of its own frames (host closes them as aborted,
                    with the dwords sent) and of host frames (host reports ABORTED); clean
                    frames after
link_collision_hold X_RDYp collisions with the receive FIFO just above the HOLDp watermark, the
                    drive's next frame held at the watermark, 10 of 10 collisions, no overflow
link_reset          design reset with COMRESET in the middle of a drive frame and of a host
                    frame; the link comes up again and 12 frames each way pass
=================== ============================================================================

Known limits
------------

Power management, BIST Activate, ATAPI and port-multiplier addressing (the drive answers every
PMP) are not modelled. The OOB timing is abstract (levels and cycle counts, not burst and gap
lengths). The drive reacts to a primitive in the slot after it arrives, faster than a real
device; ``hold_react_dw``, ``rx_rdy_delay`` and ``rok_delay`` add latency where a test needs
it.
