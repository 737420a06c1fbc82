Known issues
============

One line each: what, and why. Tests listed in ``dv/tests/known_failures.list`` run in
``make test`` and are reported, but do not fail it.

Failing tests and missed targets
--------------------------------

* ``mesh_server credit_loop``: one VC carries 0.656 flits per cycle between two routers against
  the test's threshold of 0.8 (``make test``, mesh test ``credit_loop``). The architecture states
  the cause: a credit is usable 4 cycles after its flit left the output register, and a flit
  sent on it reaches the output register 2 cycles later, so one VC's loop is 6 cycles and one VC
  carries at most ``VC_DEPTH / 6`` (4/6); using a credit in its arrival cycle missed 1.6 ns in
  synthesis. Full link rate needs two VCs of a virtual network in use, which the response stream
  has because successive packets take different response VCs. The threshold is kept unchanged.
* ``mesh_edge credit_loop``: the same loop at edge-pair, 0.335 flits per cycle against the
  threshold of 0.4 (``VC_DEPTH / 6`` = 2/6).
* ``adapter_64_128_async throughput`` and ``adapter_32_64_async throughput``: single-beat reads
  on the asynchronous upsizer ports reach 0.68 R beats per agent_clk cycle against the
  specification's one transfer per cycle (the test requires at least 0.98 over its window): the
  upsizer's 8-entry R response tracker is shorter than the round trip through both FIFOs.

* ``make synth`` margins are thin before placement: router +119 ps, initiator NI with its reorder
  buffer +33 ps (after a restructuring of the reorder buffer from -744 ps); no placement, clock
  tree, routing, fast corner or hold check has been run.

Features not yet built
----------------------

* QoS regulators (token buckets, outstanding limits, AxQOS override, urgency escalation, shadow
  registers with commit) and their registers and byte and stall counters.
* The hotspot target (a regulated high-priority initiator receiving at least 90 percent of its
  share): not measured, as the regulators are not built.
* Sign-off flows not run: coverage closure (90 percent lines and branches), formal beyond the
  common cells, the mutant table, ``make pnr`` of edge-pair and gate-level simulation.

Weaknesses found by tests, probes or review
-------------------------------------------

* Width and clock adapter: with single-beat reads only, an asynchronous upsizer port returns
  0.68 R beats per agent cycle (its 8-entry response tracker is shorter than the round trip
  through both FIFOs); reads of two beats or more run at one beat per cycle.
* Width and clock adapter: an asynchronous downsizer (no shipped configuration has one) issues at
  most one NI beat per agent_clk cycle.
* Router: the VC allocator's priority manager works from the previous cycle's state, so a head in
  its first allocation cycle is not coordinated with other heads (except by the escape-VC
  reservation).
* Target NI: one read-response packet is open at a time; a subordinate that changes RID on every
  beat makes every beat its own two-flit packet, and R runs at half rate.
* Target NI: AW is issued when the request header is accepted, before its write data has
  arrived; a slow writer delays the W data of later writes to the same subordinate.
* Initiator NI: writes leave in AW order (AXI4 W order), so a write waiting on its request VC
  holds later writes of the other class; a read passes a waiting read of another ID by one
  input-buffer entry only (with both entries waiting, ``arready`` falls); a write packet holds
  its VC while its W beats after the first lag.
* Reorder buffer at edge-pair: the data RAM is 128 x 66 bits (data and RRESP), which the ASAP7
  wrapper maps onto two 128 x 64 register-file macros where the architecture counts one.
* Register block: an error that reaches the noc_clk log before a clear has crossed from
  apb_clk is cleared with the old one (window measured by the register tests: 11.7 ns at
  noc_clk 625 MHz).
* Clock crossings: metastability is not modelled in simulation and no CDC tool is run; the
  crossings use only the common cells.
* Verilator is two-state: the testbenches' X checks have no effect there; the gate-level run
  from X in Icarus is not done.
* CI time: the ten-minute aim of ``make lint test elab`` is not shown. Builds, tests and the lint
  and elaboration of the two tops now run in parallel, but a ``top_server`` build alone (about
  3 minutes of Verilator, then two C++ units that had used 18 CPU-minutes each, unfinished, at
  ``-j 2``) is longer than the aim, and the whole run was not timed: on a clean clone on the
  shared 8-core machine ``make lint`` took 11.5 minutes and the test run ended on a termination
  signal 26 minutes later, unfinished (README, build and test). Not measured on two cores.
