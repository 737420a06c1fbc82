QoS regulator test plan
=======================

This plan covers the unit testbench of ``bsn_qos_regulator`` (``rtl/qos/``): the features that the
regulator specification (units document "QoS regulator"), ``bsn_qos_pkg`` and the
configuration interface ``bsn_qos_cfg_if`` give it, the tests and checks that verify each one,
and what was run with what result. Expected values come from the specification or from the
bench's own model, never from the RTL.

Environment
-----------

``dv/tb/qos/`` (package ``bsn_qos_tb_pkg``, one class or test per file; top ``bsn_qos_tb``,
interface ``bsn_qos_tb_if``). The classes work on full-width (128-bit) AXI interfaces; the top
connects them to the unit's ``DATA_W`` ports (low byte lanes).

AXI manager on ``up`` (``bsn_qos_tb_mgr``, ``bsn_qos_tb_txn``)
  AW and AR in queue order, W beats of each write from the cycle after its AW handshake, random
  VALID gaps (a VALID once high stays high with stable payload until READY), random RREADY and
  BREADY. Requests are randomized whole with ``$urandom``: random ID, address, AxLEN, AxSIZE up
  to the port width, burst, cache, prot and AxQOS.
AXI subordinate on ``dn`` (``bsn_qos_tb_sub``)
  Random AWREADY, WREADY, ARREADY; reads answered in order after a random latency with random
  gaps between R beats; B after both the AW and its WLAST; the beat count of every write burst
  checked against its AWLEN.
Configuration driver (``bsn_qos_tb_cfg_drv``)
  Stands in for the register block on the ``regs`` side: drives a set and raises
  ``commit_valid`` until ``commit_ready``, ``clear_valid`` until ``clear_ready``; between
  commits the set lines carry random values, so a regulator that samples them outside the
  handshake is seen. Keeps the latest snapshot and checks that the epochs and the escalation
  count only step forward and never pass the commits and clears handed over.
AXI checkers (``bsn_qos_tb_axi_chk``, one per port)
  On all five channels: a VALID without READY stays high with the same payload in the next
  cycle; VALID and READY known out of reset; payload known while VALID.
Model and scoreboard (``bsn_qos_tb_model``)
  Samples both ports before every ``agent_clk`` edge. A request is admitted in the first cycle it
  shows on ``dn``; its wait is the number of cycles it showed on ``up`` before, not counting
  cycles in which ``dn`` still held the previous request without READY. Checks: every request
  on ``dn`` is the oldest on ``up`` with every field but AxQOS unchanged; W, R and B equal on
  both ports in the same cycle; a disabled set admits with no wait, a set the test marks as never
  limiting with at most one; an upper bound of the specification's token count ``K`` (8
  fractional bits) follows the specification's update ``K(t+1) = min(K(t) + rate, depth) -
  a(t)``, ``a(t)`` the bytes of the address handshake on ``dn`` in cycle ``t``, and an admission
  in cycle ``t`` needs ``K(t) >= min(bytes, depth)``; the bound is reset to the depth when the set
  in force becomes known (reset, and when the snapshots show a commit applied), so it is never
  below the true count and follows it exactly from a full bucket; the outstanding count (``dn``
  address handshake to RLAST or B on ``up``) never above the limit; AxQOS ``urg_qos`` when the
  wait reached ``urg_bound``, else ``ovr_qos`` with ``ovr_en``, else the initiator's.
  Commits: from ``commit_valid`` until the snapshots show the set applied a request may be
  admitted under the old or the new set (told apart by AxQOS where they differ); every request
  under the old set precedes every one under the new set, and the first under the new set
  follows the WLAST on ``up`` of every write admitted under the old set. Counters: bytes at the
  ``dn`` address handshake, held cycles, escalations, compared with a fresh snapshot with
  traffic stopped (bytes exactly, stalls within the one admission cycle that an enabled set may
  add per request, escalation count exactly where no request waited across a commit, epochs
  exactly; across a clear, between the counts at the clear request and at its application).
Clocks and reset
  ``agent_clk`` 400 MHz, ``apb_clk`` about 97.5 MHz (10.26 ns) with edges 370 ps apart: the two
  are asynchronous. Both resets asserted together for 8 cycles of each clock, from random
  initial state (``+verilator+rand+reset+2``). The regulator's bound checker
  (``dv/assert/bsn_qos_chk.f``) and the common-cell checkers are in both builds. A watchdog of
  12,000,000 ``agent_clk`` cycles fails a hung test.
Builds and list
  ``dv/builds/qos_128.f`` (``DATA_W`` 128) and ``dv/builds/qos_32.f`` (``DATA_W`` 32), both with
  ``ID_W`` 8 and ``ADDR_W`` 40. List ``dv/tests/lists/qos.list``: thirteen tests on ``qos_128``,
  the same without ``saturation`` on ``qos_32``. Run with ``make test LIST=qos``; one test:
  ``build/qos_128/sim +test=<test> +verilator+seed+1 +verilator+rand+reset+2``.

Features, tests and checks
--------------------------

The model's checks run in every test; the table names the tests that aim at each feature.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Feature (specification)
     - Tests and checks
     - Stimulus reached (printed)
   * - Disabled regulator: pass-through with no added cycle, AxQOS unchanged
     - ``passthru``: the reset set, then a committed all-zero set, 2,400 requests under random
       backpressure on every channel (READY 50 to 80 percent); wait 0 for every request; stall
       counters zero, byte counters exact
     - request counts
   * - Enabled regulator adds at most one cycle
     - ``latency``: zero-wait ports; override-only set and a bucket of the highest rate and depth
       with requests of at most four beats, one at a time and back to back; wait at most 1
     - longest wait per direction measured
   * - Token bucket arithmetic over long runs
     - ``bucket``: four cases per direction (rates 0.0206 to 0.4 of the port's bytes per cycle,
       integer and fractional, depths 8 to 65535, requests up to 16 beats, some above the depth),
       1.5 times the rate offered, 20,000 cycles measured: every admission against the token
       bound; the bytes of the ``dn`` address handshakes over the ``T`` cycles at most the
       specification's ``depth + rate * T + max(0, B - depth)`` (``B`` the largest request
       handshaken in the window), at least 90 percent of ``rate * T``
     - bytes per cycle measured per case
   * - Depth: burst allowance, requests above the depth
     - ``depth``: after an idle time that fills the bucket, eight requests that fill the depth
       are admitted at once (three rounds); a write of twice the depth is admitted at once with a
       full bucket and the next waits for the tokens to come back (token bound)
     - wait after the large write measured
   * - Outstanding limits per direction, kept across commits
     - ``outst``: slow subordinate (30 to 60 cycles), limits (3, 2), (1, 5), (8, 1), (2, 2), none,
       changed by commits under traffic: never above the limit, and the limit reached
     - most outstanding per case measured
   * - AxQOS override
     - ``qos_ovr``: eight sets (read override, write override, both, none; bucket on and off) with
       random initiator AxQOS
     -
   * - Urgency escalation exactly at the bound; escalated requests still wait for tokens
     - ``urgency``: bounds 20, 1, 2 and 60 with slow buckets and random gaps, so that waits fall
       on both sides of the bound; escalation if and only if the wait reached the bound; token
       bound on escalated requests; escalation count of the snapshots equal to the model's
     - waits exactly at the bound and one below counted (both must be non-zero)
   * - Commit at a quiet point: old set before, new set after; no beat lost or repeated
     - ``commit``: 40 commits at random times under traffic with long, slow write bursts; each set
       overrides AxQOS of both directions with a value of its own, and changes bucket and limits;
       the window checks above; all W, R, B passed unchanged; burst lengths at the subordinate;
       every request completed
     - requests admitted in commit windows under each set
   * - Settings taken only at the commit handshake
     - every test: the set lines carry random values outside the commit handshake
     -
   * - Counters: bytes, stalls, not counting adapter backpressure; clear
     - ``counters``: the reset set, a limiting set, a clear with traffic stopped (zero and
       ``clear_epoch`` stepped), traffic after it, a clear under traffic, 20 more clears
       (``clear_epoch`` wraps)
     -
   * - Counter saturation and flags; clear of flags
     - ``saturation`` (``qos_128``): about 1,048,580 reads and writes of 256 beats; the
       subordinate answers each read with one beat and the manager sends each write's data as one
       beat with WLAST, so that 2**32 bytes are reached in about a million cycles (the
       regulator counts AxLEN and AxSIZE and ends transactions at RLAST and B); both byte counters
       at ``2**32 - 1`` with their flags, stall flags clear; a clear zeroes all
     - counters and flags printed
   * - Reset under traffic
     - ``reset_traffic``: four resets of both domains under traffic with an enabled set, two of
       them with a commit in flight; after each, the all-zero set (no wait, AxQOS unchanged),
       counters from zero, epochs zero, and a new commit applies
     -
   * - Throughput: one admission per agent cycle whenever the tokens cover each request, full
       bucket or not
     - ``full_rate``: single-beat requests of the port's width offered back to back on AR and
       AW, zero-wait subordinate, buckets at one request per cycle with depths of two and four
       requests, then two requests per cycle with a depth of 64; over a window of 400 cycles
       each direction must admit 400 requests, each with no wait, and stay within
       ``depth + rate * T``
     - admissions per cycle per direction measured
   * - Everything together
     - ``random``: twelve rounds of random sets (bucket on or off, rates, depths, limits,
       overrides, bounds, or all zero) committed at random times under random traffic with heavy
       backpressure (READY 50 percent, VALID gaps 40 percent), random clears; counters compared
       after each round
     -

Specification points settled by the bench
-----------------------------------------

* Escalation: the wait of a request counts every cycle it shows on ``up`` without being passed
  (held for tokens, the limit, a pending commit, or the one admission cycle of an enabled set);
  it is escalated when that count has reached ``urg_bound`` at its admission.
* A request that waited across an applied commit: the specification does not say whether its
  wait before the new set applied counts toward the new set's bound. The model accepts both
  outcomes for such a request (and then does not compare the escalation count). The RTL counts
  only the wait under a set with a non-zero bound, so a request held by a pending commit under
  the all-zero set is not escalated at once when the new set applies (seen in ``random``).
* Stall counters: an enabled set may add one admission cycle per request that the bench does
  not require to be counted as held; the compared range allows it.

Results
-------

Run with ``make test LIST=qos JOBS=2`` (Verilator 5.052, seed 1, random initial state): 23
tests, all pass; none is in ``dv/tests/known_failures.list``. Every test but ``saturation`` takes
a few seconds of wall time; ``saturation`` simulates about 1.1 million ``agent_clk`` cycles
(2.7 ms) in about 50 s. Other seeds were not run.

=============  =======  ======  ===========================================================
Test           qos_128  qos_32  Note
=============  =======  ======  ===========================================================
passthru       pass     pass
latency        pass     pass
bucket         pass     pass
depth          pass     pass
outst          pass     pass
qos_ovr        pass     pass
urgency        pass     pass    ``qos_128``: 552 escalations, 446 waits at the bound, 407
                                one below
commit         pass     pass    ``qos_128``: 72 requests under the old set and 361 under the
                                new one inside the 40 commit windows
counters       pass     pass
saturation     pass     (none)  both byte counters ``ffffffff``, flags ``0011``
reset_traffic  pass     pass
random         pass     pass
full_rate      fail     fail    known failure: 0.500 admissions per cycle (below)
=============  =======  ======  ===========================================================

With ``full_rate`` added and the model's token bound and the ``bucket`` window bound changed to
the specification's update and bound above (``make test LIST=qos JOBS=3``, seed 1, on the
regulator that takes its token compare from a registered request size): 25 tests, the 23
above pass again, with the figures below (the ``bucket`` bytes are now counted at the ``dn``
address handshake, not at admission: one figure moved by 0.001); ``full_rate`` fails on both builds (listed in
``dv/tests/known_failures.list``): in each of its three cases each direction admits 200 requests
in 400 cycles, one every two cycles, against one per cycle.

Measured figures (``make test LIST=qos``, ``MEASURE`` lines, build ``qos_128``; ``qos_32``
gives the same fractions of its 4-byte port):

======================================================================  =====================
Figure                                                                  Measured
======================================================================  =====================
``latency``: longest wait, disabled set / override only                 0 / 0 cycles
``latency``: longest wait, bucket at the highest rate (not full)        1 cycle
``bucket``: read, rate 4.0 B/cycle, depth 256                           3.999 B/cycle
``bucket``: write, rate 2.0, depth 1024                                 2.003 B/cycle
``bucket``: read, rate 1.602, depth 64                                  1.589 B/cycle
``bucket``: write, rate 4.801, depth 4096                               4.797 B/cycle
``bucket``: read, rate 0.328, depth 16 (requests above the depth)       0.321 B/cycle
``bucket``: write, rate 0.801, depth 8 (requests above the depth)       0.782 B/cycle
``bucket``: read, rate 6.398, depth 65535 (bucket not emptied)          6.042 B/cycle
``bucket``: write, rate 0.160, depth 32                                 0.161 B/cycle
``depth``: wait after a write of twice the depth (512 B, 0.25 B/cycle)  2033 cycles
``outst``: most outstanding at limits (3, 2), (1, 5), (8, 1), (2, 2)    equal to the limits
======================================================================  =====================

The read case of rate 6.398 (single-beat requests, 16 bytes each, with random ARREADY and
RREADY) is the one case more than 2 percent below its rate; it is within the 90 percent bound.

Failures found in bring-up
~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``random`` (both builds): a write that waited about 6,700 cycles for a quiet point under the
  all-zero set left under the new set (bound 188) with its override AxQOS, not escalated. The
  specification does not say whether the wait before the new set applied counts toward its
  bound (see above); the model now accepts either outcome for such a request. The regulator
  document's microarchitecture section describes the RTL's choice (the timer counts only under
  a set with a non-zero bound).

Sensitivity of the bench
~~~~~~~~~~~~~~~~~~~~~~~~

One-line faults planted by hand in copies of the RTL (not kept), built without the designer's
bound checkers so that the bench alone had to find them, each run against the test named:

=====================================================================  ============  ==============
Fault                                                                  Test          Result
=====================================================================  ============  ==============
quiet point ignores write bursts in progress (``bsn_qos_commit``)      ``commit``    caught
                                                                       ``random``    caught
escalation one cycle late, ``>`` for ``>=`` (``bsn_qos_urg``)          ``urgency``   caught
outstanding limit one too high, ``<=`` for ``<`` (``bsn_qos_outst``)   ``outst``     caught
pending commit does not hold admissions (``bsn_qos_gate``)             ``commit``    caught
=====================================================================  ============  ==============

The last fault shows as a commit that never applies (admissions go on, so no quiet point
comes). With the bound checkers in the build, the first fault is also reported by the
regulator's own checker. The register-block faults tried are in the register block test plan.

Not covered
-----------

* Stall counter saturation: 2**32 held cycles cannot be reached in a simulation run, and the
  specified interface gives no way to preset a counter. The stall flags are only checked to
  stay clear.
* Synchronous (``noc_clk``) ports and ``DATA_W`` 64 are not built; the top-level tests place the
  regulator in the fabric.
* Two commits in flight at once: the register block sends one at a time (registers document);
  the bench's configuration driver does the same, so the replacement of a pending commit by a
  second one is not exercised.
* Coverage was not collected.
