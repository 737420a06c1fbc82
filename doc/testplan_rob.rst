Reorder buffer test plan
========================

This plan covers the unit testbench of the response reorder buffer ``bsn_rob``: the features of
its specification (``doc/units/rob.rst``, the slot interface ``bsn_rob_if``, the link protocol of
``bsn_link_if``, ``rsp_hdr_t`` and ``resp_merge`` of ``bsn_pkg``, and the initiator NI and reorder
buffer sections of the architecture), the tests and checks that verify each one, and what was run
with what result. The bench is written from those documents; no expected value comes from the
RTL.

Environment
-----------

The bench is a plain layered class environment in ``dv/tb/rob/`` (package ``bsn_rob_tb_pkg``, one
class per file). Every component is called once per rising clock edge by the environment: it
reads the values of the cycle before the edge and drives the next cycle with non-blocking
assignments, so it behaves as a register around the unit.

``bsn_rob_tb`` (top), ``bsn_rob_tb_if``
  One ``bsn_rob`` with its ``bsn_rob_if`` and ``bsn_link_if``, the parameters of the build, the
  clock, the test named by ``+test=``. ``alloc_valid`` is the driver's request gated with
  ``free_valid``, so the offered slot is taken in the cycle it is offered. The bound checkers of
  the unit (``dv/assert/bsn_rob_chk.f``) and of the common cells are part of every build.
``bsn_rob_tb_txn``, ``bsn_rob_tb_part``
  One AXI transaction (one ``randomize()`` per transaction; the fields are shaped by the test's
  knobs in ``post_randomize()``) and its parts of at most 16 beats, one slot each: split at the
  packet limit or at random sizes, optionally one DECERR part inside a transaction.
``bsn_rob_tb_req_drv`` (request side of the initiator NI)
  Per direction an ID tracker of ``STREAMS`` slots: the stream is the tracker slot, one AXI ID
  per stream while it has outstanding slots, a stream reusable by another ID once all its slots
  retired as seen on ``retire_r`` / ``retire_b``. Transactions are admitted in order per
  direction; the parts of one transaction take consecutive slots of its stream (no other
  allocation of that stream between them), ``alloc_last`` on the last one, at most one
  allocation per cycle, several transactions of different streams allocating interleaved.
  ``alloc_len`` of a write is random (the unit ignores it). Local DECERR transactions: reads are
  complete at allocation; writes get ``lerr_valid`` after a random delay, one per cycle at most.
``bsn_rob_tb_net`` (response network)
  For every allocated slot that is not a local DECERR: a write response as one HEAD_TAIL flit
  with a random code; a read response as one to ``max_pkts`` packets cut at random beats, each
  with its ``beat_ofs``, random RDATA and RRESP per beat. Every packet has its own release delay,
  so packets arrive in random order across slots and across the packets of one slot; each takes
  VC 2 or VC 3 and the flits of the two VCs interleave; random idle cycles. The header carries a
  random ``txn.stream``, which the unit must ignore. Directed tests hold a transaction's packets
  and release them at a chosen cycle.
``bsn_rob_tb_axi_sink``
  Drives ``rready`` and ``bready`` at random with optional long stalls, or always high or low.
``bsn_rob_tb_sb`` (scoreboard, independent model)
  Keeps per AXI ID and direction the transactions in allocation order, per direction and stream
  the allocated slots, and the free map of the slots.
``bsn_rob_tb_env``, ``bsn_rob_tb_test`` and one class per test
  Clock loop, reset, watchdogs (cycle limit per test; no allocation, handshake, flit or
  retirement for 20,000 cycles with work outstanding), end-of-test checks, statistics.

Checks
------

R channel
  Every beat is the next beat of the oldest open read of its RID (so bursts of one ID never
  interleave and a transaction's beats come in order, across its parts); RDATA and RRESP are what
  the network model sent for that beat (zero and DECERR for a local DECERR part); RLAST exactly on
  the last beat of the transaction; no beat on R in or before the cycle it arrived on ``net_in``;
  no beat of an ID with nothing outstanding. Interleaving of different IDs: a beat of another ID
  inside an open burst is an error when ``rready`` was high for the last ten cycles and the open
  burst's next beat arrived ten or more cycles earlier (with a four-entry R queue the release
  decision of the interleaved beat then saw that beat ready).
B channel
  Every B is for the oldest open write of its BID, after every part of it completed (response
  flit or ``lerr_valid``), with BRESP = ``resp_merge`` over the parts from EXOKAY (DECERR >
  SLVERR > OKAY, EXOKAY only if every part returned EXOKAY; DECERR for a local DECERR part).
Handshakes
  ``rvalid`` and ``bvalid`` held with a stable payload until the handshake.
Retirement
  ``retire_r`` of a stream exactly one cycle after the handshake of the last beat of its oldest
  outstanding read slot, and only then; ``retire_b`` of the last part of a write exactly one cycle
  after its B; ``retire_b`` of another part only after its response; slots of one stream and
  direction retire in allocation order; each slot once.
Slot offer
  In every cycle ``free_valid`` is high exactly when the model has a free slot and ``free_slot`` is
  the lowest free one; a slot is busy from the cycle after its allocation and free from the cycle
  after its retire pulse; ``free_valid`` high and ``free_slot`` 0 in the first cycle with ``rst``
  low, with no output valid.
Credits
  One credit on the flit's VC in the cycle after every flit; a credit with no flit in the cycle
  before, or on another VC, is an error.
End of test
  Every transaction completed, every slot retired, ``free_valid`` high with slot 0 offered, no
  output valid, nothing left in the driver or the network model.
Bound checker
  ``bsn_rob_chk`` (the unit's checker, written with the specification) runs in every test; an
  assertion failure fails the test.

Features, tests and checks
--------------------------

=========================================  ===============================  ======================
Feature (specification)                    Tests                            Checks
=========================================  ===============================  ======================
In-order release per ID and direction,     all random tests,                R channel, B channel
responses out of order                     ``same_id_reversed``
Same-ID transactions answered reversed     ``same_id_reversed``             R, B, slot offer
with the buffer full or one slot short
Slot reuse at once (retire, offer, alloc)  ``same_id_reversed``, all        slot offer, retirement
Multi-packet read slots with beat_ofs,     all random tests                 R data, credits
both VCs interleaved flit by flit
Split bursts: one burst, one RLAST         ``random_ooo``, ``write_merge``  RLAST, retirement
Write merge over parts                     ``write_merge``                  BRESP; all four merged
                                                                            codes seen
Local read and write DECERR, lerr_valid    ``local_decerr``                 R, B, per-ID order
B gathering (multicast: several responses  ``b_gather``                     BRESP merge, no early
per write slot)                                                             B, per-ID order
R and B backpressure, long stalls          ``r_backpressure``               handshakes, order
Stream reuse by another ID                 all random tests (more IDs       retirement, order
                                           than streams)
Reset under traffic                        ``reset_traffic``                offer after reset,
                                                                            clean run after it
Cut-through and bypass latency             ``latency``                      measured, limits
Missed bypass, one beat per cycle          ``latency``                      per-beat schedule
Internal write part leaves without a       ``latency``, ``throughput``      measured, limits
handshake
Sustained rates (allocation, ingress,      ``throughput``                   measured, limits
R, B)
Credit return                              all                              credits
=========================================  ===============================  ======================

Tests
-----

Each test is a class (``bsn_rob_tb_test_<name>``) selected with ``+test=<name>``; the list is
``dv/tests/lists/rob.list`` over two builds: ``rob`` (server-mesh sizes: ``ENTRIES`` 64, ``FLIT_W``
128, ``ID_W`` 8, ``STREAMS`` 16) and ``rob_edge`` (``ENTRIES`` 8, ``FLIT_W`` 64, ``ID_W`` 4,
``STREAMS`` 4). ``+txns=<n>``, ``+ids=<n>`` and ``+max_cycles=<n>`` override the main knobs.

``same_id_reversed``
  40 rounds. Transactions A then B of one ID (single or split, reads or writes, random part
  sizes) and fillers of other IDs hold ``ENTRIES`` or ``ENTRIES - 1`` slots, all responses held.
  All of B's packets are sent first; B must not complete. In the full rounds a filler is then
  completed and its slot reused at once by C of the same ID, whose responses also arrive before
  A's, and R and B are stalled while A completes, so B and C wait in the buffer.
``random_ooo``
  4,000 random transactions over twice as many IDs as streams (reads and writes, 1 to 40 beats
  and up to 256 for 4 %, split at the limit or at random sizes, 5 % DECERR transactions, 2 %
  DECERR parts, up to four packets per read slot, delays up to 300 cycles, 85 % ready); then a
  saturation phase (no gaps, ready high, the buffer full) and a phase on two IDs (long same-ID
  chains).
``r_backpressure``
  1,200 transactions with ``rready`` and ``bready`` at 20 % and stalls of up to 400 cycles, then
  1,200 at 50 % with short stalls and no idle cycles on the link.
``write_merge``
  Mostly writes of up to 256 beats (up to 16 parts) with mixed part codes (network OKAY, EXOKAY,
  SLVERR, DECERR and local DECERR parts); then phases with every part EXOKAY and with EXOKAY and
  OKAY only. Each of the four merged outcomes must occur.
``b_gather``
  Write slots allocated with a B count above 1 (a multicast write), written by the reorder
  buffer's designer from the multicast document. Directed: single-beat writes gathering 2, 3, 4,
  10 and 16 responses with chosen codes (the one B must carry the worst and come after the last
  response); on one ID a gathered write with its three responses held, a unicast write and a
  second gathered write behind it with their responses first (B in AXI order, the first only
  after its last response, released over 60 cycles). Then 800 random transactions with a
  quarter of the single-part network writes gathering 2 to 16 responses. The network model sends
  one flit per response, each on its own delay, and the scoreboard merges the codes it chose.
``local_decerr``
  Directed, per direction and on two IDs: a held transaction, then DECERR and normal ones of the
  same ID and a split one with a DECERR middle part; nothing younger may complete before the held
  one. Then 2,000 random transactions with 40 % DECERR and ``lerr_valid`` delays up to 100 cycles.
``latency``
  Zero load, ``rready`` and ``bready`` high, each figure the worst over several transactions on
  both VCs: response head flit to first ``rvalid`` (printed as ``MEASURE rob_head_to_first_r``,
  limit 3), local DECERR read allocation to first ``rvalid`` (3), write response flit to
  ``bvalid`` (4), ``lerr_valid`` to ``bvalid`` (3), last R or B handshake to the retire pulse (1),
  retire pulse to the slot offered again (1), allocation to the next offer (1), response of an
  internal write part to its ``retire_b`` with ``bready`` low (5: queue head in the cycle a B
  entry would be valid, leaves in that cycle, retire one cycle later). Missed bypass: slot H (one
  beat) and then slot A (16 beats) of one ID; A's beats 0 to 3 wait in the RAM, H's response
  arrives, then A's beats 4 to 15 back to back 2 to 11 cycles after H's head flit. Every R cycle
  must be no later than the fastest schedule the specification allows (one release decision per
  cycle; a RAM beat is readable two cycles after it arrived and valid two cycles after the read;
  an ingress-register beat takes the bypass one cycle after it arrived and is valid one cycle
  later, unless a RAM read was issued in the cycle before); a missed beat reaches R at most 4
  cycles after its arrival.
``throughput``
  ``rready`` and ``bready`` high. Allocation of every slot back to back (1 per cycle); R from the
  RAM with the buffer full of two-part reads on four streams whose responses all arrived while
  ``rready`` was low (1 beat per cycle); 16-beat read responses back to back on ``net_in`` in
  allocation order (1 credit per cycle, R at the offered beat rate, last beat on R 2 cycles after
  it arrived); B from a full B queue (1 per cycle); four-part writes whose responses arrive back
  to back (one B-queue entry, internal part or B, per cycle as ``retire_b`` pulses, first retire 5
  cycles after the first response).
``reset_traffic``
  Eight resets of 1 to 6 cycles at random points of random traffic: with packets half sent on
  both VCs, local DECERR writes waiting for ``lerr_valid``, the buffer full and, every second
  time, R and B stalled so that the output queues are full. Then 600 clean transactions.

Results
-------

Run with ``make test LIST=rob`` (fixed seed ``+verilator+seed+1``, random initial state
``+verilator+rand+reset+2``, bound checkers on): all 16 tests (8 per build) pass. The longest
test, ``random_ooo`` at ``rob_edge``, takes about 10 s of wall time on a loaded machine.

Measured by ``make test LIST=rob``; the same at both builds where one value is given:

================================================  ====================  ============================
Figure                                            Measured              Specified
================================================  ====================  ============================
head flit to first ``rvalid``                     3 cycles              at most 3
(``rob_head_to_first_r``)
local DECERR read allocation to first ``rvalid``  3 cycles              3
write response flit to ``bvalid``                 4 cycles              4
``lerr_valid`` to ``bvalid``                      3 cycles              3
last R / B handshake to retire pulse              1 cycle               1
retire pulse to slot offered again                1 cycle               1 (offerable from t+2)
allocation to next offer                          1 cycle               1
internal write part response to ``retire_b``      5 cycles              5 (derived, see ``latency``)
missed-bypass beat on ``net_in`` to ``rvalid``    4 cycles              4
R cycles later than the fastest allowed schedule  0                     0
allocations per cycle                             1.000                 1
R beats per cycle from the RAM                    1.000                 1
credits (flits sunk) per cycle                    1.000                 1
R beats per cycle in cut-through, 0.941 offered   0.942 (``rob``),      the offered rate
                                                  0.948 (``rob_edge``)
B per cycle from a full B queue                   1.000                 1
B-queue entries per cycle, split writes           1.000                 1
first write response to first ``retire_b``        5 cycles              5 (derived)
================================================  ====================  ============================

Also run, by hand: every test of both builds with seeds 2 to 9 (``+verilator+seed+<n>``, 128
runs): all pass.

With B gathering (``alloc_bcnt``): ``bash dv/scripts/run_tests.sh rob`` (seed 1): the 16 earlier
tests pass; ``b_gather`` passes at both builds after a fix of its own case-table check (it had
compared the table with the merge before the network model chose the codes; the scoreboard's
BRESP checks passed in that run too). ``b_gather`` at ``rob``: 498 B, merged BRESP OKAY 216,
EXOKAY 24, SLVERR 156, DECERR 102. Seeds 2 to 9 were not run with B gathering, and the fault
sensitivity of ``b_gather`` was not measured.

The sensitivity of the bench was checked once, outside the project flow, with 14 one-line
faults applied to a copy of the RTL at ``rob_edge`` sizes and all eight tests run on each: R
priority rotated after every beat, bypass allowed in the cycle after a RAM read, the write merge
accumulator not returned to EXOKAY, ``lerr_valid`` completing with SLVERR, the beat map of a local
DECERR read cleared, credits dropped or sent on the wrong VC, the head of a stream wrong when its
only slot leaves as a slot is appended, the slot-end flag of a bypass beat lost, RLAST on every
slot end, ``free_valid`` from the current rather than the next free map, the ID of a RAM beat
taken from another slot, the incoming beat not counted in the next ready bit, and internal B
entries waiting for ``bready``. Every fault failed at least one test; the last two (a cycle of
latency, a B-queue entry held by ``bready``) only ``latency``. This is not the project's mutation
flow.

Known weaknesses
----------------

- The R interleave rule is checked only where ``rready`` was high for ten cycles and the missing
  beat had arrived ten cycles before; a burst that yields to another ID one to nine cycles after
  its beat arrived is not detected, nor is a priority error that keeps bursts whole but picks a
  stream out of round-robin order (per-ID order still holds, and the fairness of the arbiter is
  not measured).
- Stage-1 B arbitration order among streams is not checked; only per-ID order, merge and
  timing at zero load are.
- ``alloc_valid`` while ``free_valid`` is low (illegal, specified as ignored) and responses that
  break the environment assumptions are not driven.
- A DECERR part inside an otherwise mapped transaction is allowed by the slot contract
  (``alloc_decerr`` is per slot); the bench drives it whether or not the initiator NI produces
  it.
- No functional coverage is collected; the statistics lines (interleaves, multi-packet slots,
  merged codes, stalls, slots busy, cycles with both retire pulses) show what the stimulus
  reached.
- Not run: the ASAP7 RAM-wrapper build of the unit under this bench, and the unit in the
  initiator NI.
