Known issues
============

One line each: what, why, the best figure and the make target that measured it. Tests listed in
``dv/tests/known_failures.list`` run in ``make test`` and are reported, but do not fail it. The
analyses behind these lines are in the test plans and unit documents.

Failing tests and missed targets
--------------------------------

* ``top_server hotspot`` (missed): the target's R channel is busy 0.769 and 0.719 of the cycles
  in phases 1 and 2 against the test's floor of 0.80 (was 0.643), R waiting for the target NI
  0.115; the customer's figures pass in the same run: 100.1 percent of the 25 percent share,
  mean read latency 144.5 ns against 219.3 ns, batch switch-allocation wait 2 cycles against 36
  (``make test``, top test ``hotspot``). Phase 2's batch share: 99.8 percent of the 4.298 B/ns
  that the target's beats carried for the batch initiators (floor 95 percent).
* ``top_server same_id_reversed``: initiator 2 reaches 56 reads accepted at once where the test's
  precondition asks for 60 (``ROB_ENTRIES - 4``; initiators 0 and 7 reach 22 and 60); the check
  of the scenario, not of the data, fails; not analysed (``make test``, top test
  ``same_id_reversed``).
* ``tgt_ni_smoke rsp_hold_close``: after a gap of exactly ``RSP_HOLD_MAX`` = 8 idle R cycles the
  response lane keeps its packet open (4 and 5 of 60 reads) where the target NI document closes
  it; a one-line RTL fix passed the unit tests but made ``top_edge rand_rw`` seeds 1 and 4 fail
  (exclusive BRESP and two read-data bytes), so it was withdrawn (``make test
  LIST=tgt_ni_smoke``; test plan of the target NI).
* ``tgt_ni_smoke rsp_third_id`` (edge-pair) and ``rsp_b_open``: the bench's lane model is unsure
  on more than its limit of 10 percent of the beats (422 of 1,536; 619 of 1,600): weaknesses of
  the bench's model, not beats that differ from the lane rules (``make test LIST=tgt_ni_smoke``).
* ``top_edge hdr_timeout``: on the tree with header protection and the response timeout joined,
  its six hpar cases pass (a request with a flipped hpar is logged HDR_RTR at its first router,
  sunk, and completes SLVERR by the timeout 217 to 278 cycles after its address handshake); its
  tpar cases fail: one read completed 292 cycles after its address handshake (the test's window
  192 to 284), initiator 1's tpar injection was not done (RAS_INJ.DONE 0, the request reached the
  subordinate, no HDR_TGT, TIMEOUT or interrupt), and at the end one read of initiator 1 stayed
  outstanding with no handshake for 50,000 cycles (the watchdog's hang verdict); not analysed
  (``make test LIST=top``, top test ``hdr_timeout``). At server-mesh ``hdr_timeout`` fails on
  one case (an hpar-corrupted write completed SLVERR 388 cycles after its address handshake,
  outside the window the test set at edge-pair) and ``par_inject`` on one beat (beat 1 of a
  3-beat read arrived with RPOISON 00 where the model expects the injected error's 01); not
  analysed. ``ras_regs`` and ``poison_rw`` pass at both tops, ``par_inject`` at edge-pair.
* ``top_edge rsp_timeout`` (seed 1): the response timeout is built; the slow read completes with
  SLVERR 156 cycles after its address handshake (window 144 to 220), but the test draws its
  slow page from all pages of the target, and it is one of the initiator's own pages, which the
  follow reads use: two of them wait the slow page's 3,000 cycles as well and time out with
  SLVERR where the test expects OKAY (seed 2 draws another page: SLVERR after 159 cycles and no
  follow-read error). At both seeds the target NI's bound checker stops the run when the late
  response leaves the target: the test's 12 follow reads on 8 slots, allocated lowest free slot
  first, reserve the timed-out slot twice while its late request is still at the target, so the
  tag and its one-bit ``gen`` are outstanding twice. The error-protection document puts a late
  response more than one reuse of its slot old outside the specification; the test and the
  document disagree, and with the generation bit alone such a response can also be taken for
  the slot's current transaction. ``top_server rsp_timeout`` not run (``make test LIST=top``,
  top test ``rsp_timeout``).
* The layout wrappers of the edge-pair initiator NI and register block (``syn/pnr/ini_ni``,
  ``syn/pnr/regblock``) do not carry multicast: the NI there has no window (``INV_NODE_MASK``
  zero) and the register block's ``mcast_mask`` output is left open, so a layout of them leaves
  the multicast logic out; they were not changed with multicast.
* ``make pnr`` (edge-pair, unit by unit): adapter_sync (setup +376.3 ps, hold +50.5 ps at
  worst, DRC 0, 71 minutes) and qos (setup +83.7 ps, hold +47.6 ps, DRC 0, 25 minutes) pass on
  the RTL before header protection, the response timeout and node bypass; the adapter's run
  ended in detailed routing without a result (cause not found); router: three runs without a
  final database, stopped after clock-tree synthesis (+37.7 ps setup, +33.6 ps hold at WC), then
  ended by the kernel for memory in global routing and, on this tree's previous RTL, in detailed
  routing (20 percent routed, 0 violations open, 5.4 GB peak) on the shared machine; regblock
  passed on older RTL; router, tgt_ni, ini_ni and regblock not laid out on
  this RTL (layout document).
* ``make pnr-gate``: ``gate_edge_reset`` passes on the netlist of the RTL before this release's
  error-protection and bypass changes (RLAST and WLAST known after reset); not run on this RTL
  (its bench now checks the Q-Channel outputs too). The flat synthesis of this RTL's whole
  edge-pair top (``PNR_STEP=synth syn/pnr.sh edge_pair``) ends in a segmentation fault of
  Yosys 0.69 at a stack guard page in ``OPT_CLEAN`` of the memory pass, with a 1 GB and with a 4
  GB stack limit (peak 7.1 GB); cause not isolated. ``make pnr-gate`` synthesizes with the units'
  hierarchy kept instead (317,246 cells, 68 percent more than flat; 28.8 minutes); the two checks
  on that netlist had not finished at this writing (layout document).
* The platform's Verilog model of ``DFFASRHQNx1`` does not clock in Icarus (its output moves only
  with set and reset); the design does not use it (``syn/gate_cells.py`` comparison, layout
  document).
* CI time: ``bash .ci/run`` took 48 minutes 36 seconds and 241 CPU-minutes on 8 cores before
  this release's merges and ``make mutants`` (README); not measured on two cores, where that CPU
  time exceeds the 100-minute aim. Verilator 5.052 emits the scheduled code of a module per
  instance even when the module is not inlined: one five-port router for all 16 tiles (measured
  by building ``top_server`` that way) made 224 MB of router C++ against 206 MB for the nine port
  variants, so sharing one router module does not cut the 16-router builds. Hierarchical
  verilation (each router parameter set compiled once as a library) does not build in Verilator
  5.052 on this tree: a block cannot have interface ports, and with a packed-port node around
  the router every block stops (``--lib-create with --timing and delays``): a block is verilated
  from every file of the build, and the flit monitor bound into every router and the top-level
  environment package hold delays; not measured (README, CI time).

* ``router mc_all_ports``, ``mc_blocked``, ``mc_random`` (seeds 1, 2), ``mc_back_to_back`` and
  their ``router_edge`` lines: multicast replication is not in the router of this tree; the
  multicast head is served as a unicast head on its route field, the local port, once, with its
  port set unchanged (bound checker ``bsn_router_mcast_chk``: ``a_mc_branch_head``,
  ``a_mc_req_first``, ``a_mc_req_pending``; ``make test LIST=router``).

Features not yet built
----------------------

* Node bypass with detour XY routing: RTL, registers and driver built (router document, Node
  bypass and fault-aware routing; registers document, Node bypass fault map; integration guide,
  Node bypass). The independent verification is in the tree: the routing model
  (``bsn_route_model``), the channel-dependency test (``route_cdg``, ``dv/tests/lists/route.list``),
  node-bypass checks in the router per-hop checker and the NI flit monitors, and the top-level
  tests ``byp_single``, ``byp_ini``, ``byp_tgt`` and ``byp_regs`` at both tops
  (``dv/tests/lists/top.list``). ``route_cdg cdg_edge`` passes (5 maps, 180 paths);
  ``top_edge byp_tgt`` and ``byp_regs`` pass (``make test LIST=top``); ``top_edge byp_single``
  (6 errors) and ``byp_ini`` (2 errors) fail only on the flit monitors' bypass check, which
  judges flits and credits at or toward the failed router under the old map until the first
  head under a new one leaves a router, so after a map is removed the NI's first flits into its
  own router are flagged (a testbench weakness; no data, response or order error in either).
  At server-mesh ``byp_single``, ``byp_ini``, ``byp_tgt`` and ``byp_regs`` pass (clean-clone
  ``.ci/run``).
  ``top_edge byp_smoke`` is the designer's bring-up check, not an independent test; it fails
  because it writes FAULT_MAP without telling the flit checkers of the new map.
* Node bypass, specification: the VC rule of the router document (a head that entered on N or S,
  not a bypass port, and leaves on E or W moves to VC 1 or VC 3) also covers a delivery on the
  bypass port after a Y hop, where the document's worked example (server-mesh, router 5 failed,
  (3, 3) to node 5) shows no layer change and its deadlock argument counts at most one Y-to-X
  turn per route; ``route_cdg cdg_server`` fails on it (24 pairs with two such turns, and the
  example), while the dependency graph of every supported map is acyclic either way (the
  delivery channel is a sink). The reference model and the checkers follow the rule's text.
  The router document now shows the layer change in that example and states that a delivery
  on the bypass port is the one Y-to-X exit not counted; the test's copy of the example and its
  turn count still follow the old text.
* Node bypass, weaknesses of the checks: the checkers take a written map on the first head that
  only the new map explains, so they do not see the cycle the fabric applies it in and do not
  themselves check that the fabric was drained then (the designer's ``bsn_mesh_byp_chk`` does); a
  flit reaching a failed router's input is seen only from its neighbours' side (the failed
  router's own bound monitor runs on its stopped clock); the route field of a head delivered on a
  bypass port is not checked (the router document does not state it); the mesh-level tests with
  every failed router position (``mesh_edge``/``mesh_server``) are not written.
* Node bypass supports one failed router (the specification's limit): every fault map with two
  or more bits is refused, although the circle topology would serve two failed routers that are
  not each other's bypass neighbour; a second detour would need a third layer of VCs.
* Node bypass with router clock gating: when a map is applied or removed while routers sleep,
  the bypassed NI's sleep handshake moves from its own router's controller to the bypass
  neighbour's (and back) with the NI's acknowledge as it was; not run with gating on (the
  bring-up check runs with gating off), so a handshake checker error or a held link there is not
  excluded.
* Node bypass is not in the register-block bench's own tests: the bench model knows
  ``FAULT_MAP`` and ``FAULT_STATUS`` (refusal, pending, refused, interrupt) so that its generic
  register tests hold; the bench never quiesces, so no map is applied there. That model part was
  typed in from the registers document by the designer of node bypass, not by an independent
  engineer.
* Node bypass costs while a map is applied: the high-QoS request class shares VC 0 until a
  detour turn, responses are deterministic (no adaptive VC selection), each target NI has one
  response packet open at a time (one VC's credit loop), and detours add up to two hops.
* Multicast invalidations: specified (``units/mcast``). Built in this tree: the registers
  (``MCAST_GROUP``, ``MCAST_STATUS``, ``IRQ_STATUS.MCAST_ERR``, error kinds 12 to 14), the
  initiator NI side (window decode, error cases, the multicast packet, unrolling while a fault map
  is applied) and B gathering in the reorder buffer, with unit tests (``make test LIST=rob``,
  ``LIST=regblock``, ``LIST=ini_ni_smoke``: ``rob b_gather``, ``regblock mcast``, ``ini_ni_mcast
  mcast``). Router replication, the invalidation ports and the top-level tests are other parts of
  the feature; the initiator NI's multicast packet has not met a router or an invalidation NI in
  any run of this tree.
* Multicast at the initiator NI: a narrow INCR write of more than one beat in the window (AWSIZE
  below the flit width) is not refused (the specification's table does not list it) and is sent
  with its beats at flit-width addresses, so its bytes land at other offsets at the
  invalidation port; the unit tests send flit-width writes only. The group set is read in the
  decode cycle from the ``noc_clk`` copy without a check that ``MCAST_STATUS.PENDING`` is low:
  software must poll it (``bsn_mcast_set_group``). A multicast write's B count is the popcount of
  its set at decode; it is not re-read when the fault map changes (the specification changes the
  map only while the fabric is quiesced).
* Error protection (units/ras): data parity, poison, header protection (generation, router
  check and route filter, NI checks and sinks) and error injection are built; the initiator NI
  response timeout with the ``gen`` bit is specified and has its registers (``RAS_CTRL.TO_EN``,
  ``RAS_TO``) without effect in this tree. The initiator NI's ``rsp_hdr_bad`` flag (a response
  of bad header) is connected to nothing: the reorder buffer still takes such a response, so a
  response whose ``tag`` or ``beat_ofs`` is corrupted is written into another slot or beat (data
  corruption) until the reorder buffer's ingress drops it. Two header errors at one target NI in
  one cycle (a bad decided header and a head on a response VC) count as one ``HDR_TGT``. An ARM
  for a node without an NI is never done. The bound checkers of the target NI report a flit on a
  response VC and a reserved packet type as errors (rules of good traffic), though the RTL sinks
  them; a test that injects such traffic fails there. The NI flit monitor of the top-level
  environment no longer checks ``hpar`` (it carries parity now, and the injection tests flip it).
  Multicast headers (packet type 6) are header errors at a target NI until multicast is built.
* Router clock gating: the router bench (``router``, ``router_edge``) holds ``bsn_router``
  without its gating controller and clock gate, so the sleep/wake handshake is tested in the mesh
  bench and at the tops only; a router-level test of the transmitter side (hold, acknowledgement
  and wake of one output port against flits in switch traversal) is not written.
* Fabric quiesce drain: the width and clock adapters are not part of the drain condition; on a
  synchronous port a response beat already handed from the NI to its adapter waits there while
  ``noc_clk`` is stopped (integration guide, Fabric quiesce).
* ``make mutants`` is not in CI: on all 30 rows it took 64 minutes of wall time and 2,710
  CPU-seconds on one build slot of the loaded machine (``make mutants``; README, CI time), past
  the half-hour aim of the whole CI run; a CI-sized form that reuses the test builds is not
  built. That run gave 29 killed and M27 invalid (its proof's file list was stale; fixed, see the
  test plan, Mutation testing, for its rerun). It ran on the tree before the AWATOP encodings
  moved into ``bsn_pkg``, which moved the lines of M12, M22, M23 and M31 by one (text unchanged).
  The rerun of M27 (with its proof), M12, M22, M23 and M31 on the merged tree had not run when
  this was written (waiting for a build slot), so M27 stays invalid in the table.
* Coverage (``make coverage``: ``make test`` on the builds with coverage, then the report) is not
  in CI (``make lint test elab formal``) and has not run over the
  server-mesh builds. Over every other list (242 tests): lines 99.3 percent, branches 97.6
  percent in total, but the report failed: ``rtl/adapter`` branches 89.8 percent on data from
  builds of two trees (a merge moved lines in the three adapter files; a point on a moved line
  counts twice), and 25 covergroup bins and checker cover properties missed without a listed
  reason, most of them reachable only at server-mesh (test plan, Code coverage, Results). It
  joins CI once a 16-router build with coverage has been made and timed and a run over every
  list passes the report.
* Coverage in the 16-router builds is not measured: their memory (the runner plans 7 GB each)
  and compile time with ``--coverage-line`` are unknown; an earlier ``top_server`` coverage
  build held 9.8 GB before it was stopped.
* ``make pnr-gate`` ``gate_top_edge`` (a top-level test on the synthesized edge-pair netlist) has
  never completed: its Verilator build of the flat netlist with the platform's cell models
  needed about 10.6 GB and 44 minutes; the build with the Liberty-view cell models
  (``syn/gate_cells.py``) has not run yet, so its memory and time are not measured. The same
  environment with the RTL top passes ``rand_rw`` (layout document).
* Formal: no proof of the target NI's class arbiter inside ``bsn_tgt_eject`` (its cell
  ``bsn_arb_2class`` is proved), nor of the response lanes' credit counter
  ``bsn_tgt_rsp_crd``.

Weaknesses found by tests, probes or review
-------------------------------------------

* Multicast checks of the router: ``bsn_router_input_chk`` turns its state, routing and
  credit-VC checks of a VC off while that VC holds a multicast flit (the multicast checker and
  the reference buffer cover it), so a unicast packet queued behind a multicast packet is
  checked by the reference buffer and the scoreboard only. ``bsn_router_mcast_chk`` reads no
  pending-set register of the RTL: it checks the pending set through its own model of the
  branches read; it takes ``vc_count`` as the entries held (freed at the last branch). Its
  service-order checks read the specification's order as: the first branch is the first
  pending port in E, W, N, S, L order, after a lost VA request the next pending port in that
  order cyclically; after a branch's tail only "a pending port" is checked. The router tests'
  destination sets take every node of the mesh, the channel-dependency test only the
  invalidation nodes' sets.
* ``bsn_router_mcast_chk``, read against a replicating router that is not in this tree: its
  "read offset 0 is a head" check also fires on the last branch's second flit (the offset stays
  0 while the last branch frees each flit), and its header-rewrite mask leaves out ``tpar``,
  which covers ``dst_mask``, so a router that corrects ``tpar`` for a rewritten mask (as the NIs'
  check needs) is flagged; the multicast document names hpar only. Found by reasoning on the
  router designer's branch; neither is fixed.
* Node bypass with clock gating: a failed router's gating controller keeps running after the map
  is applied, so its sleep handshake toward the bypass neighbour breaks (``sleep_ack`` on port E
  falls while ``sleep_req`` stays; found by a test at edge-pair, ``byp_cg``, on a branch not in
  this tree). The router document is to choose: hold a failed router's controller out of sleep,
  or apply a map only with every router awake.
* ``bsn_tile_link_mux_chk`` is written from the multicast document and the multiplexer's port
  list; it is bound in no build of this tree (the multiplexer is not in it).
* Target NI: counting the lanes' hold time from the last beat (the document's rule) made
  ``top_edge rand_rw`` seeds 1 and 4 fail on exclusive BRESPs and two read-data bytes; with the
  integrated hold time they pass; the cause is not found (test plan of the target NI).
* Target NI lanes: ``rsp_stream_loop6`` at server-mesh passes at 0.903 against 0.90 (the QoS
  ranking between the lanes costs streaming bandwidth); a B that arrives while both lanes are
  open splits a read into two packets; the hold time of 8 cycles is a choice, not derived.
* ``top_edge rob_adaptive``: its write condition (a split write on two paths arriving reversed)
  is met by 1 of 576 split writes at seed 1 with the read-write mix stimulus (0 at seed 6).
* ``mesh_edge credit_loop`` passes at 0.403 and ``mesh_server credit_loop`` at 0.802 against
  0.4 and 0.8: any lost cycle fails them.
* Router: a credit-waiting grant that is dropped still blocks speculative grants at its input and
  output port for that cycle.
* Exclusive accesses: a pass-through target issues an exclusive write alone (write throughput
  drops around it); more threads than ``TGT_EXCL_ENTRIES`` (8 and 4) looping load/store-exclusive
  can evict one another without bound; the downsizer may split a multi-beat FIXED exclusive wider
  than the NI port; the model refuses every exclusive that is not one aligned power-of-two block of
  at most 128 bytes, the design only those over 16 beats (untested difference).
* AXI5 atomics: the unit holds the atomic's whole 4 KB page and drains earlier writes before the
  read; it more than doubles the target NI (``bash syn/synth.sh tgt_ni``); an atomic that returns
  R takes two reorder slots, and later requests of its ID wait in both directions.
* Initiator NI: its ID tracker's registered compares rely on the lookup naming the input entry it
  came from (checked by ``bsn_ini_id_trk_chk``); the compare flops are not reset.
* Code coverage: Verilator 5.052 does not count an if or case arm of a function that ends in
  ``return``; such arms show as missed. Coverage in every test build costs about 40 to 50
  percent more compile CPU (router, top_edge) and up to about 80 percent more run time on short
  tests, hardly any on the long random ones; the ``rob`` pair was not measured (test plan, Code
  coverage, Cost).
* Width and clock adapter: the asynchronous upsizer's 19-entry response tracker bounds single-beat
  reads at 19 per round trip; an asynchronous downsizer (none ships) issues one NI beat per
  agent_clk cycle.
* Router: the VC allocator's priority manager works from the previous cycle's state; in random
  traffic the selection checker is weaker for heads queued behind a tail; the ``deadlock_cycle``
  tests stall every ejection while the adaptive cycle is full.
* Target NI: AW is issued when the request header is accepted, before its write data.
* Initiator NI: writes leave in AW order; a read passes a waiting read of another ID by one
  input-buffer entry only; the link ranks the request VCs by class, not by level within a class.
* QoS regulator: the specification does not say whether waiting before a commit counts toward the
  new urgency bound; stall-counter saturation is not simulated.
* Register block: a ``QOS_COMMIT`` written while one is pending takes the shadow set as it is at
  hand-over; an error logged before a clear has crossed from apb_clk is cleared with it (11.7 ns
  window); ``QOS_URG_BOUND_W`` is defined in two packages.
* Driver: run against the RTL by ``sw_driver`` at edge-pair only; AxQOS override, urgency
  escalation and a poll time-out are not called.
* Reorder buffer at edge-pair: the 128 x 66-bit data RAM maps onto two 128 x 64 macros.
* Q-Channel reset released in Q_STOPPED (QREQn low): an AXI request presented in the first cycle
  after reset can still be taken (the initiator NIs' AxREADY registers reset high, the quiesce
  hold acts from the second cycle), so the fabric is not drained while QACCEPTn is already low;
  not simulated (every test releases the reset with QREQn high; integration guide, fabric
  quiesce).
* Mesh bench clock-gating coverage: a flit arriving in REQ after some, not all,
  acknowledgements is not reachable as the bench first counted it (REQ only): a flit committed
  before the transmitter's hold either arrives before the other acknowledgements (two cycles
  after the request) or its wake aborts the request first, so it arrives in RELEASE; the bin
  now counts REQ or RELEASE. ``pm_phases`` failed on the REQ-only bin at both mesh sizes
  (``make test LIST=mesh``; every other bin reached, every packet and count checked); with the
  REQ-or-RELEASE bin it passes at both (clean-clone ``.ci/run``).
* ``top_server qch_clkstop`` (12 transactions per initiator, sized for run time) stops the clock
  once and sees no traffic after the exit (the traffic had completed); ``qch_drain`` there accepts
  2 requests (``make test``, list ``top``). At edge-pair 3 stops and 5 accepts, each resumed.
  ``top_server cg_race`` took 690 s and ``excl_adapters`` 783 s in one line each (clean-clone
  ``.ci/run``; ``excl_adapters`` then passed the 900 s per-test limit of the test runner on one
  machine and not on another): each now runs in two list lines of half its initiators or
  targets (``+part=``), which together cover every case of the one line.
* Clock crossings: metastability is not modelled and no CDC tool is run; Verilator is two-state,
  so X checks act only in the gate-level reset run.
* Verilator 5.052 runs the one-router tests wrong when the router is not inlined, so only the mesh
  and top builds keep it out of the inlining (``dv/builds/no_inline.vlt``); cause not isolated.
