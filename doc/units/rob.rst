Response reorder buffer (bsn_rob)
=================================

``bsn_rob`` sits inside the initiator NI. It reserves space for every request packet before the
request path injects it, sinks the response flits of the network, restores AXI order per ordering
stream and drives the AXI R and B channels of the initiator port. All of it runs on ``noc_clk``
(``clk``) with the active-high synchronous reset ``rst``.

Parameters
----------

============  =========  ==================================================================
Parameter     Default    Meaning and legal range
============  =========  ==================================================================
``ENTRIES``   64         Slots, also the number of network tags. Power of two, 4 to 64
                         (``2**TAG_W``; the data RAM needs two banks or more, below).
                         edge-pair: 8, server-mesh: 64.
``FLIT_W``    128        Flit payload width, also the AXI data width. 64 or more (a response
                         header is one 64-bit flit).
``ID_W``      8          AXI ID width, 1 or more.
``STREAMS``   16         Ordering streams per direction (ID-tracker slots). Power of two, 2 to
                         16 (``2**STREAM_W``).
============  =========  ==================================================================

Illegal values stop elaboration with ``$error``; so do ``bsn_rob_if`` and ``bsn_link_if``
instances whose ``ENTRIES``, ``ID_W``, ``STREAMS`` or ``FLIT_W`` differ from the unit's. Derived
widths: ``SLOT_W = log2(ENTRIES)``, ``STREAM_IDX_W = log2(STREAMS)``,
``BEAT_W = log2(MAX_PKT_BEATS) = 4``.

Ports
-----

``clk, rst``
  Clock and synchronous reset.
``slot`` (``bsn_rob_if.rob``)
  Slot offer, allocation, local decode-error completion and retirement (contract below).
``net_in`` (``bsn_link_if.rx``)
  Response flits from the local router, with the credit return.
``hdr_bad``
  Header check of the head flit on ``net_in`` in the same cycle: 1 drops the packet (section
  "Response timeout and dropped responses"). Default 0.
``to_en``, ``to_prescale`` (16 bits), ``to_bound`` (4 bits)
  Response timeout settings (``RAS_CTRL.TO_EN``, ``RAS_TO.PRESCALE``, ``RAS_TO.BOUND``, on
  ``clk``). Default 0 (timeout off).
``tmo_valid``, ``tmo_vc``, ``late_valid``, ``late_vc``
  One-cycle error events: a slot expired (the request VC of its packet), a late response packet
  was dropped (the response VC it arrived on).
``rid, rdata, rresp, rlast, rvalid, rready``
  AXI4 R channel of the initiator port (``rdata`` is ``FLIT_W`` bits).
``rpoison_carried``, ``rpar_mismatch`` (``FLIT_W/64`` bits each, at least one)
  With each R beat, per 64-bit granule: the poison stored with the beat, and the mismatch of the
  beat's data parity against the parity stored with it (section "Data protection"; the check
  enable is not applied).
``bid, bresp, bvalid, bready``
  AXI4 B channel of the initiator port.

Terms
-----

Slot
  One entry per request packet: the state of the packet's response and room for up to
  ``MAX_PKT_BEATS`` = 16 read beats. The slot index is the packet's network tag
  (``txn_hdr_t.tag``).
Stream
  The ordering stream of a slot, ``alloc_stream``, per direction. Read slots are ordered in the
  R stream of that index, write slots in the B stream of that index; R stream 3 and B stream 3
  are unrelated. All slots of one stream carry the AXI ID of that stream.
Transaction
  One AXI burst: one or more consecutive slots of one stream, the last one allocated with
  ``alloc_last``. A read transaction is one R burst with one RLAST; a write transaction gives one
  B.
Head
  The oldest slot of a stream that has not released all of its beats (R) or its response (B).

Slot interface contract
-----------------------

- Offer: ``free_valid`` and ``free_slot`` are registers. ``free_slot`` is the lowest-numbered
  free slot; ``free_valid`` is low only when no slot is free. After reset ``free_valid`` is high
  from the first cycle with ``rst`` low, and ``free_slot`` is 0.
- Allocation: ``alloc_valid`` in a cycle with ``free_valid`` high takes ``free_slot`` with the
  attributes ``alloc_write``, ``alloc_id``, ``alloc_stream``, ``alloc_len`` (beats - 1 of the
  packet, reads only; ignored for writes), ``alloc_last``, ``alloc_decerr`` and ``alloc_slverr``.
  The slot is busy from the next cycle, and in that next cycle the offer already shows another
  free slot (or ``free_valid`` low): one allocation per cycle is sustained. ``alloc_valid`` while
  ``free_valid`` is low is illegal and is ignored.
- The request path allocates the slots of one transaction in order and consecutively within
  their stream (no other slot of the same stream and direction between them), and injects the
  request only after the allocation.
- Local read DECERR (``alloc_decerr`` and not ``alloc_write``): the slot is complete at
  allocation. It releases ``alloc_len + 1`` beats with ``rdata`` = 0 and ``rresp`` = DECERR in
  its place in the R stream; no flit arrives for it.
- Local write DECERR (``alloc_decerr`` and ``alloc_write``): the slot completes with DECERR when
  ``lerr_valid`` names it in ``lerr_slot`` (after the NI has drained the W beats). ``lerr_valid``
  for a slot that is not such a write slot is illegal.
- W beats taken: ``wtaken_valid`` names in ``wtaken_slot`` a write slot whose part has taken
  every W beat and left the NI (at most one per cycle, at the earliest the cycle after the
  allocation); only an expired write waits for it (section "Response timeout and dropped
  responses").
- Local error code: with ``alloc_decerr``, ``alloc_slverr`` = 1 (an exclusive access the NI
  refused) makes the local read beats and the local write B SLVERR instead of DECERR; the slot
  is otherwise handled as above.
- Generation: ``free_gen`` (with ``free_slot``) is the generation (``GEN_W`` = 4 bits) the
  offered slot takes when it is allocated; the request path sends it in the request's ``txn.gen``. ``alloc_vc`` is
  the request VC of the packet (0 normal, 1 high), kept for the slot's TIMEOUT event.
- Retirement: ``retire_r_valid`` (with ``retire_r_stream``) pulses for one cycle, one cycle after
  the R handshake of the slot's last beat (``alloc_len + 1`` beats released; this is RLAST only
  for the slot allocated with ``alloc_last``). ``retire_b_valid`` (with ``retire_b_stream``)
  pulses one cycle after the B handshake of a slot allocated with ``alloc_last``, and for a write
  slot without ``alloc_last`` one cycle after its merged internal entry leaves the B output queue
  (below). Each slot retires exactly once; ``retire_r_valid`` and ``retire_b_valid`` may pulse in
  the same cycle. The slot is free (it may be offered) from the cycle after its retire pulse.

Network input
-------------

- Flits arrive only on the response VCs 2 (escape) and 3 (adaptive); packets of the two VCs
  interleave flit by flit, so the ingress keeps its packet state per VC: the current slot and the
  beat index of the next data flit. The response VC number is ``vc[0]`` (VC 2 gives state 0, VC 3
  state 1).
- Read response: head flit ``rsp_hdr_t`` (bits [63:0]; ``pkt_type`` = PKT_RD_RSP,
  ``txn.tag`` = slot, ``beat_ofs`` = index within the slot of the packet's first beat), then one
  flit per R beat: ``data`` = RDATA, ``side[1:0]`` = RRESP, the last one of type TAIL. Beat
  ``beat_ofs + k`` is the k-th data flit of the packet.
- Write response: one HEAD_TAIL flit ``rsp_hdr_t`` with ``pkt_type`` = PKT_WR_RSP, ``txn.tag`` =
  slot and the response in ``resp``.
- A read slot may be answered by several packets (the target NI splits a response where the
  subordinate interleaved read data), each with its own ``beat_ofs``, in any order, on either VC;
  together they carry each beat 0..``alloc_len`` exactly once. A write slot receives exactly one
  write response. ``txn.stream`` of the header is not used: the slot's stream is the one given
  at allocation.
- A response whose ``txn.gen`` differs from its slot's generation, or whose slot has expired
  and not been allocated again, is late; a packet with ``hdr_bad`` is bad. Both are sunk
  (section "Response timeout and dropped responses").
- Credits: one credit per received flit, on the flit's VC, registered: a flit on ``net_in`` in
  cycle t gives ``crd_valid`` = 1 and ``crd_vc`` = its VC in cycle t+1. The buffer never
  backpressures (space for every response was reserved at allocation), so the flit is consumed
  in the cycle after it arrives and the credit returns at once. At most one flit arrives per
  cycle, so at most one credit is returned per cycle.

Microarchitecture
-----------------

The unit is split into ``bsn_rob`` (top, data RAM, wiring), ``bsn_rob_ingress`` (input register,
credit return, per-VC packet state), ``bsn_rob_slots`` (free map, offer, slot attributes, write
completion), ``bsn_rob_beats`` (beat-valid map and per-slot release state), ``bsn_rob_order``
(per-stream order list, one instance for R and one for B), ``bsn_rob_rel_r`` (R arbitration,
bypass, R output queue, R retirement), ``bsn_rob_tmo`` (response timeout and slot generations)
and ``bsn_rob_rel_b`` (B merge, B output queue, B
retirement).

Slot state (flops)
~~~~~~~~~~~~~~~~~~

Per slot: free bit (reset to 1), and, written at allocation, write flag, AXI ID, stream, length
(``alloc_len``), last flag, DECERR flag, order-list next pointer; for reads the 16-bit beat-valid
row, the release beat (index of the next beat to release, 0 at allocation), a registered
ready bit and a registered bypass bit; for writes the done bit and the 2-bit response. Only the
free bits, the list valid bits, the bypass bits, pipeline valid bits, counters and arbiter
pointers are reset; every other per-slot field is written at allocation before it is read, so
it needs no reset.

Data RAM
~~~~~~~~

``RAM_BANKS`` instances of ``bsn_ram_1r1w`` (4 from 32 slots, else 2), selected by the upper
slot bits, each of ``ENTRIES / RAM_BANKS * 16`` rows of ``FLIT_W + 2`` bits: in the bank of its
slot, row ``{lower slot bits, beat}`` holds ``{RRESP, RDATA}`` of that beat. Each bank has its
own read address, an AND-OR of the grant over the stream heads in that bank, so one address net
loads only one bank's macros (at server-mesh, 6 of the 24 ``fakeregfile_128x64`` macros; the
macro count is that of one 1024-row RAM); the bank of a read is registered and selects the read
data in the next cycle. A received beat is written to the bank of its slot. Every received R beat
is written in the cycle after it arrives on ``net_in`` (one write per cycle at most). A beat is
read at the earliest in the cycle after its write, so the RAM never sees a read of the row being
written. A row is written once per allocation of its slot and read at most once, after its write; a
slot is freed only after its last beat has left the R output queue, so a row is never overwritten
before it was read.

Beat-valid map
~~~~~~~~~~~~~~

``ENTRIES x 16`` flops: bit ``(slot, beat)`` is set in the cycle the beat is written to the RAM
and readable from the next cycle; the row is cleared at allocation (set to all ones for a local
read DECERR slot). Per slot, a registered ready bit holds "the beat at the release beat is in
the RAM": it is computed from the next values of the map row and of the release beat (a 16:1
selection per slot, with the incoming beat and the slot's own release as late inputs), so the
release logic sees one bit per slot and searches no RAM.

Per slot, a registered bypass bit holds "the beat in the ingress register is the release beat of
this slot". It is computed one cycle ahead from the flit entering the ingress register (its
slot and beat index from the next VC state, given by the ingress as ``nxt_valid``,
``nxt_slot``, ``nxt_idx``) and from the next release beat, again for both outcomes of the
slot's release, so the bypass check of the release decision is one registered bit per slot and
does not start at the ingress register. The ingress also registers the slot and beat index of
the beat it presents, instead of selecting them from the VC state.

Order lists
~~~~~~~~~~~

Per direction one linked list per stream in flops: a next-slot array (``ENTRIES x SLOT_W``) and
per stream head, tail and a non-empty bit. Allocation appends the slot at the tail (an empty
stream gets it as head and tail); a release removes the head (the head moves to its next slot,
or the stream becomes empty). An allocation into a stream whose only slot leaves in the same
cycle makes the new slot head and tail. The next pointer of the head is always written before
it is followed, because a successor is appended at least one cycle before the head can leave.
Each head is also held as a registered one-hot vector of ``ENTRIES`` bits (the next head's
candidates, the pushed slot and the successor of the popped head, are decoded before the late
push and pop select among them), so the R release reads the head's per-slot state with an
AND-OR and no decoder. The B release uses the encoded heads only. The B list takes its push
one cycle after the allocation, from registers (slot, stream, valid): the push stream comes
late from the request path, and a write slot's completion only waits for the head (its response
arrives many cycles after the allocation, and a local DECERR completion after its W beats), so
no B latency of the table below changes. The next pointer of every non-empty stream's tail is
written each cycle with the offered slot (``free_slot``, a register): a tail's next pointer is
never followed, so the write is harmless when nothing is appended, and when a slot is appended
its predecessor keeps the pointer, as it is no longer a tail. The write enables are decoded from
the registered tails alone; the push, which comes late from the request path, is not on them.

R release
~~~~~~~~~

- A read slot releases its beats in order, 0 to ``alloc_len``, only while it is the head of its
  R stream: per stream, slots are released in allocation order; streams are independent.
- Cut-through: the head releases each beat as soon as that beat and all earlier beats of the
  slot have arrived; it does not wait for the rest of the slot.
- Split bursts: the slots of one transaction are consecutive in the stream, so their beats leave
  as one burst. RLAST is 1 only on the last beat (``alloc_len``) of the slot allocated with
  ``alloc_last``.
- Request of stream s in a cycle: its head exists, and its next beat is in the RAM (the slot's
  ready bit) or is the beat in the ingress register (the slot's bypass bit, with no RAM read
  issued in the previous cycle; bypass, below), and the R output queue has a free credit. The
  ready and bypass bits of the head are each one AND-OR over the stream's one-hot head; the
  RAM-read gate of the bypass is applied per stream after it.
- The release decision reaches the per-slot release state as a one-hot vector: slot e releases
  when it is the head of its stream and its stream (``slot_stream``) is the granted one, a 4-bit
  compare per slot against the encoded grant. The encoded granted slot and release beat drive
  the bank read addresses (below), and the slot of a RAM read in flight is registered as a
  one-hot vector from the release vector (encoded after the register for the queue entry), so no
  register loads the RAM read address nets.
- Arbitration between streams (``bsn_arb_prio`` over ``STREAMS`` with a priority register):
  AXI4 allows R beats of different IDs to interleave, but this unit keeps a burst together
  whenever it can. After a beat that is not RLAST the priority stays on the granted stream, so
  the burst continues as long as its next beat is ready. After an RLAST beat the priority moves
  to the stream after the granted one (round-robin). If the burst in progress has no ready beat
  (a missing beat) in a cycle, the next requesting stream in round-robin order from it gets the
  beat, and the priority moves to that stream: R data of different IDs then interleaves at beat
  granularity, only when a burst is stalled by a missing beat. The priority register resets to
  stream 0.
- One beat is released per cycle at most: either read from the RAM (issued in cycle t, data in
  cycle t+1, pushed into the R output queue at the end of t+1) or taken from the ingress
  register (bypass: pushed at the end of t).
- Bypass: a received beat that is in the ingress register in cycle t is pushed directly into the
  R output queue in cycle t when its slot is the head of its R stream, its beat index is the
  slot's release beat, the stream wins arbitration, and no RAM read was issued in cycle t-1 (so
  that the queue takes at most one beat per cycle). The beat is also written to the RAM, and its
  valid bit is set, though it is never read. A beat that misses the bypass is read from the RAM
  in a later cycle.
- R output queue: ``bsn_fifo`` of 4 entries ``{poison, parity mismatch, RDATA, RRESP, RID,
  RLAST, slot-end, slot, stream}``; ``rvalid`` = queue not empty and the R outputs are the
  oldest entry, so they are stable while ``rvalid`` and not ``rready``. ``rlast`` is the oldest
  entry's flag ANDed with ``rvalid``: the queue entries carry no reset, and RLAST, a control
  output, is known (low) from reset on, whatever the entries hold. ``rid``, ``rdata`` and
  ``rresp`` are data and are not defined while ``rvalid`` is low. Space is counted with a credit
  counter of 4, decremented at each release decision and incremented at each R handshake, so a
  RAM read never finds the queue full; with ``rready`` high the queue sustains one beat per cycle.
- Local read DECERR slot: its beats are released through the RAM path with ``rdata`` = 0 and
  ``rresp`` = DECERR.

B release and write merge
~~~~~~~~~~~~~~~~~~~~~~~~~

- A write slot is done when its write response flit has been received (response = the flit's
  ``resp``) or, for a local DECERR write, when ``lerr_valid`` names it (response DECERR).
- B gathering (multicast, section Initiator NI of the multicast document): a write slot is
  allocated with ``alloc_bcnt``, the number of write responses it waits for (the destinations of
  a multicast write, 1 for every other write; 0 is taken as 1), held in a 5-bit count per slot in
  flops (``bsn_rob_slots``) beside a 2-bit merged code that starts at EXOKAY. Each write response
  flit of the slot's tag merges its ``resp`` into the code with ``bsn_pkg::resp_merge`` and
  counts down; the one that finds the count at 1 makes the slot done, so no B is released before
  the last response. A slot of one response takes that response's code unchanged (EXOKAY of an
  exclusive survives). The response timeout expires a gathered slot as any other (SLVERR), and a
  response arriving after the expiry is dropped as late by the ingress (its slot has expired).
- Stage 1: among the B streams whose head is done, a round-robin arbiter (``bsn_arb_rr``,
  advanced at each grant) grants one per cycle while the B output queue has a credit; the head
  of the granted stream is removed.
- Stage 2 (next cycle): the slot's response is merged into the stream's response accumulator
  with ``bsn_pkg::resp_merge`` (the accumulator starts at EXOKAY, the identity of the merge).
  A slot without ``alloc_last`` enters the B output queue as an internal entry and the
  accumulator keeps the merged value; the slot with ``alloc_last`` enters it with the merged
  response of all parts of its transaction, as a B entry, and the accumulator returns to EXOKAY.
- B output queue: ``bsn_fifo`` of 4 entries ``{BID, BRESP, B entry flag, slot, stream}`` with a
  credit counter of 4. ``bvalid`` = the oldest entry is a B entry. An internal entry at the head
  leaves without a handshake in one cycle (its slot retires); a B entry leaves on
  ``bvalid && bready``. So one B is given per transaction, after its last part, with the worst
  response of its parts (DECERR > SLVERR > OKAY; EXOKAY only if every part returned EXOKAY), and
  ``retire_b`` pulses at most once per cycle.

Free slot list
~~~~~~~~~~~~~~

A free bit per slot. The next free map is the current one, less the slot taken by this cycle's
allocation, plus the slots of the registered retire pulses (at most one read and one write slot
per cycle); a find-first-set over it gives the next ``free_slot`` register and its OR the next
``free_valid``. An allocation and two frees can happen in one cycle. The search runs from
registered state only, twice in parallel: over the free map with the frees, and over the same
map less the offered slot (``free_slot``). ``alloc_valid``, which the request path decides in the
same cycle, only selects which result is registered, so it is not in series with the search.

Response timeout and dropped responses
--------------------------------------

``bsn_rob_tmo`` implements the response timeout of the error-protection document:

- Prescaler: a 16-bit counter gives a registered tick every ``to_prescale + 1`` cycles.
- Waiting: a slot waits while it is busy, is not a local DECERR slot, has not expired and still
  misses a response part: a read beat in 0..``alloc_len`` whose beat-valid bit is clear, or the
  write response. This is one AND-OR over registered state per slot.
- Counter: 4 bits per slot in flops, cleared at allocation, counting ticks while the slot waits,
  up to ``to_bound``. The tick that finds the counter at ``to_bound`` (or above, if the bound
  was lowered) makes the slot due, so ``to_bound + 1`` ticks after the allocation: the slot is due
  between ``BOUND x (PRESCALE + 1)`` and ``(BOUND + 1) x (PRESCALE + 1)`` cycles after it.
  ``to_en`` low or ``to_bound`` zero (registered) makes no slot due.
- Expiry: a find-first-set (``bsn_arb_prio``) over the due flags of the waiting slots selects the
  lowest one per cycle into a one-hot register; in the next cycle the selected slot expires if it
  still waits (a response that completed it in between wins, and no timeout is reported). The
  expiry sets the slot's expired flag and gives ``tmo_valid`` one cycle later. A due slot is
  taken two cycles after its due tick.
- Completion: an expired write slot is done with SLVERR, in its expiry cycle or, while the NI
  still takes W beats of its part, in the cycle ``wtaken_valid`` names it (the part has left the
  NI: every beat sent or drained, every multicast copy sent; a registered flag per slot, cleared
  at allocation, keeps an earlier one), and releases its B through the B merge like any other.
  Non-last parts of a split write are held the same way, and the B leaves with the last part,
  so it never precedes the write's WLAST handshake. From its expiry on, an expired read slot's ready bit is set for every beat;
  a beat that is not in the RAM is a fill beat (a registered fill bit per slot beside the ready
  bit): it is released through the RAM path in R order and leaves with zero data, SLVERR, zero
  poison and no parity mismatch. Beats received before the expiry leave with their data.
- Generation: ``GEN_W`` = 4 bits per slot (flops), reset to 0 and incremented modulo 16 at each
  allocation; ``free_gen`` is the offered slot's generation plus one.
- Drop at the ingress: when a response header is in the input register, it is late if its gen
  differs from the slot's, if the slot has expired, or if the slot expires in this cycle; with
  ``hdr_bad`` (registered with the flit) it is bad. Either sets the drop flag of its VC (one per
  response VC, set or cleared by every header of the VC); the expiry of the slot whose packet is
  in progress on a VC sets that VC's flag, so the rest of the packet is dropped and the beats
  written before the expiry stay. A dropped packet's flits return their credits but present no
  beat and no write response, and do not enter the bypass check. A late header gives
  ``late_valid`` one cycle later (one event per late packet); a bad header gives none.
- A late response 16 or more reuses of its slot old (a multiple of 16) matches the slot's
  generation again and is outside the specification (the bound must exceed the fabric's worst
  response time); one up to 15 reuses old is told apart and dropped.

The timeout adds no cycle to any response path: the per-slot state is registered, the expiry is
a registered one-hot vector, and the drop decision uses the header in the input register as the
VC state already does.

Data protection
---------------

The ingress register takes ``{poison, dpar}`` of every R beat with its data; the data RAM word is
``{poison, dpar, RRESP, RDATA}`` and the bypass carries the same fields. The data parity is
compared where a beat enters the R output queue: the even parity of each granule of the beat in
the ingress register (bypass) and of the RAM word of the read bank (RAM path) is compared with
its ``dpar``, and the queue entry keeps the poison and the per-granule mismatch in place of the
parity, so ``rpoison_carried`` and ``rpar_mismatch`` leave with their beat from the queue's entry
selection. A beat that the unit makes itself (local DECERR, fill beat of an expired slot) has
zero poison and no mismatch. The initiator NI drives RPOISON and the ``DATA_R`` event from these
outputs with the check enable (initiator NI document, Data protection); the RAM mapping is stated
in the error-protection document.


Latency (zero load, cycles of ``clk``)
--------------------------------------

=========================================================  =======================================
Event                                                      Result
=========================================================  =======================================
flit on ``net_in`` in cycle t                              its credit in cycle t+1
read response head flit in cycle t, first beat in t+1,     first R beat valid (``rvalid``) in
slot at the head of its R stream (bypass)                  cycle t+3
R beat on ``net_in`` in cycle t that misses the bypass     earliest ``rvalid`` with it in t+4
head slot's release: beat released in cycle t (bypass or   next beat of the stream released in
RAM issue)                                                 t+1 when ready (one beat per cycle)
local read DECERR allocated in cycle t, head of stream     first R beat valid in cycle t+3
write response flit in cycle t                             ``bvalid`` in cycle t+4
``lerr_valid`` in cycle t                                  ``bvalid`` in cycle t+3
R (B) handshake of a slot's last beat (its B) in cycle t   ``retire_r`` (``retire_b``) in t+1,
                                                           slot offerable from t+2
allocation in cycle t                                      next offer in cycle t+1
=========================================================  =======================================

The initiator NI's budget counts 3 cycles from the head flit on ``net_in`` to the first R beat
valid; the bypass meets it. A first beat that arrives while its slot is not yet the head, or in
the cycle after a RAM read, goes through the RAM and takes one cycle more.

Throughput
----------

- Ingress: one flit per cycle on any mix of VCs, with no backpressure.
- R: one beat per cycle with ``rready`` high, across slot and burst boundaries and across
  streams, from the RAM as well as from the bypass. Two changes of source cost one idle cycle on
  R each: from the bypass to a beat held in the RAM (a bypass beat is valid one cycle after its
  release decision, a RAM beat two cycles after it), and from the RAM to the bypass (a beat that
  arrives in the cycle after a RAM read cannot take the bypass; it is read from the RAM one cycle
  later, and its stream then continues from the RAM at one beat per cycle).
- B: one B (or internal write part) per cycle with ``bready`` high.
- Allocation: one per cycle.

Timing
------

The longest path is the R release decision: per-stream AND-OR of the head's ready and bypass
bits over the registered one-hot head, request, priority arbitration over ``STREAMS``, and the
AND-OR of the grant over the heads of one bank into that bank's RAM read address, whose net
drives the bank's macros. Every input of the decision is a register: the bypass check is a
per-slot bit registered one cycle ahead, so no path runs from the ingress register through the
decision. The per-slot release state is reached through a 4-bit stream compare per slot, not
through the RAM address nets. The free-slot offer is searched from registers for both outcomes
of the cycle, and the allocation only selects. The ingress registers the flit before any decode,
and the R and B outputs, the R beat's poison and parity mismatch and the retire and credit
outputs come from registers or a queue's entry selection: the parity check's XOR tree runs
before the R output queue, beside its push selection.

Assumptions on the environment
------------------------------

The unit relies on these and does not check them in the RTL (the bound checker does where it
can): the request path follows the slot interface contract; every response that is not late
(current generation, slot not expired) matches a busy slot of its direction; a read slot receives each beat 0..``alloc_len`` exactly once and a write slot
exactly one response or one ``lerr_valid``; at most one flit arrives per cycle, on VC 2 or 3,
and a packet's flits are contiguous on its VC.

Bound checker
-------------

``dv/assert/bsn_rob_chk.sv``, bound to every ``bsn_rob`` by ``dv/assert/bsn_rob_bind.sv``
(file list ``dv/assert/bsn_rob_chk.f``), checks: R and B payload stable while valid and not
ready, and valid held until the handshake; RLAST exactly once per read transaction, on its last
beat; no beat released twice and none before it arrived or its slot expired; no beat written
for a slot after its expiry; expiry only of a busy slot; one credit, on the right VC, in the
cycle after each received flit and none otherwise; allocation only while ``free_valid`` and only
of a free slot; each slot retired exactly once per allocation.

``dv/assert/bsn_rob_tmo_chk.sv``, bound to every ``bsn_rob_tmo`` by
``dv/assert/bsn_rob_tmo_bind.sv`` (same file list), checks the timeout: at most one expiry and
one selection per cycle, the selection the lowest due and waiting slot, expiry only of a waiting
slot that has not expired, a slot due only after a tick with the timeout on, one TIMEOUT event
per expiry and none without; per slot, the counter changes only by one on a tick while waiting
below the bound, or at allocation, which clears counter, due and expired flags and increments the
generation, which does not change otherwise.

Verification status
-------------------

The unit testbench (``dv/tb/rob/``) is written from this document, apart from the RTL.
Bring-up runs of the unit itself:

- Lint: ``verilator --lint-only -Wall`` and ``slang -Wextra`` clean, and the Yosys elaboration
  check (no latch, no undriven or multiply driven net) clean, on ``bsn_rob`` with matching
  interfaces at server-mesh (64, 128, 8, 16) and edge-pair (8, 64, 4, 4) parameters. The unit is
  not a shipped top, so ``make lint`` and ``make elab`` cover it only through the NI and NoC
  tops.
- Bring-up tests, ``make test LIST=rob_smoke``: builds ``rob_smoke`` (server-mesh parameters),
  ``rob_smoke_ep`` (edge-pair parameters) and ``rob_smoke_asap7`` (server-mesh parameters with
  the ASAP7 RAM wrapper and the register-file macro models, whose read of a row being written is
  undefined), with the bound checkers of this unit and of the common cells, from random initial
  state. ``smoke_latency`` (one read at zero load) measures 3 cycles from the head flit
  on ``net_in`` to ``rvalid`` at both sizes. ``smoke_stream`` (eight 16-beat reads of one
  stream, the first answered last) measures 128 beats in 129 cycles: one beat per cycle from the
  RAM, with the one idle cycle of the change from the bypass to the RAM. ``smoke_random`` (2,000
  random read and write transactions of one to three parts, split and interleaved response
  packets on both VCs, out of order, local DECERR, 70 % ``rready`` and ``bready``, reorder
  buffer often full) passes at both sizes and with the macro models. ``smoke_reset`` (reset
  while 500 random transactions are in flight, then 500 more) passes at both sizes. All nine
  pass; further runs of ``smoke_random`` with seeds 2 to 5 and three settings of backpressure and
  response delay also passed.
- Not run: formal proofs, coverage, a top-level test with the initiator NI (``make synth``: see
  the next section). A pre-placement synthesis outside the project flow, at
  server-mesh parameters with the data RAM replaced by a register model, met 1.6 ns at the slow
  corner with 178 ps of slack (about 50,000 cells without the RAM); its worst paths are the R
  release decision into the R list heads and the RAM read address, and the free-slot search.

- After the restructuring for timing (sections "Microarchitecture" and "Timing"), with no
  change of the tests: ``make test LIST="rob rob_smoke ini_ni_smoke"`` (the unit testbench at
  both sizes, the bring-up tests above and the initiator NI's bring-up tests), 27 passed and 0
  failed; ``verilator --lint-only -Wall`` and slang clean on the two shipped tops
  (``bsn_server_mesh_top``, ``bsn_edge_pair_top``).

Synthesis results (make synth)
------------------------------

The reorder buffer is synthesized inside the initiator NI (``make synth``, unit ``ini_ni``; the
run, its settings and the NI's figures are in the initiator NI's section "Synthesis results
(make synth)"): server-mesh parameters (64 slots, 128-bit flits, 16 streams), the data RAM in 4
banks of 256 x 130 on 6 ``fakeregfile_128x64`` macros each (24 in all) through the ASAP7 RAM
wrapper, the reorder buffer kept as one level of hierarchy so that the flow's area report gives
its share. Slow corner (SS liberty; the macros' one typical model), ideal clock, before
placement:

===================================  ===========================================================
Figure                               Result
===================================  ===========================================================
cells                                54,245 (82 percent of the NI's 66,326)
cell area                            13,719.7 um2 (89 percent of the NI's 15,374.8 um2), of which
                                     6,604.5 um2 the 24 macros and 2,407.5 um2 flops
worst setup slack, ``noc_clk``       32.7 ps: 1.6 ns is met
worst path                           from a request-path register outside the reorder buffer (name
                                     lost in synthesis), through the slot allocation of the same
                                     cycle to a next pointer of the B order list
                                     (``u_order_b.next_q``); 33 cells in series, buffers included
===================================  ===========================================================

With the initiator NI's registered ID compares, the same run gives the reorder buffer 54,765
cells and 13,766.5 um2 of the NI's 68,090 cells and 15,575.3 um2, and the NI +184.7 ps (worst
path into a next pointer of the B order list, 25 cells); before it, 54,997 cells and 13,809.9
um2 of 67,690 cells, +19.5 ps (into the R order list's one-hot head, 34 cells). Per-slot tail
flags in the order lists instead of the tail decode were also synthesized: +190.0 ps for 7,254
more cells (75,344), so they were not kept. The table below is an earlier run.

No path misses (total negative slack 0). The worst paths start at a register of the request path
and spend about 970 ps there before they enter the reorder buffer; the release decision into the
bank read addresses meets the clock as well.

Before this restructuring the same run gave 50,795 cells, 12,686.7 um2 and -744.3 ps: the R
release decision started at the ingress flit-valid register (the bypass check), and its RAM read
address net drove all 24 macros and the per-slot release decoder from one gate (795 ps before
placement), so the release-beat counters (-744.3 ps), the ready bits (-736.0 ps), the slot of
the RAM read in flight (-407.8 ps) and the macro address pins (-171.1 ps) missed; the slot
allocation of the same cycle was in series with the free-slot search (-439.1 ps). What changed
(section "Microarchitecture"): the bypass bit per slot registered one cycle ahead, the
registered one-hot stream heads, the release to the per-slot state by stream compare, the slot
of the RAM read registered one-hot, the banked data RAM with one read address per bank, the two
free-slot searches selected by the allocation, and the next-pointer write enables decoded per
stream before the push stream selects them. No latency, throughput or interface behaviour
changed. The edge-pair size (8 slots, 2 banks) was simulated but not synthesized.

What this is not: timing before placement with ideal clocks and no wire parasitics (pin loads
only); the slow corner only (no fast corner, no hold check); no placement, clock tree or routing.

AXI5 atomics
------------

The reorder buffer has no atomic-specific logic. An atomic that returns R (AtomicLoad, Swap,
Compare) takes two slots from the initiator NI's write path: an R slot, allocated as a read slot
(``alloc_write`` = 0) in a read stream with ``alloc_len`` = its R beats - 1 and ``alloc_last``,
and a W slot, allocated as a write slot in a write stream (initiator NI section "AXI5 atomics").
The R slot is the read-data space of the atomic: the target's read response packet carries its
tag, and it releases its beats and retires like any read slot (RLAST on its last beat). The W slot
receives the write response and releases B like any write slot. R and B of one atomic are
therefore released independently, each in the per-ID order of its channel; since the atomic's ID
has no other outstanding transaction, neither waits for another transaction. An unmapped atomic's
R slot completes at allocation with DECERR beats and its W slot with DECERR after its W beats, as
for unmapped reads and writes. An AtomicStore takes the W slot only.
