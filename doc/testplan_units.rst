Common cells and width and clock adapter test plan
==================================================

This plan covers two unit testbenches: the common cells (``doc/units/common_cells.rst``) and the
width and clock adapter ``bsn_axi_adapter`` (``doc/units/adapter.rst``). For each it lists the
features of the specification, the tests and checks that verify them, and what was run with what
result. Both benches and their reference models are written from those pages and the AMBA AXI4
rules; no expected value is taken from the RTL. The bound checkers of the cells
(``dv/assert/bsn_common_chk.f``) and of the adapter (``dv/assert/bsn_adapter_chk.f``) are part of
every build, so their assertions run in every test.

Running
-------

``make test LIST=common`` builds ``common`` and runs its nine tests; ``make test LIST=adapter``
builds the five adapter builds and runs their 45 tests. One test is run as
``build/<build>/sim +test=<test> +verilator+seed+1 +verilator+rand+reset+2`` (random initial
state of every variable). Each test prints ``TEST PASSED`` or ``TEST FAILED`` as its last line and
has a watchdog. Measured figures are printed as ``MEASURE`` lines.

Common cells
------------

Environment
~~~~~~~~~~~

``dv/tb/common/tb_common.sv`` is the top (build ``dv/builds/common.f``, list
``dv/tests/lists/common.list``). It starts the harness named by ``+test=``; each harness is one
file ``tb_common_<cell>.sv`` that instantiates its cell at one or two parameter sets, drives it
and checks it in every cycle against a reference model written in the harness. Single-clock cells
run on a 1 GHz clock; the two-clock harnesses generate their own clocks, which they stop and
restart at a new ratio with both resets asserted together. Stimulus is driven with nonblocking
assignments after the clock edge and outputs are sampled at the edge, so the model sees the
values of the cycle before the edge.

Features, tests and checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

``bsn_fifo`` (DEPTH 2, 3, 4; WIDTH 8), test ``fifo``
  40,000 cycles per depth of random legal pushes and pops in phases biased to filling, draining,
  both at full rate; a reset in the middle. Queue model: ``empty``, ``full``, ``count`` and
  ``pop_data`` (oldest entry while not empty) every cycle; no bypass (a word pushed in cycle t
  poppable from t+1). Requires that a push together with a pop while full, full and empty all
  occurred (thousands of each).
``bsn_skid_buf`` (WIDTH 16), test ``skid_buf``
  60 phases of random ``in_valid`` (held with its data until accepted) and ``out_ready``.
  Two-entry model: ``out_valid`` high exactly when a word is held, ``in_ready`` low exactly when
  two are held, ``out_data`` the oldest (order, no loss, no duplicate), output stable while
  stalled. Six throughput windows with both sides always ready: 1000 transfers in 1000 cycles on
  each side.
``bsn_async_fifo`` (DEPTH 8, SYNC_STAGES 2; DEPTH 4, SYNC_STAGES 3; WIDTH 32), test ``async_fifo``
  Write:read frequency ratios 625:400, 400:625, 1:1 with the read clock 0.74 ns behind, 7:3, 3:7;
  per ratio 4,000 numbered words with random stalls on both sides (writer holds valid and data),
  compared with a queue model filled on ``wr_clk``: order, no loss, no duplicate, all words
  received after the drain. Rate window: both sides always ready, 2,000 cycles of the slower
  clock; ``MEASURE async_fifo_rate_<ratio>``; fails below 0.95 for the DEPTH 8 instance (the
  specification states one transfer per slower cycle there); DEPTH 4 printed only.
``bsn_sync_2ff`` (WIDTH 1, STAGES 2, RESET_VALUE 0; WIDTH 4, STAGES 3, RESET_VALUE 4'hA)
  Test ``sync_2ff``. Synchronous phase (20,000 cycles, random resets): ``q`` equals ``d``
  delayed by exactly STAGES cycles, ``RESET_VALUE`` from the first edge of a reset. Asynchronous
  phase (2,000 changes between edges, held STAGES + 2 or more cycles): ``q`` changes once, to the
  new value, after STAGES edges (+1 allowed).
``bsn_rst_sync`` (STAGES 2, 3), test ``rst_sync``
  ``rst_n_in`` low from time zero, then 3,000 changes between edges after 1 to 12 cycles: ``rst``
  known and high after STAGES cycles of power-up; every edge ``rst`` equals the inverted input
  sampled STAGES edges earlier; each change of ``rst`` exactly STAGES edges after an input change,
  none otherwise.
``bsn_hs_sync`` (WIDTH 16, SYNC_STAGES 2), test ``hs_sync``
  Source:destination 100:400 MHz and 625:100 MHz, 1,500 words each, random ``src_valid`` and new
  random ``src_data`` every cycle. Every accepted word delivered once and in order; ``dst_valid``
  a one-cycle pulse; ``dst_data`` changes only with it; ``dst_valid`` rises SYNC_STAGES + 1
  destination edges after the handshake (+1 allowed); ``src_ready`` low while a word is in flight.
``bsn_arb_prio`` (N = 4, 5), test ``arb_prio``
  Exhaustive: every ``req`` with every contract ``prio`` (zero and each one-hot position), 80 and
  192 pairs, against a linear search from the priority position, wrapping.
``bsn_arb_rr`` (N = 4, 5), test ``arb_rr``
  Fairness: all requesting, ``update`` high: grants 0, 1, .. N-1 after reset, each requester once
  in every window of N cycles. Random (30,000 cycles, resets): ``gnt`` against a reference one-hot
  pointer model with random ``update``; in phases with ``update`` always high and requests held
  until granted, no request waits N cycles.
``bsn_credit_cnt`` (DEPTH 4, 1), test ``credit_cnt``
  30,000 cycles of random legal ``dec``/``inc``, phases draining and filling, random resets:
  ``count`` against a counter model, ``avail == (count != 0)``; requires zero, DEPTH and ``dec``
  with ``inc`` at DEPTH and at 1.

Results
~~~~~~~

``make test LIST=common``: 9 passed, 0 failed (seed 1). The nine tests were also run with seeds 2
to 5: all passed. Each test takes under 4 s of wall time. Measured:

=====================================  =========================================================
Figure                                 Value (``make test LIST=common``, test ``async_fifo``)
=====================================  =========================================================
``async_fifo_rate_625_400``            1.000 per slower cycle (DEPTH 8, SYNC_STAGES 2)
``async_fifo_rate_400_625``            1.000
``async_fifo_rate_1_1_phase``          1.000
``async_fifo_rate_7_3``                1.000
``async_fifo_rate_3_7``                1.000
DEPTH 4, SYNC_STAGES 3 (information)   0.56 (625:400, 400:625), 0.45 (1:1), 0.60 (7:3, 3:7)
=====================================  =========================================================

No failure of a common cell was found.

Width and clock adapter
-----------------------

Environment
~~~~~~~~~~~

``dv/tb/adapter/`` holds the top ``tb_adapter`` (parameters ``AGENT_W``, ``NI_W``, ``SYNC``,
``AGENT_PERIOD_PS``, ``NOC_PERIOD_PS``), the file list ``tb_adapter.f`` and the package
``tb_adapter_pkg`` with one class per file. One build per shipped width pair and clocking passes
its ``-G`` overrides:

=========================  ========  =====  ======  =====================================
Build                      AGENT_W   NI_W   SYNC    Clocks
=========================  ========  =====  ======  =====================================
``adapter_128_128_async``  128       128    0       agent 400 MHz, noc 625 MHz
``adapter_64_128_async``   64        128    0       agent 400 MHz, noc 625 MHz (upsizer)
``adapter_64_64_sync``     64        64     1       625 MHz, one clock and reset (wires)
``adapter_128_64_sync``    128       64     1       625 MHz (downsizer)
``adapter_32_64_async``    32        64     0       agent 400 MHz, noc 625 MHz (upsizer)
=========================  ========  =====  ======  =====================================

The agent clock starts 137 ps after the noc clock. Both AXI sides are seen by the classes through
128-bit interfaces; two wire bridges connect them to the adapter's ports at their widths.

``tb_adapter_seq``
  Constrained-random agent bursts within AXI4: INCR, WRAP, FIXED by weight; size up to the agent
  width, narrow by knob; INCR 1 to 256 beats, never across 4 KB, at unaligned addresses; WRAP 2,
  4, 8, 16 beats; FIXED up to 16 beats, unaligned; exclusive accesses (power-of-two total up to
  128 bytes, aligned); AxCACHE[1] set or clear; random prot and QoS; up to eight IDs; strobes on
  the addressed lanes only, all or a random subset; random data on every lane. Fields are drawn
  with ``$urandom`` per transaction in an order that applies the constraints directly
  (``randomize()`` calls an external solver at about 100 calls per second).
``tb_adapter_mgr`` (agent-side manager driver)
  AW, W and AR each from their own queue, W beats offered independently of their AW (possibly
  before it); VALID on a random share of cycles, then held with the payload until READY; random
  BREADY and RREADY; VALID low during reset.
``tb_adapter_sub`` (NI-side subordinate memory model)
  Byte-addressed sparse memory; random AWREADY and ARREADY; WREADY only while an accepted AW
  still expects beats (as the initiator NI); B after the last W beat plus a random delay; R after
  a random delay; responses chosen at random among IDs with one ready (out of order across IDs,
  in order per ID); R beats of different IDs interleaved at a random rate; R data from the memory
  on the addressed lanes, random elsewhere. Response map by address: OKAY (EXOKAY for exclusive
  accesses) in the normal regions, and regions of SLVERR, DECERR, DECERR on the low 2 KB of each
  4 KB page, and a per-8-byte hash of the three codes. Error bursts accept and drop their W beats.
``tb_adapter_conv`` (conversion model from the adapter specification)
  For each agent burst: the NI bursts (upsizer: packed INCR with the recomputed length, or
  unchanged; downsizer: unchanged narrow bursts, wide INCR split at 256 NI beats, wide WRAP as
  one WRAP part up to 16 NI beats or two INCR parts, wide FIXED as one INCR part per beat), every
  NI W beat with its data, strobes and WLAST, the address of every NI beat, the NI beats that
  make up each agent beat, and from the response map the expected RRESP per agent beat and BRESP
  (DECERR > SLVERR > OKAY, EXOKAY only if all parts).
``tb_adapter_ni_chk`` (NI side)
  Every NI AW and AR compared field by field, in order, with the model (ID, address, length,
  size, burst, lock, cache, prot, QoS); every NI W beat: strobes exactly, data on strobed lanes,
  WLAST. Independently of the model: AXI4 legality (size within NI width, at most 256 beats, no
  INCR across 4 KB, WRAP and FIXED rules, strobes only on addressed lanes, WLAST on the last beat
  of each NI burst).
``tb_adapter_agent_chk`` (agent side) and reference memory
  Each R beat belongs to the oldest outstanding read of its ID (per-ID order); RRESP as
  predicted; RLAST exactly on beat len; for OKAY and EXOKAY beats every addressed byte equals the
  reference memory (byte exact, end to end). One B per write, to the oldest write of its ID, with
  the merged BRESP, only after the last agent W beat of the burst was accepted in an earlier
  cycle. No response of an ID without an outstanding burst; nothing left outstanding at the end.
  A completed write updates the reference memory; a write that ended in an error, or was cut by
  a reset, makes its bytes unknown (not checked).
``tb_adapter_env``, ``tb_adapter_test`` and one class per test
  Generation with an outstanding limit per direction and an overlap rule (no new burst that
  shares a byte with an outstanding write, and no write that shares a byte with any outstanding
  burst), reset of both domains, throughput window, watchdog, end-of-test checks. With
  ``SYNC = 1`` and equal widths the top also checks that both sides carry identical signals in
  every cycle (the specification makes that port wires only).

Tests
~~~~~

=================  ================================================================================
Test               Stimulus and purpose
=================  ================================================================================
``random_rw``      1,500 random reads and writes of all types, sizes, alignments, cacheability,
                   exclusive accesses, eight IDs, 70 % valid/ready on both sides, interleaved
                   R. Requires reads, writes, FIXED, WRAP, narrow and exclusive bursts.
``narrow``         1,500 bursts all narrower than the agent width, mostly unaligned INCR, random
                   strobes, modifiable or not. Requires packed bursts on an upsizer.
``fixed_wrap``     1,500 FIXED and WRAP bursts of all sizes. Requires split bursts on the
                   downsizer (wide WRAP above 16 NI beats, wide FIXED).
``long_bursts``    250 INCR bursts of 128 to 256 beats (60 % exactly 256, full size; 25 % narrow),
                   WRAP of up to 16 beats. Requires 256-beat bursts, and split bursts on the
                   downsizer (512 NI beats in two parts).
``errors``         800 bursts over OKAY, SLVERR, DECERR, half-DECERR and hashed regions, then 60
                   full-size 256-beat bursts (70 % writes) at the start of DECERR and half-DECERR
                   pages with B delays of 0 to 2 cycles: on the downsizer part 0 answers DECERR
                   while the W beats of part 1 are still arriving. Requires error responses and,
                   on the downsizer, error B sent while W beats of its ID were still arriving.
``backpressure``   700 bursts, three IDs, agent VALID 30 %, BREADY and RREADY 20 %, subordinate
                   READY 20 to 30 %, response delays up to 80 cycles, 70 % of R beats switching ID.
``throughput``     Everything ready, reads and writes together, two phases. First full-size
                   aligned modifiable INCR bursts of 64 beats, 16 outstanding per direction.
                   After 300 cycles, agent-side W and R beats per agent_clk cycle over 2,000
                   cycles: ``MEASURE adapter_w_rate`` and ``adapter_r_rate``; fails below 0.95
                   times the rate the NI side allows (1.0 for every build except the synchronous
                   downsizer, where it is 0.5). Then single-beat reads and single-beat writes of
                   the narrower port's width (one NI beat each; 64-bit transfers on the 128-bit
                   downsizer port), 32 outstanding per direction: the specification's one
                   transfer per agent_clk cycle on every channel in steady state. Window: 2,000
                   agent_clk cycles after 300 cycles that cover the crossing's start-up and the
                   pipelines filling; ``MEASURE adapter_w1_rate`` and ``adapter_r1_rate``; fails
                   either below 0.98 (40 cycles of the window for phase slips of the
                   synchronized pointers).
``reset_traffic``  Random traffic interrupted four times by a reset of both domains (asserted
                   together, held 4 to 12 cycles of the slower clock once both are high), then 400
                   bursts to completion: no stale beat or response, everything after the reset
                   correct.
``latency``        Zero load, everything ready: one single-beat full-size write, then one read.
                   Latency from the edge that raises the sending VALID to the edge that raises the
                   receiving VALID for AW, W, AR (agent to NI) and B, R (NI to agent; for R from
                   the NI beat with RLAST). Must equal the specification's converter table on a
                   synchronous port; on an asynchronous port must not exceed the converter
                   latency plus one write-clock and four read-clock cycles. ``MEASURE
                   adapter_lat_<channel>`` in cycles of the receiving clock.
=================  ================================================================================

Results
~~~~~~~

``make test LIST=adapter``: 45 passed, 0 failed (seed 1), before the single-beat phase of
``throughput`` was added; each test under 8 s of wall time. All 45 were also run with seeds 2 to
6: all passed. Figures from ``make test LIST=adapter`` (agent-side beats per agent_clk cycle;
latency in cycles of the receiving clock; W1 and R1: the single-beat phase of ``throughput``):

=========================  ======  ======  ======  ======  =====  =====  =====  =====  =====
Build                      W rate  R rate  W1      R1      AW     W      AR     B      R
=========================  ======  ======  ======  ======  =====  =====  =====  =====  =====
``adapter_128_128_async``  1.000   1.000   0.999   1.000   5.26   5.26   5.51   3.71   4.19
``adapter_64_128_async``   1.000   1.000   1.000   0.679   6.26   6.70   6.38   4.43   6.63
``adapter_64_64_sync``     1.000   1.000   1.000   0.992   0      0      0      0      0
``adapter_128_64_sync``    0.500   0.500   0.999   0.996   1      2      1      2      2
``adapter_32_64_async``    1.000   1.000   1.000   0.678   6.26   6.70   6.38   4.43   6.63
=========================  ======  ======  ======  ======  =====  =====  =====  =====  =====

The asynchronous bounds are 5.56 noc cycles (AW, W, AR) and 4.64 agent cycles (B, R) without a
converter; with the upsizer 7.12 (AW, W, AR), 4.64 (B) and 6.64 (R). The R latency of the upsizer
ports is within 0.01 cycle of its bound at this clock phase.

``throughput`` fails on the two asynchronous upsizer builds (``adapter_64_128_async``,
``adapter_32_64_async``; listed in ``dv/tests/known_failures.list``): single-beat reads reach
0.68 R beats per agent cycle, while the equal-width asynchronous port delivers 1.0 with the same
traffic. The upsizer R response tracker has ``TRK_ENTRIES`` = 8 entries and an AR stalls when it
is full; the round trip through both FIFOs is about 12 agent cycles, so eight outstanding
single-beat reads cannot cover it. Reads of two beats or more run at 1.0. The specification's
one transfer per cycle on every channel in steady state does not hold for single-beat reads on
these ports until the RTL is changed. Single-beat writes run at 1.0 on every build.

Checks of the checks: four faults were planted, one at a time, in copies of the testbench's own
model and checker (not in the RTL): packing exclusive bursts on the upsizer, splitting downsizer
INCR parts at the wrong address, reading the agent R data from the wrong lane, and the merge
ranking SLVERR above DECERR. Each made ``random_rw``, ``long_bursts`` or ``errors`` fail on a
build that has the feature.

Not covered or not run
~~~~~~~~~~~~~~~~~~~~~~

* No coverage was collected; the tests count and require their target cases (listed above) but
  there are no covergroups.
* A response of an ID with no outstanding request (a protocol error of the NI that the adapter
  must consume) is not injected: the bound checker fails on it by design.
* The adapter's behaviour with a WLAST from the agent on the wrong beat (the converter counts
  beats) is not tested; the driver always sends a correct WLAST.
* Latency is measured at one clock phase (agent clock 137 ps behind noc clock) and at zero load
  only.
* Metastability is not modelled; only the ratios listed were simulated; no CDC tool was run.
* ``FIFO_DEPTH`` is tested at its default 8 only; ``ID_W`` is 4 in the bench.
