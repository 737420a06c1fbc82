Error protection: data parity, poison, header parity and response timeout
=========================================================================

This section specifies end-to-end data parity with AXI5 poison, header protection, the initiator
NI's response timeout and the error-injection registers. It is the specification that the
top-level and unit tests are written from; the register fields are in ``doc/registers.rst``
(offsets 0x500-0x5ff) and the flat ports in ``doc/integration.rst``.

Terms: a *granule* is 64 bits of a data beat, bits ``[64g+63:64g]``; ``PAR_N`` = ``FLIT_W/64``
granules per flit (2 at server-mesh, 1 at edge-pair). *Even parity* of a bit vector is the XOR of
its bits, so that the vector together with its parity bit has an even number of ones.

Data parity and poison
----------------------

Link fields (``bsn_link_if``, beside ``data`` and ``side``):

===========  ==========  ==========================================================================
Signal       Width       Meaning
===========  ==========  ==========================================================================
``dpar``     ``PAR_N``   data flit: bit g is the even parity of granule g of ``data``
``poison``   ``PAR_N``   data flit: bit g is the AXI5 poison of granule g
===========  ==========  ==========================================================================

Both fields are zero on header flits and on a one-flit write response; only data flits (the W
beats of a write packet, the R beats of a read response) carry them. Routers, link registers and
the NIs' FIFOs and buffers carry both fields unchanged with the flit's data.

Generation (where data enters the fabric):

* Initiator NI, W path: at the NI's W input (flit width, after the width adapter), before the W
  FIFO: ``dpar[g]`` = ``^wdata[64g+:64]``, ``poison[g]`` = ``WPOISON[g]`` of the NI-side beat.
* Target NI, R path: at the R input from the subordinate, before the R skid buffer:
  ``dpar[g]`` = ``^rdata[64g+:64]``, ``poison[g]`` = ``RPOISON[g]``.

Check (where data leaves the fabric):

* Target NI, W out: on the NI's internal W channel, at the output of the write data buffer's W
  output FIFO (before the atomic unit, where a target has one), the NI recomputes the parity of
  every granule of ``WDATA`` and compares it with the carried ``dpar``. ``WPOISON[g]`` = carried
  ``poison[g]`` OR mismatch of granule g. Each W handshake with at least one mismatching granule
  is one data-parity error of kind ``DATA_W`` (log below). WDATA, WSTRB and the write's response
  are not changed. The atomic unit passes ``WPOISON`` of ordinary writes and ``RPOISON`` of every
  read unchanged; the write of an atomic it executes carries ``WPOISON`` set on every granule when
  any W beat of the atomic or any R beat of its read was poisoned, else zero.
* Target NI, R path: the R beat's parity and poison travel with the beat through the response
  lanes' beat buffers to the link; header flits and B flits carry zero.
* Reorder buffer, R out: the beat RAM stores ``dpar`` and ``poison`` with the data (below). At
  the R output toward the agent (flit width, before the width adapter) the NI recomputes the
  parity of each granule and drives ``RPOISON[g]`` = stored ``poison[g]`` OR mismatch of granule
  g. Each R handshake with a mismatch is one error of kind ``DATA_R``. RDATA and RRESP are not
  changed; a locally generated beat (DECERR, or SLVERR of a timed-out read) has ``RPOISON`` zero.
  The compare itself runs as the beat enters the reorder buffer's R output queue, which keeps
  the mismatch with the beat; ``DPAR_EN`` is applied in the cycle the beat is on R (section
  "Pipelining and timing").
* The check is enabled by ``RAS_CTRL.DPAR_EN`` (reset 1). With the check disabled the carried
  poison still passes to the port and no error is logged.

Reorder buffer RAM: each beat word is ``{poison, dpar, resp, data}``; the RAM width grows by
``2 x PAR_N`` bits (server-mesh 128 + 2 + 4 = 134 bits, edge-pair 64 + 2 + 2 = 68 bits). The RAM
is split in banks by the upper slot bits as before. The ASAP7 wrapper ``bsn_ram_1r1w`` picks the
macro with the least total area and pads the width to whole macros: a server-mesh bank (256
words x 134 bits) maps to 2 rows x 3 columns of ``fakeregfile_128x64``, 24 macros for the four
banks; an edge-pair bank (64 words x 68 bits) to 2 rows x 2 columns of ``fakeregfile_32x46``,
8 macros for the two banks. Both are the macro counts of the first release (130 and 66 bits
already needed the third and the second column). The target NI's write-data buffer stores the
same two fields with each beat: server-mesh 32 x 148 bits in ``bsn_ram_1r1w`` (4 columns of
``fakeregfile_32x46``, as before), edge-pair 32 x 74 bits in flops.

Poison across the width adapter (AXI5: one poison bit per 64 data bits, at least one):

* 32-bit agent port (upsizer to 64 or 128 bits): W: the NI-side granule's poison is the OR of the
  poison bits of the narrow beats packed into that granule of the wide beat. R: each 32-bit beat
  takes the poison of the 64-bit granule its lanes lie in.
* 64-bit agent port at the same NI width: poison passes bit for bit.
* 128-bit agent port to a 64-bit NI (downsizer): W: each 64-bit beat takes the poison bit of the
  granule of the wide beat it came from. R: the wide beat's granule g takes the poison of the
  64-bit beat that filled its lanes; a granule without active lanes on that beat has poison 0.
* The asynchronous FIFOs carry poison with the data; a synchronous port's bypass passes it.
* A narrow 64-bit transfer on a 128-bit port keeps the poison of the granule its lanes lie in.
* A granule without active lanes on a beat carries poison 0 (AXI5 poison describes the data of
  active lanes), at every converter and in both directions.

Poison that enters at an initiator's WPOISON arrives at the target port's WPOISON on the same
granules of the same beats; RPOISON from a subordinate arrives at the agent's RPOISON on the same
granules. With no error and no poison in, every WPOISON and RPOISON output is zero.

Header protection
-----------------

Fields (``doc/packets.rst``): ``hpar`` (bit 23) is the even parity of routing bits [22:0];
``tpar`` (bit 35) is the even parity of the header bits above the routing fields other than
``tpar`` itself: bits [127:24] of a request header, bits [63:24] of a response header (the upper
half of a response header is never sent).

* Generation: the initiator NI (requests) and the target NI (responses) compute both when the
  header is built, before the output register. The ejection at the initiator NI of a locally
  completed transaction builds no header.
* Routers rewrite the route field of each head. The outgoing ``hpar`` is the incoming ``hpar``
  XOR the parity of the old route XOR the parity of the new route, so an error in another routing
  field is still seen by every later check.
* Check at every router input: a head flit whose routing bits [23:0] have odd parity is a header
  error of kind ``HDR_RTR`` at (node, input port, VC). The check is in a separate module
  (``bsn_hdr_check``) beside the input unit's buffer-write stage and adds no cycle.
* Check at the NIs: the NI's ejection checks ``hpar`` and ``tpar`` of every packet it receives
  (both header flits at 64-bit flits), and also that the destination is its own node and the
  packet type belongs to the network it arrived on. Any failure is a header error of kind
  ``HDR_TGT`` (target NI) or ``HDR_INI`` (initiator NI) at (node, port L, VC).
* Enabled by ``RAS_CTRL.HPAR_EN`` (reset 1); disabled, no header error is logged and the router
  and NI act as for a good header.

Handling of a bad header (the fabric never hangs and no corrupted request reaches AXI):

* A router moves every packet on a real port. Before allocation the input unit's route is passed
  through a filter: a route that names a port not built at this router (values 5-7, or a port at
  the mesh edge) is replaced by the route of the route computation toward the packet's
  destination, limited to the mesh (a destination outside the mesh is taken as the nearest edge
  node): the XY port, or the fault-aware route while a node-bypass fault map is applied (router
  document, node bypass), and by port L when that port is not built. The lookahead route for the
  next router comes from the same destination fields, so the packet follows a real path to some
  node and is ejected there.
* The local port of a node without a network interface sinks every flit and returns its credit.
* The target NI sinks a packet with a header error: it takes every flit up to the tail, returns
  the credits, issues nothing on AXI and reserves no tracker entry or buffer space. The initiator
  NI drops a response packet with a header error (the transaction completes by the timeout).
* A packet whose header error goes unseen (an even number of flipped bits) is outside this
  specification.

Response timeout (initiator NI)
-------------------------------

* A prescaler in each initiator NI gives a tick every ``RAS_TO.PRESCALE + 1`` noc_clk cycles.
* Each reorder-buffer slot has a 4-bit counter (flops, one per slot, no RAM search), cleared when
  the slot is reserved and counting ticks while the slot waits for any response part. When it
  reaches ``RAS_TO.BOUND`` the slot expires: its missing beats (read) or its response (write) are
  completed locally with SLVERR and zero data, and the slot is released toward the agent in its
  ID order like any other response. An expired write completes only once the NI has taken every
  W beat of its part (a split burst: every part's), so its B (SLVERR) never comes before the
  write's WLAST handshake (AMBA AXI and ACE Protocol Specification, write response
  dependencies); every other locally completed B (decode error, refused multicast or exclusive)
  already follows its W beats. The timeout is therefore between ``BOUND x (PRESCALE + 1)``
  and ``(BOUND + 1) x (PRESCALE + 1)`` cycles after the reservation. ``BOUND`` = 0 or
  ``RAS_CTRL.TO_EN`` = 0 (reset) disables the timeout.
* Expiries are taken one per cycle, lowest slot first, from the per-slot expiry flags.
* Each slot has a 4-bit generation (``GEN_W``), its count of reservations modulo 16 (flops,
  incremented at every reservation), sent in the request's ``txn.gen`` (header bits 39:36; an
  atomic that returns R also sends its R slot's generation, bits 124:121); the target NI
  returns it unchanged in every response packet of that request. A response whose ``gen``
  differs from its slot's, or that arrives for a slot that has expired and not been reserved
  again, is late: it is sunk (credits returned), not written to the slot, and counted
  (``LATE``). A late response up to 15 reuses of its slot old is told from the slot's current
  transaction this way; one 16 or more reuses old is outside this specification (the bound
  must exceed the fabric's worst response time).
* An expiry is an error of kind ``TIMEOUT`` at (initiator node, port L, VC of the request).

Error log, counters and interrupt
---------------------------------

Kinds (``RAS_LOG.KIND``): 0 ``DATA_W``, 1 ``DATA_R``, 2 ``HDR_RTR``, 3 ``HDR_TGT``, 4
``HDR_INI``, 5 ``TIMEOUT``, 6 ``LATE``.

* Every detecting unit gives a one-cycle event with its kind, node, port and VC, from the common
  cell ``bsn_err_event`` (the registered pulse and the VC or class taken with it). A target NI
  has two ``HDR_TGT`` sources: its request header check and a head arriving on a response VC (a
  response whose destination was corrupted, sunk), so that both in one cycle count two. A
  collector in the noc_clk domain registers all events; when several arrive in one cycle the
  first in the order (kind, node, port) is logged. The log holds the first error since its clear
  (``RAS_LOG``: VALID, KIND, NODE, PORT, VC), and one 16-bit saturating counter per kind counts
  every event (several in one cycle count several). ``DATA_W`` and ``DATA_R`` events log port L
  and VC 0 (the data is checked after it has left its VC).
* Writing 1 to ``RAS_LOG.VALID`` clears the log and all counters.
* Interrupt status bits (W1C, each with an enable in ``IRQ_ENABLE``): 3 ``DPAR`` (a data parity
  error), 4 ``HPAR`` (a header error), 5 ``TIMEOUT``, 6 ``LATE``. Bit 7 is reserved.
* Log, counters and status reach the APB registers through the handshake snapshot, about six
  cycles of each clock after the event.

Error injection
---------------

``RAS_INJ`` selects an NI by node (``NODE``), a kind (``KIND``: 0 data parity, 1 ``hpar``, 2
``tpar``) and, for data parity, a granule (``GRAN``). Writing 1 to ``ARM`` arms it. The selected
NI inverts the chosen generated bit of the next flit of that kind that it sends (an initiator NI
its next W beat or request header; a target NI its next R beat or response header), once, and
sets ``RAS_INJ.DONE``; a new ARM clears DONE. The design is otherwise unchanged: the flipped bit
is detected downstream like a real error.

The fields written with ARM are the ones it injects with: one APB write of ``NODE``, ``KIND``,
``GRAN`` and ``ARM`` together arms the new node with the new kind and granule. An ARM that cannot
inject, for a node without an NI (or outside the mesh) or of ``KIND`` 3, injects nothing and
completes at once: ``DONE`` is set as for a done injection (software tells the cases apart by
the fields it wrote). An ARM for one NI while another is still armed leaves that other NI armed
until its next flit of the kind (one ARM at a time is expected).

Implementation: the register block gives the ARM pulse in noc_clk one cycle after its settings
bundle arrives, in the first cycle in which ``NODE``, ``KIND`` and ``GRAN`` show the bundle's
values. ``bsn_noc`` gives the pulse only to the NI of node ``NODE``, ORs the done pulses of all
NIs into ``RAS_INJ.DONE``, and gives the done pulse itself one cycle after an ARM for a node
without an NI. Each NI has one ``bsn_ni_inj`` at its output register: it holds the kind and
granule of the last ARM, inverts the bit in the flit as it is loaded, and pulses done one cycle
later; an ARM of ``KIND`` 3 does not arm it and gives done in the next cycle. With one granule
per flit (64-bit flits) ``GRAN`` is ignored.

Pipelining and timing
---------------------

Parity of a granule is a 6-level XOR tree. Generation sits in the cycle of the NI's input
register (W accept, R skid). The target NI's W check sits on the registered output of the write
data buffer's W FIFO toward AXI. The initiator NI's R check sits before the reorder buffer's R
output queue, on the RAM word read and on the bypass beat, so that the R port sees the queue's
entry selection and only the enable's AND and an OR before ``RPOISON``: the output budget of a
port whose AXI channels pass combinationally through the QoS regulator leaves too little time
for the XOR tree after the queue (layout document). Neither moves an event by a cycle. The
router's header check is one XOR tree beside the buffer-write stage and drives only the error
event register and the route filter that feeds the existing route register. No stage adds a
cycle to a first-release latency.

Verification run by the designer
--------------------------------

The tests of these functions were written from this specification by another engineer. What
ran on the header-protection and injection tree (2026-12-20): ``make lint-verilator lint-slang
format-check`` and ``make elab`` clean on both tops; ``bash dv/scripts/run_tests.sh router``: 26
passed; ``router_smoke``: 2 passed once its bench expected the ejected head's ``hpar``
regenerated (it expected it unchanged, against this specification); ``tgt_ni_smoke
ini_ni_smoke``: 17 passed, 3 known failures (``tgt_ni_smoke``, as before); ``top_edge`` lines ``par_inject``,
``poison_rw`` (both lines), ``ras_regs``, ``zero_load_rw``, ``decerr_read``, ``decerr_write``
and ``rand_rw`` seeds 1 to 4: all passed; ``top_edge hdr_timeout``: fails, as it must without
the response timeout: the first case's request is sunk at the target NI and never completes,
and the test's watchdog ends the run (no handshake for 50,000 cycles), so its later cases and
its log and count checks did not run. The unit benches run the NIs' header checks enabled (their
headers carry generated ``hpar`` and ``tpar``) and inject nothing. Not run: the server-mesh tops,
the mesh lists, a directed test of the route filter and of the NI sinks (no test drives a header
with a corrupted route or destination). ``bash syn/synth.sh router tgt_ni ini_ni``: see the
README (results: every unit above its floor on this tree).

Response timeout, on the tree that adds it (2026-12-20): ``make lint-verilator lint-slang
format-check`` and ``make elab`` clean on both tops; ``bash syn/synth.sh ini_ni`` +143.7 ps
(initiator NI document). ``top_edge rsp_timeout``: the timed-out read completes SLVERR 156 (seed 1) and 159 (seed 2)
cycles after its address handshake, inside the window of 144 to 220; the test fails after it
(known issues: a slow page that the follow reads share at seed 1, and a slot reserved twice
before its late response arrives, outside this document). ``top_edge hdr_timeout`` fails as
header protection and injection are not built. Not run on this tree when this was written: the
reorder buffer and initiator NI unit lists, the other ``top_edge`` lines of ``top.list``, any
``top_server`` line.

Slot generation, injection ARM, error-event cell and test corrections (2026-12-20): ``make
lint-verilator lint-slang format-check regs-check sw-check`` clean, ``make elab`` clean on both
tops. ``bash dv/scripts/run_tests.sh`` on the server-mesh lines ``zero_load_rw``,
``decerr_read``, ``decerr_write``, ``slverr``, ``read_stream``, ``amo_rand``, ``par_inject``,
``hdr_timeout``, ``rsp_timeout``, ``poison_rw`` and ``ras_regs`` of ``top.list``: 9 passed
(``par_inject`` among them), ``hdr_timeout`` stopped at the 900 s limit and ``rsp_timeout``
failed (known-issues document). ``bash dv/scripts/run_tests.sh regblock rob rob_smoke
tgt_ni_smoke ini_ni_smoke``: ``regblock`` 24 of 24 passed (``ras_inj`` on both builds among
them), ``rob`` 16 of 16, ``rob_smoke`` (server-mesh and edge-pair builds) 8 of 8; the
``rob_smoke_asap7``, ``tgt_ni_smoke`` (with the new ``sink_bad``) and ``ini_ni_smoke`` results
had not come when this was written. Not run then (no build slot free): the ``top_edge`` lines of ``top.list``, ``router_smoke`` (with the new
``route_filter``) and the router lists. Synthesis after these changes had not finished when
this was written.

Joined with multicast at the initiator NI and the register block (2026-12-20): ``make
lint-verilator lint-slang format-check regs-check sw-check`` and ``make elab`` clean on both
tops. ``bash dv/scripts/run_tests.sh`` on the ``top_edge`` lines ``zero_load_rw``,
``poison_rw`` (both lines), ``par_inject``, ``hdr_timeout``, ``rsp_timeout``, ``ras_regs`` of
``top.list`` and the four ``top_edge`` lines of ``top_random.list``: 10 of 11 passed;
``par_inject`` failed on a read of the 32-bit port that the upsizer does not pack
(non-modifiable): the test expected poison on its second beat, which comes from a clean target
beat (adapter document, R); with the test's expectation corrected ``par_inject`` (seeds 1 to 3),
``hdr_timeout``, ``rsp_timeout`` (seeds 1 and 2) and ``ras_regs`` passed. ``hdr_timeout``: the
18 cases complete SLVERR 199 to 243 cycles after their address handshake (window 192 to 284);
``rsp_timeout``: the timed-out reads 152 to 178 cycles (window 144 to 220) and 203 to 243
cycles (window 192 to 316). Unit lists: ``regblock`` 26 of 26, ``rob`` 18 of 18, ``rob_smoke``
9 of 9, ``ini_ni_smoke`` 2 of 2, ``tgt_ni_smoke`` 16 passed (``sink_bad`` among them) and the 3
known failures; ``router_smoke`` 2 of 4: ``route_filter`` fails at both builds on the router's
input bound checker (known-issues document); ``ini_ni_mcast mcast`` failed on its bench, whose
write responses carried a one-bit generation (corrected to ``gen_t``, it passes). ``bash syn/synth.sh
ini_ni tgt_ni router regblock``: initiator NI +186.8 ps, target NI +96.7 ps (worst path from
``fault_cfg`` to a tracker entry's head flag), router +191.5 ps, register block +251.6 ps
(noc_clk), all above the +80 ps floor.

Status of this release
----------------------

Built and in both tops: link fields, data parity generation, carriage and check, poison end to
end through the adapters and the target NI's atomic unit, the ``DATA_W``/``DATA_R`` log,
counters and interrupt; header protection: ``hpar`` and ``tpar`` generation at both NIs, the
router header check (``bsn_hdr_check``, ``HDR_RTR``), the route filter and the ``hpar``
correction, the target NI's check and sink (``HDR_TGT``), the initiator NI's check
(``bsn_ni_hdr_check``, ``HDR_INI``) and its sink of request-network flits, the sink of a node
without an NI; error injection (``RAS_INJ``); the response timeout with the generation bit (sent
by the initiator NI, echoed by the target NI, also for the read response of an atomic), the
late-response drop, the drop of a response of bad header in the reorder buffer's ingress (from
the initiator NI's ``rsp_hdr_bad`` flag), and the ``TIMEOUT``/``LATE`` events into the log,
counters and interrupt (reorder buffer section "Response timeout and dropped responses").
``doc/known_issues.rst`` lists what remains.
