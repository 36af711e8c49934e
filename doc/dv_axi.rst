AXI verification models
=======================

The testbench talks to the block's host side through four modules in ``dv/agents/axi/``
(file list ``dv/agents/agents_axi.f``): an AXI4 memory model, an AXI4 passive monitor and
protocol checker, an AXI4-Lite driver and an interrupt monitor. They are plain SystemVerilog
modules for Verilator 5 (``--timing``); knobs are module variables or setter functions, set
through hierarchical references from the test at any time.

Conventions shared by all four:

* Cycle numbers count rising edges of ``clk`` from time 0, reset included. The edge that
  samples an event gives its number, so numbers from different models compare directly.
* A check that fails calls ``$error`` when the model's ``stop_on_error`` knob is 1 (the
  default; Verilator then stops the run with a non-zero exit). With the knob at 0 the model
  prints the message and counts it in ``err_count``, which the test must check itself. Tests
  of the checks themselves use that mode.
* Each model draws its random choices from a private xorshift32 generator (``set_seed()``), so
  that a run depends only on the seeds and the design, not on other ``$urandom`` callers.

fa_axi_mem: AXI4 memory model
-----------------------------

Parameters ``ADDR_W`` (64), ``DATA_W`` (128; 64 for boot-drive), ``ID_W`` (6),
``MAX_BURST_BYTES`` (256). Ports are the AMBA AXI4 signal names with an ``s_`` prefix:
``s_aw{id,addr,len,size,burst,cache,prot,qos,valid,ready}``, ``s_w{data,strb,last,valid,
ready}``, ``s_b{id,resp,valid,ready}``, ``s_ar{...}`` as AW, ``s_r{id,data,resp,last,valid,
ready}``, plus ``clk`` and ``rst_n``. No AxLOCK, AxREGION or user signals.

Behaviour:

* Sparse byte memory (associative array). Unwritten bytes read 0, or an address hash when
  ``uninit_pattern`` is 1.
* Latency drawn per transaction in ``[lat_min, lat_max]`` cycles, from the AR or AW handshake
  to the first R beat or to the B handshake. A B never comes before the cycle after the WLAST
  beat. ``set_latency(200, 200)`` gives the fixed latency of the performance tests.
* AWREADY, WREADY and ARREADY are high in each cycle with a probability of
  ``aw_ready_pct``, ``w_ready_pct``, ``ar_ready_pct`` percent.
* ``aw_after_w`` (default 0; ``set_aw_after_w(1)`` or the plusarg ``+axi_aw_after_w``):
  AWREADY is also held low until the first W beat of the next write has been accepted, as
  the AMBA AXI4 specification allows a subordinate to do (write transaction dependencies). A
  manager that waits for AWREADY before it drives WVALID hangs against it. The random draw
  for AWREADY is made in every cycle either way, so the knob does not shift the model's
  random sequence.
* ``rd_reorder``: R bursts of different IDs may start in any order once ready; otherwise R
  follows AR order strictly. ``rd_interleave``: with reordering, each beat may come from any
  ready burst, so beats of different IDs interleave. ``wr_reorder``: B responses of different
  IDs in any order. Within one ID, order is always kept.
* Error windows (``add_err_window(base, size, resp, kind)``, kind 1 reads, 2 writes, 3 both):
  a burst touching any byte of a window gets ``resp`` (SLVERR 2 or DECERR 3) on every R beat
  or on its B. An erroring read still returns all beats (data from memory); an erroring write
  consumes its data and leaves memory unchanged. ``clear_err_windows()``.
* ``half_tput``: 1 moves at most one data beat, R or W, every second cycle overall (R and W
  alternate when both wait); 2 does so per channel (``set_half_tput(mode)``).
* Hold windows: ``add_b_hold_window(base, size)`` holds back the B response of every write
  to the window, ``add_r_hold_window(base, size)`` the R beats of every read from it (a
  burst already on R finishes first), until ``clear_b_hold_windows()`` /
  ``clear_r_hold_windows()``. Responses of other addresses pass the held ones, whatever
  ``rd_reorder`` and ``wr_reorder`` say (in order among themselves without reordering). The
  QoS tests use them to make one port, or all but one, keep the IDs they hold.
* An R beat once valid is held until RREADY and a B until BREADY, so the model also works with
  a manager that applies backpressure. W beats may come before their AW; they are buffered and
  matched in AW order. Read data is taken from memory when a beat is presented.
* Reset: at the first rising edge with ``rst_n`` low (or after a shorter pulse) every open
  transaction is dropped; memory contents, knobs and statistics stay.

Backdoor (little-endian for multi-byte values; byte queues are ``bit [7:0] q[$]``):
``bd_write_byte``, ``bd_read_byte``, ``bd_written``, ``bd_write(addr, bytes)``, ``bd_read(addr,
len)`` (returns a byte queue), ``bd_write32``/``bd_read32``, ``bd_write64``/``bd_read64``,
``bd_fill(addr, len, value)``, ``bd_fill_random(addr, len, seed)``, ``bd_compare(addr,
expected)`` (returns the number of mismatching bytes and prints the first few), ``bd_clear()``.

Statistics (cleared by ``stats_clear()``): ``st_cycles`` (cycles out of reset),
``st_r_beats``, ``st_w_beats``, ``st_cyc_beats[n]`` (cycles with n = 0, 1, 2 data beats),
``st_r_bytes_id[id]``, ``st_w_bytes_id[id]``, ``st_r_bytes_qos[qos]``,
``st_w_bytes_qos[qos]`` (bytes on addressed lanes for reads, on strobed lanes for writes), and
per statistics window (``add_stat_window(base, size)`` returns its index)
``stats_win_bytes(index, is_write)``, to measure per-port shares when each port's buffers
lie in their own window.

Protocol checks are those of the embedded monitor ``u_mon`` (next section);
``set_checks(unique_id, ready_high)`` sets its two optional checks.

fa_axi_mon: AXI4 monitor and protocol checker
---------------------------------------------

Same parameters; inputs are the AXI4 signals without prefix. It samples every channel at the
rising edge and checks:

* valid held until ready with a stable payload, on all five channels (concurrent assertions);
* INCR bursts only; AxSIZE equal to the bus width; ``(AxLEN + 1) * DATA_W / 8`` at most
  ``MAX_BURST_BYTES`` (the burst's beats times the bus width, so a 256-byte transfer from an
  address that is not beat-aligned must be split); no burst crossing a 4 KB boundary;
* WLAST on the last beat exactly; WSTRB zero on the lanes below the start address of the first
  beat (the only unaddressed lanes of a full-width INCR burst);
* RLAST on the last beat exactly; no R beat or B response without a matching open transaction
  (a B before the burst's last W beat counts as such);
* ``chk_unique_id`` (default 1): no AR while a read with the same ID is open, no AW while a
  write with the same ID is open (reads and writes are separate ID spaces);
* ``chk_ready_high`` (default 1): RREADY high whenever RVALID is, BREADY whenever BVALID is.

Counters: ``n_aw``, ``n_w``, ``n_b``, ``n_b_err``, ``n_ar``, ``n_r``, ``n_r_last``,
``n_r_err``. ``open_reads()`` and ``open_writes()`` count open transactions (a write is open
from its AW, or from its first W beat when W leads, to its B). ``check_idle()`` returns 1 when
nothing is open and otherwise lists every open transaction and returns 0; ``assert_idle()``
reports a protocol error in that case. Tests call one of them at the end, and after a stop or
reset of the design that must leave no transaction open.

AxQOS windows: ``add_qos_window(base, size, qos)``: every AR or AW whose address lies in the
window must carry that AxQOS (a protocol error otherwise); ``qos_checked`` counts the bursts
compared; ``clear_qos_windows()``. Byte windows: ``add_byte_window(base, size)`` returns an
index; ``byte_win_rd[index]`` and ``byte_win_wr[index]`` add ``(AxLEN + 1) * DATA_W / 8`` at
each AR and AW handshake whose address lies in the window, which is what the manager was
granted (the QoS tests' share and rate figures). ``open_in_range(base, size)`` counts the
open transactions of an address range (the per-port stop check).

Transaction log ``log_q`` (knobs ``log_en``, ``log_max``; ``clear_log()``): one record per
completed transaction with ``is_write``, ``id``, ``addr``, ``len``, ``qos``, ``cache``,
``prot``, ``resp`` (the worst response seen), and the cycles ``addr_cyc`` (address handshake),
``data_cyc`` (first data beat) and ``last_cyc`` (B, or last R beat). Latency tests read memory
round trips from it. Reset forgets open transactions; counters and log stay.

fa_axil_driver: AXI4-Lite driver
--------------------------------

Parameter ``ADDR_W`` (16). Ports are the AXI4-Lite manager signals with an ``m_`` prefix
(``m_aw{addr,prot,valid,ready}``, ``m_w{data,strb,valid,ready}``, ``m_b{resp,valid,ready}``,
``m_ar{addr,prot,valid,ready}``, ``m_r{data,resp,valid,ready}``), 32-bit data.

Tasks (one transaction at a time; concurrent callers queue on a lock; each transaction starts
on the cycle after the call):

* ``write(addr, data, strb = 4'hf)``, ``read(addr, data)``: expect OKAY.
* ``read_check(addr, expected, mask = 32'hffff_ffff)``: reads and compares under the mask.
* ``write_resp(addr, data, strb, resp)``, ``read_resp(addr, data, resp)``: expect ``resp``.
* ``idle(n)``: waits n cycles.

Knobs: ``max_delay`` (AWVALID and WVALID each rise after an independent random 0..max_delay
cycles, BREADY and RREADY after another; 0 gives back-to-back channels), ``timeout_cyc``
(a handshake waiting longer is an error), ``prot`` (AxPROT), ``stop_on_error``,
``set_seed()``. Results: ``last_aw_cyc``, ``last_w_cyc`` (the W handshake of the last write,
the start of the PxCI-to-H2D latency measurement), ``last_b_cyc``, ``last_ar_cyc``,
``last_r_cyc``, ``n_writes``, ``n_reads``, ``err_count``. A reset during a transaction is not
handled (the task times out); tests reset the design only between register accesses.

fa_irq_mon: interrupt monitor
-----------------------------

Parameter ``NP`` (8). Inputs ``clk``, ``rst_n``, ``irq_o`` and ``irq_port_o[NP]``. Line index
``p < NP`` is ``irq_port_o[p]``, index ``NP`` (``IRQ_GLOBAL``) is ``irq_o``. A rise at cycle k
means edge k sampled 1 and edge k-1 sampled 0. Functions: ``level(line)``,
``rise_count(line)``, ``fall_count(line)``, ``rise_cyc(line, k)``, ``fall_cyc(line, k)``
(the k-th, from 0, or -1), ``last_rise(line)``, ``first_rise_after(line, cycle)`` (-1 when
none), ``clear()``. An assertion checks that every line is low from the second cycle of reset.

Not covered
-----------

* AXI4 exclusive access, FIXED and WRAP bursts, narrow transfers, AxREGION and user signals:
  the block issues none of them, so the models reject or ignore them.
* The memory model has no limit on accepted transactions; backpressure comes only from the
  ready percentages and half-throughput mode.
* Latency is per transaction; there is no bandwidth model beyond half-throughput mode.
