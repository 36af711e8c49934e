Common cells
============

rtl/common holds the cells that every unit builds on: synchronizers and clock-domain crossings,
the RAM and clock-gate wrappers, FIFOs, a register slice and a round-robin arbiter. They carry
no project types (nothing from ``fa_pkg``), so they compile first; ``rtl/common/common.f`` lists
them in compile order, one path per line, relative to the repository root.

General rules
-------------

* Names: clocks ``clk`` or ``<x>_clk``, resets ``rst_n`` or ``<x>_rst_n`` (active low,
  asserted asynchronously), other inputs end in ``_i``, outputs in ``_o``. Internal flops end
  in ``_q``, their next values in ``_d``.
* Reset: control state (pointers, counters, valid flags, handshake flops) resets
  asynchronously; data registers and RAM arrays have enables and no reset.
* Parameters are checked at elaboration with ``$error`` in a generate block. slang and Yosys
  stop on it; Verilator stops on it under ``--lint-only -Wall`` but reports it only as a
  warning (USERERROR) when a build uses ``-Wno-fatal``.
* Assertions are concurrent SVA at the end of each cell inside ```ifndef SYNTHESIS``. Checks
  that sample a reset in ``disable iff`` carry a ``SYNCASYNCNET`` waiver (Verilator reports a
  reset used both as asynchronous reset and in a clocked check).
* Clock-domain crossings: only ``fa_sync_2ff`` flops sample a signal of another domain, except
  the held data registers of ``fa_event_sync`` and ``fa_bus_sync``, which the destination reads
  only after a synchronized request shows them stable, and the RAM of ``fa_async_fifo``, which
  the read side reads only after the synchronized write pointer has passed the word. For
  timing, the paths into the first synchronizer flop and from these held registers need a
  maximum-delay constraint of one destination clock period (with the gray pointers' skew kept
  within one source period); they are not ordinary single-cycle paths.
* Simulation with random initial state (Verilator ``--x-initial unique``): an asynchronous
  reset acts only on a change of the reset net or at a clock edge. A testbench makes every
  reset fall after time 0 (for example high at time 0, low at time 1) so that flops are reset
  before the first clock edge; the RAM wrappers have no reset and check their inputs from the
  first edge.

fa_sync_2ff
-----------

Two-flop synchronizer for levels and gray-coded vectors.

* Parameters: ``WIDTH`` (>= 1, default 1), ``RESET_VALUE`` (``logic [WIDTH-1:0]``, default 0).
* Ports: ``clk``, ``rst_n`` (destination domain); ``d_i[WIDTH]`` from the source domain;
  ``q_o[WIDTH]``.
* Latency: ``q_o`` follows ``d_i`` after two ``clk`` edges, three when the first flop resolves
  late.
* Use: each bit is synchronized on its own. A vector must change at most one bit between two
  destination edges (a gray code) or be quasi-static; general vectors go through
  ``fa_bus_sync``. ``d_i`` must come straight from a flop of the source domain.
* Reset: both flops take ``RESET_VALUE`` while ``rst_n`` is low.
* SVA: in the model ``q_o`` equals ``d_i`` of two edges before.

fa_rst_sync
-----------

Reset synchronizer: asynchronous assertion, synchronous release.

* Ports: ``clk``; ``arst_n_i`` (asynchronous reset in); ``rst_n_o`` (reset out).
* Latency: ``rst_n_o`` falls with ``arst_n_i`` without a clock; it rises on the second ``clk``
  edge at which ``arst_n_i`` is high.
* SVA: a reset seen at an edge holds the output in reset at the next edge; the output is
  released only after two edges with the input high.

fa_pulse_sync
-------------

Toggle-based single-pulse crossing.

* Ports: source ``src_clk``, ``src_rst_n``, ``src_pulse_i``, ``src_busy_o``; destination
  ``dst_clk``, ``dst_rst_n``, ``dst_pulse_o``.
* Function: an accepted source pulse flips a toggle flop; its change, synchronized by
  ``fa_sync_2ff``, gives one ``dst_pulse_o`` of one destination cycle. The destination toggle
  returns as an acknowledge.
* Handshake: ``src_busy_o`` is high from the cycle after an accepted pulse until the
  acknowledge is back. A pulse while ``src_busy_o`` is high is dropped and is a protocol error.
  Sources that may pulse faster use ``fa_event_sync``.
* Latency: ``dst_pulse_o`` two to three destination edges after the pulse; ``src_busy_o``
  falls about three destination plus two source edges later.
* Reset: each side on its own reset; both are asserted together, otherwise a pulse can be
  lost or appear.
* SVA: no source pulse while busy; destination pulses last one cycle.

fa_event_sync
-------------

Lossless multi-bit event crossing.

* Parameters: ``WIDTH`` (>= 1, default 1).
* Ports: source ``src_clk``, ``src_rst_n``, ``src_event_i[WIDTH]``; destination ``dst_clk``,
  ``dst_rst_n``, ``dst_event_o[WIDTH]``.
* Function: the source ORs incoming event bits into an accumulator. With no transfer in flight
  and an event pending, the pending bits move into a transfer register and a request toggle
  flips (two-phase request and acknowledge, both through ``fa_sync_2ff``). The destination
  takes the transfer register and shows it on ``dst_event_o`` for one cycle. Events arriving
  during a transfer wait for the next one. No event is lost; several events of one bit before
  their transfer starts merge into one destination pulse.
* Latency: three to four destination edges for an event on an idle cell; back-to-back
  transfers take one round trip each (about three destination plus three source edges).
* Handshake: none towards the user; ``src_event_i`` may be high in every cycle.
* Reset: each side on its own reset; both are asserted together, otherwise a transfer can be
  duplicated or lost.
* SVA: a transfer in flight carries at least one event; the transfer register is stable while
  in flight; destination pulses last one cycle.

fa_bus_sync
-----------

Handshake crossing for a quasi-static bus.

* Parameters: ``WIDTH`` (>= 1, default 1), ``RESET_VALUE`` (default 0).
* Ports: source ``src_clk``, ``src_rst_n``, ``src_data_i[WIDTH]``; destination ``dst_clk``,
  ``dst_rst_n``, ``dst_data_o[WIDTH]``, ``dst_update_o``.
* Function: four-phase handshake (request up, acknowledge up, request down, acknowledge down),
  repeated for ever. Each round samples ``src_data_i`` into a hold register; the destination
  copies it into the registered ``dst_data_o``, all bits on one edge. A value held at
  ``src_data_i`` for one full round arrives intact; shorter values may be skipped, never torn.
* Latency: a sample reaches ``dst_data_o`` three to four destination edges after it is taken;
  a round takes about six destination plus six source edges.
* Handshake: ``dst_update_o`` is high for one destination cycle, the first cycle in which
  ``dst_data_o`` shows a value different from the one before.
* Reset: ``dst_data_o`` resets to ``RESET_VALUE``. The four-phase handshake recovers when one
  side is reset alone.
* SVA: the hold register is stable while the request is high; ``dst_update_o`` marks exactly
  the cycles in which ``dst_data_o`` changes.

RAM wrappers
------------

``fa_ram_1p``, ``fa_ram_1r1w`` and ``fa_ram_1r1w_2clk`` are the only places where arrays are
declared. ``DEPTH`` >= 2, any value, address width ``$clog2(DEPTH)``; no reset.

* ``fa_ram_1p #(WIDTH, DEPTH)``: ``clk``, ``en_i``, ``we_i``, ``addr_i``, ``wdata_i``,
  ``rdata_o``. With ``en_i``, ``we_i`` writes, otherwise reads. Read data one edge later;
  ``rdata_o`` holds until the next access and is undefined (X in simulation) after a write.
* ``fa_ram_1r1w #(WIDTH, DEPTH)``: ``clk``; write ``we_i``, ``waddr_i``, ``wdata_i``; read
  ``re_i``, ``raddr_i``, ``rdata_o``. Read data one edge after ``re_i`` and held until the next
  read; a write is visible to reads from the next cycle. Reading the word being written in the
  same cycle is undefined (X in the behavioural model) and fails an assertion: callers never do
  it.
* ``fa_ram_1r1w_2clk #(WIDTH, DEPTH)``: write port on ``wclk``, read port on ``rclk``; read
  data one ``rclk`` edge after ``re_i``, held until the next read. A read racing a write to the
  same word is undefined; callers order them through synchronized pointers.
* SVA: addresses below ``DEPTH`` (checked where ``DEPTH`` is not a power of two); no read of
  the word being written (``fa_ram_1r1w``); with macros, at most one depth bank enabled per
  port and cycle.

Technology mapping
~~~~~~~~~~~~~~~~~~

Without ``FA_RAM_MACROS`` every wrapper is a behavioural array (simulation, lint, Yosys
elaboration, formal proofs). The layout flow defines ``FA_RAM_MACROS``: an array of more than
4,096 bits, the largest that the flow builds from flops, is then tiled onto ASAP7 macros, and
smaller arrays stay behavioural. This is the one point where arrays map to macros.

* Macros. ``fa_ram_1r1w_2clk`` uses the fakeregfile macros ``fakeregfile_32x46``,
  ``fakeregfile_64x64`` and ``fakeregfile_128x64`` (one write port on ``wclk`` with a per-bit
  write mask, one read port on ``rclk``); ``fa_ram_1r1w`` goes through ``fa_ram_1r1w_2clk``
  with both clocks on ``clk``. ``fa_ram_1p`` uses the one-port fakeram7 macros
  ``fakeram7_64x21``, ``_64x25``, ``_64x28``, ``_64x256``, ``_128x64``, ``_256x32``,
  ``_256x34``, ``_256x256`` and ``_2048x39`` (no write mask).
* Choice of macro: among the macros of the wrapper's kind, the one whose tiles cover the least
  placement area, ``slices x banks x (LEF width + 4 um) x (LEF height + 4 um)`` (the flow's
  2 um macro halo on each side), among those that need at most eight depth banks. When none
  does, elaboration stops with ``no macro mapping for a <DEPTH> x <WIDTH> array``. The rule is
  one constant function, ``fa_ram_pkg::fa_ram_pick_macro``, called by both tiling wrappers at
  elaboration; ``fa_ram_pkg`` (rtl/common) also holds the two macro tables
  (``FA_RAM_FAKERAM7`` for ``fa_ram_1p``, ``FA_RAM_REGFILE`` for ``fa_ram_1r1w_2clk``: words,
  bits and LEF size of each macro, in the order of the wrapper's instance case), the 4,096-bit
  limit, the bank limit and the halo. A wrapper refers to the package only under
  ``FA_RAM_MACROS``.
* Tiling: ``ceil(WIDTH / macro width)`` width slices side by side, the last one padded (its
  padding bits are written as zero and never read); ``ceil(DEPTH / macro depth)`` depth banks,
  selected by the address bits above the macro's address. Only the addressed bank gets the
  write or read enable. The write mask is tied high (every bit written); the model takes a high
  mask bit as "write this bit", as the Liberty view only names the pin.
* Read path: the macros read synchronously (the Liberty views time the read data from the read
  clock's rising edge, 218 ps clock to output), so the latency stays one edge. The bank of a
  read is registered with it and selects the bank outputs in the next cycle. The Liberty views
  describe no output that holds between reads, so the wrapper does not rely on one: a read flag
  and a hold register of ``WIDTH`` bits keep the read word, and ``rdata_o`` is the bank mux in
  the cycle after a read and the hold register after that. The path to the user is the macro's
  clock to output, an up to 8:1 bank mux and a 2:1 mux. The read flag has no reset (the
  wrappers have none): before the first read it chooses between two undefined words.
* Hazards with macros: ``fa_ram_1r1w`` reading the word written in the same cycle returns the
  old word in the model (still undefined, and still flagged by the assertion); ``fa_ram_1p``
  after a write gives X in simulation, as the behavioural model does.
* Shapes over 4,096 bits in the shipped configurations:

  =============== ================================ ========= ==================================
  configuration   array                            shape     macros
  =============== ================================ ========= ==================================
  boot-drive      AXI read reorder buffer          128 x 66  2 fakeregfile_128x64 (2 slices)
  boot-drive      receive FIFO, per port           64 x 73   2 fakeregfile_64x64 (2 slices)
  boot-drive      transmit FIFO, per port          64 x 69   2 fakeregfile_64x64 (2 slices)
  storage-server  AXI read reorder buffer          512 x 130 12 fakeregfile_128x64 (3 x 4 banks)
  storage-server  receive FIFO, per port           512 x 137 12 fakeregfile_128x64 (3 x 4 banks)
  storage-server  transmit FIFO, per port          128 x 133 3 fakeregfile_128x64 (3 slices)
  =============== ================================ ========= ==================================

  In all, 10 macros in the boot-drive top (2 + 4 per port) and 132 in the storage-server top
  (12 + 15 per port). The flow lists the LEF and Liberty files of the macros in use.
* Simulation models: ``rtl/common/asap7`` holds one module per macro, named as the macro and
  with its LEF and Liberty pins, so that a gate-level netlist binds to it; the behaviour sits in
  ``fa_asap7_regfile_model`` and ``fa_asap7_fakeram_model``: read data one edge after a read,
  unknown after every edge without a read (and, for fakeram, after a write), the whole array
  unknown on an unknown write enable or write address (4-state simulators). The file list
  ``rtl/common/asap7/asap7_models.f`` is not part of ``rtl/fa_rtl.f``: synthesis takes the
  macros from their Liberty views as black boxes, and a simulation with ``FA_RAM_MACROS`` adds
  the list. The models run in Verilator and Icarus.
* Tests (``dv/unit/ram``, rows ``ram_1r1w_macro_*``, ``ram_2clk_macro_*``, ``ram_1p_macro_*``):
  random reads and writes against a reference array at the six shapes above and at shapes that
  reach the other macros, three banks and depths that are not a power of two; the tiling of
  each shape is checked against the rule above, computed by the bench on its own. The
  asynchronous FIFO bench also runs on the macro-mapped 64 x 73 RAM. The three benches share
  ``fa_ram_tb_pkg`` (random streams, reference array, the expected tiling and its check, the
  per-bank read coverage check) and ``fa_ram_tb_clk`` (clock with a period that may change
  between edges, and the cycle watchdog).

fa_clk_gate
-----------

Latch-based integrated clock gate model.

* Ports: ``clk``, ``en_i``, ``test_en_i`` (scan: forces the clock on), ``gclk_o``.
* Function: ``en_i | test_en_i`` passes a latch that is transparent while ``clk`` is low;
  ``gclk_o = clk & latched enable``. The latch is intended (the only latch in the design) and
  keeps an enable change during the high phase from cutting or stretching a pulse.
* Latency: the enable takes effect from the next rising edge; it is timed like a flop input.
* SVA: during each high phase ``gclk_o`` follows the enable present at the rising edge.

fa_async_fifo
-------------

Gray-code asynchronous FIFO with a first-word-fall-through read side.

* Parameters: ``WIDTH`` (>= 1), ``DEPTH`` (a power of two, >= 4).
* Ports: write side ``wr_clk``, ``wr_rst_n``, ``wr_valid_i``, ``wr_ready_o``, ``wr_data_i``,
  ``wr_free_o[$clog2(DEPTH):0]``; read side ``rd_clk``, ``rd_rst_n``, ``rd_valid_o``,
  ``rd_ready_i``, ``rd_data_o``, ``rd_count_o[$clog2(DEPTH):0]``.
* Structure: binary pointers with a wrap bit address an ``fa_ram_1r1w_2clk`` of ``DEPTH``
  words; their gray codes cross through ``fa_sync_2ff``. The read side keeps up to two words
  ahead: the RAM output stage and an output register, so ``rd_data_o`` is a register. Capacity
  is ``DEPTH`` words in the RAM plus up to two prefetched.
* Handshakes: valid/ready; a word moves when both are high. ``rd_valid_o`` and ``rd_data_o``
  hold until ``rd_ready_i``. ``wr_ready_o`` is low when the RAM is full against the
  synchronized read pointer. The read side pops one word per ``rd_clk`` cycle at full rate.
  There is a combinational path from ``rd_ready_i`` to the RAM read enable and the read
  pointer; ``wr_ready_o`` depends on flops only.
* ``wr_free_o`` (registered): words that can be written from now on, already less every push
  up to the previous cycle; a lower bound from the synchronized read pointer. A non-zero value
  implies ``wr_ready_o``.
* ``rd_count_o`` (registered): words that can be popped from now on, the one on ``rd_data_o``
  included, already less every pop up to the previous cycle; a lower bound. ``rd_count_o`` = k
  guarantees k pops in k consecutive cycles with ``rd_valid_o`` high throughout. It counts the
  RAM words only while both prefetch stages are full (otherwise 0 or 1), and a word newly
  visible from the write side one cycle after the read logic sees it.
* Latency: a written word is on ``rd_valid_o`` four to five ``rd_clk`` edges after the write
  edge; freed RAM space (a RAM read, which may come before the pop) returns to ``wr_free_o``
  three to four ``wr_clk`` edges later.
* Throughput: one word per cycle of the slower clock once ``DEPTH`` covers the pointer round
  trip. In simulation with equal clocks, ``DEPTH`` 8 sustained one word per cycle and
  ``DEPTH`` 4 about two words in three cycles.
* Reset: each side resets its pointers, flags and status with its own reset. Both resets are
  asserted together, at power-up and whenever either side is reset (a port reset resets both);
  a reset of one side alone corrupts the pointers. The RAM is not reset.
* SVA: no push when full and no RAM read when empty (against the synchronized pointers and,
  in simulation, against the other side's true pointer); each gray pointer changes at most one
  bit per cycle and matches its binary pointer; ``rd_valid_o`` and ``rd_data_o`` stable while
  ``rd_valid_o && !rd_ready_i``; ``wr_free_o`` within the true free space and non-zero only
  with ``wr_ready_o``; ``rd_count_o`` non-zero only with ``rd_valid_o``, and at least 2 means a
  pop is followed by another valid word.

fa_sync_fifo
------------

Synchronous first-word-fall-through FIFO.

* Parameters: ``WIDTH`` (>= 1), ``DEPTH`` (>= 2, any value), ``USE_RAM`` (default 0).
* Ports: ``clk``, ``rst_n``, ``flush_i``; input ``in_valid_i``, ``in_ready_o``, ``in_data_i``;
  output ``out_valid_o``, ``out_ready_i``, ``out_data_o``; ``count_o[$clog2(DEPTH):0]``.
* Storage: ``USE_RAM`` = 0 keeps the words in flops and ``out_data_o`` is a mux of them at the
  read pointer. ``USE_RAM`` = 1 keeps them in ``fa_ram_1r1w`` behind a RAM read stage and an
  output register; a push into an empty FIFO goes straight to the output register. The RAM
  never reads and writes one address in the same cycle.
* Handshakes: valid/ready; push and pop in the same cycle, every cycle. ``in_ready_o`` is
  ``count_o < DEPTH`` (no path from ``out_ready_i``); ``out_valid_o`` and ``out_data_o`` hold
  until ``out_ready_i``.
* Latency: a push into an empty FIFO is at the output in the next cycle. With ``USE_RAM`` a
  word that went through the RAM reaches the output two cycles after its push at the earliest,
  and ``out_valid_o`` can be low for a cycle while the read stage refills although
  ``count_o`` is non-zero; the steady-state rate stays one word per cycle. The flop version
  has ``out_valid_o`` = (``count_o`` != 0).
* ``count_o``: words held, exact and registered (with ``USE_RAM`` including the words in the
  read stage and the output register).
* ``flush_i`` empties the FIFO in one cycle. A word popped in the flush cycle is delivered; a
  word pushed in the flush cycle is dropped.
* Reset: pointers, counters and flags reset; the storage does not.
* SVA: no push when full, no pop when empty, count within ``DEPTH`` and following every push,
  pop and flush; output stable while not taken (unless flushed); with ``USE_RAM`` the count is
  split exactly between RAM, read stage and output register.

fa_reg_slice
------------

Full-throughput register slice (two-entry skid buffer).

* Parameters: ``T`` (type, default ``logic``).
* Ports: ``clk``, ``rst_n``; input ``in_valid_i``, ``in_ready_o``, ``in_data_i`` (``T``);
  output ``out_valid_o``, ``out_ready_i``, ``out_data_o`` (``T``).
* Function: ``out_valid_o``/``out_data_o`` come from an output register and ``in_ready_o``
  from a flop (``!`` skid full), so no combinational path crosses the slice. A word arriving
  while the output register is full and not taken goes into the skid register. One word per
  cycle passes at full rate; latency one cycle.
* Reset: valid flags reset; data registers do not.
* SVA: output stable while not taken; the skid register is used only behind a full output
  register.

fa_rr_arb
---------

Round-robin arbiter with a combinational one-hot grant.

* Parameters: ``N`` (>= 1).
* Ports: ``clk``, ``rst_n``, ``req_i[N]``, ``gnt_o[N]``, ``accept_i``.
* Function: ``gnt_o`` selects the first requester at or after the priority pointer, wrapping
  around; zero when ``req_i`` is zero. When ``accept_i`` is high with a grant, the pointer moves
  to just after the granted requester. The pointer is a thermometer mask; the grant is the
  first masked request, or the first request when no masked one exists.
* Fairness: a requester that keeps requesting is granted after at most ``N - 1`` accepted
  grants to others.
* Reset: the pointer starts at requester 0.
* SVA: ``gnt_o`` one-hot or zero, a subset of ``req_i``, non-zero whenever ``req_i`` is; the
  ``N - 1`` bound (simulation-only wait counters).

Formal proofs
-------------

dv/formal/common holds SymbiYosys jobs with small property modules (immediate assertions, as
Yosys takes them) and an independent reference for each cell. Each job is run from that folder
as ``sby -f --prefix <build folder>/<job> <job>.sby`` and runs every task of the file (unbounded
proofs by PDR with ABC, plus cover tasks with smtbmc and Bitwuzla that show the interesting
states are reachable). PDR replaced k-induction with smtbmc for these three jobs: the same
properties, proven in about 160 s of CPU in all instead of about 1,300 s (sby's process
times, ``make formal``, on a loaded host).

* ``rr_arb.sby`` (``N`` 4 and 5): grant one-hot or zero, subset of the requests, non-zero with
  a request, equal to a reference arbiter (pointer index and cyclic search); a requester that
  keeps requesting waits for at most ``N - 1`` accepted grants (cover: the bound is reached).
* ``sync_fifo.sby`` (flops at ``DEPTH`` 4 and 3, RAM at ``DEPTH`` 4): count against a reference
  count, ``in_ready_o`` and ``out_valid_o`` against it, no overflow or underflow, and order and
  data of two consecutive tracked words through flushes and resets (cover: a full FIFO, the
  tracked pair leaving).
* ``async_fifo.sby`` (``DEPTH`` 4 and 8): the pointer logic with both clocks modelled by
  enables. ``multiclock`` is off; ``fa_clock_enable.tcl`` gives every flop of the write domain
  the enable ``wr_en_i`` and every flop of the read domain ``rd_en_i``, so each solver step is
  an edge of either clock, both or none. Resets are asserted together with both clocks running.
  Proven: gray and binary pointers agree, each gray pointer changes at most one bit per step,
  the synchronized pointers and the synchronizer stages lag the true pointers, no push when full
  and no RAM read when empty against the true pointers, ``wr_free_o`` and ``rd_count_o`` are
  lower bounds, and the read outputs hold while not taken (cover: full with both read stages
  loaded). Metastability is not modelled.

The grant, count, flag, overflow, gray-code and bound properties also exist as the concurrent
SVA listed above and run in every Verilator simulation with assertions on. The tracked-word
order has no SVA counterpart in the cell; in simulation it is a testbench scoreboard's check.
