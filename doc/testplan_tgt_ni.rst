Target NI response lane test plan
=================================

This plan covers the tests of the target NI's two response lanes in the unit bench
``tgt_ni_smoke`` (``dv/tb/tgt_ni_smoke/``, list ``dv/tests/lists/tgt_ni_smoke.list``): the
deadlock rule (no open packet waits for the subordinate), the closing rules of a lane, a third
ARID and a B while both lanes are open. They are written from the target NI page
(``doc/units/tgt_ni.rst``: response packetization and deadlock freedom) and the architecture's
target NI section; no expected value is taken from the RTL. Both shipped configurations run in
every test (128-bit flits and 4-flit VCs; 64-bit flits and 2-flit VCs). The bench's existing
checks run in all of them: every header field, beat data and RRESP against the request, every
beat of a read exactly once (so the reorder buffer forms one RLAST per read), no flit without a
credit, no head inside an open packet, and the cycle watchdog of 200,000 cycles.

Lane model (``tgt_ni_rsp_lane_model``)
--------------------------------------

A cycle model of the target NI page's response path (``dv/tb/tgt_ni_smoke/``), fed with the
subordinate's R and B handshakes, the flits on ``net_out`` and the credits returned to it. In
every NI cycle it applies the page's rules in order: closings decided in the cycle before take
effect; the beat at the R skid output enters the open lane of its ARID if that lane holds fewer
than ``RSP_LANE_BEATS`` = 8 beats, else an idle lane (the one whose VC is not ``last_vc`` first),
else it waits, and with both lanes open it closes the older lane (closing 3); an RLAST beat moves
its lane to closing as it enters (closing 1); each lane may send its header, else its oldest beat
when it is not the held one (two beats, or one and the next entering), else in closing its last
beat as the tail; a B in the B register waiting while both lanes are open with their headers sent
closes the older lane (closing 3); ``RSP_HOLD_MAX`` = 8 cycles in a row open, header sent, only
the held beat and no beat entering close a lane (closing 2); the B takes a VC with a credit and no
read packet on the link, the one that is not ``last_vc`` first. So every beat has one lane (VC) and
one packet, and the model checks every response flit against it: its VC, head, body or tail, read
and beat, the header's ``beat_ofs``, and that a flit goes whenever one could. Timing from the
documents: the R and B skid buffers add a cycle (common cells, ``bsn_skid_buf``), the B register
one more (B handshake to B flit: 3 cycles), a flit on ``net_out`` was selected a cycle earlier;
which flit the output arbitration sends is taken from the link and checked against stage 1 of
the page's output arbitration, whatever the QoS levels: in two cycles in a row in which both lanes
can go and an R flit is sent, the other lane goes, and a lane's flit that can go is passed by at
most one flit of the other lane. One choice the page leaves open: a B sent and a lane opened in one cycle
both set ``last_vc``; the model then leaves the next choice between two idle lanes open and binds
it by that lane's first flit (a beat so placed counts as undecided). After a flit against the
rules the model reports it with the lane's state and the closing rule that applied, does not
decide the beats in flight, and starts again once every beat taken is on the link.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Test
     - Stimulus
     - Checks
   * - ``rsp_shared_vc``
     - 64 reads of 16 beats; the subordinate answers groups of two or three reads (drawn per
       group), each beat's ARID drawn among the group's active reads, another one than the last
       beat's; the network side returns credits on the 5-cycle loop and holds every escape-VC
       (VC 2) credit from a read head on the adaptive VC 3 until that packet's tail, as a
       downstream router whose escape VC an adaptive packet took while it waits for the output
       VC that this NI's adaptive packet holds
     - every read completes within the watchdog (a NI whose open packet waits for the
       subordinate deadlocks here: the VC 3 packet waits for a beat that waits behind VC 2's
       full lane); at least 10 hold episodes with a VC 2 read packet open (both lanes in use);
       the subordinate interleaved (RID changes on at least half the beats); longest episode
       printed
   * - ``rsp_hold_close``
     - one read at a time, 60 reads of 16 beats; before every beat a gap drawn from 3, 4, 5, 6,
       7, 8, 9, 11 and 16 idle R cycles; credits returned in the next cycle
     - every flit against the lane model: a beat continues its packet unless its lane has held
       only that beat, with its header sent, for ``RSP_HOLD_MAX`` = 8 cycles before it enters
       (a gap of at least 8 idle cycles closes the packet when the header went out as the lane
       opened; a header one cycle late, behind the previous packet's tail, makes the bound 9);
       the next packet's ``beat_ofs``; at least 20 gaps on each side of the bound
   * - ``rsp_third_id``
     - 96 reads in groups of three, each beat's ARID drawn among the group as above; credits on
       the 5-cycle loop
     - every flit against the lane model; at least 50 closings for a third ARID; the model
       decides at least 90 percent of the beats
   * - ``rsp_b_open``
     - 160 requests, 60 percent reads of 16 beats in pairs interleaved, an R beat every other
       cycle (both lanes stay open), writes of 16 beats; one B on its way at a time: a B that is
       ready arms the subordinate, which then sends only non-RLAST beats of the two open lanes'
       ARIDs, and hands the B over once the lane model shows both lanes open with their headers
       sent and both hold counts at most 2 (from 3 cycles after arming; an arming without such a
       window for 16 cycles is dropped for 8; a B ready for 64 cycles goes anyway); until the B
       is on the link no beat of the ARID whose lane it closes; credits on the 5-cycle loop
     - every flit against the lane model (the B closes the lane opened first and takes its VC);
       at least 10 closings by a B; the model decides at least 90 percent of the beats

Results
-------

Run directly (``build/nocov/tgt_ni_smoke/sim +test=<t> +verilator+seed+1
+verilator+rand+reset+2``, as ``make test LIST=tgt_ni_smoke`` runs them), seed 1, both
configurations in each test (server-mesh / edge-pair), on this tree's RTL:

* ``rsp_shared_vc`` passes (every read completes; at least 10 hold episodes with a VC 2 read
  packet open).
* ``rsp_hold_close`` passes: every flit as the lane model gives (960 beats each, 449 / 445
  packets, 389 / 385 hold-time closings, 0 undecided). A gap of exactly 8 idle R cycles keeps the
  packet open in 7 / 2 reads, all of them packets whose header went out one cycle after the lane
  opened, behind the previous packet's tail: the hold time counts only cycles with the header
  sent (closing rule 2; deadlock freedom: "within ``RSP_HOLD_MAX`` cycles of the lane having
  nothing else to send"), so those lanes close only after 9. The earlier sequence model ignored
  the header and reported these beats as the RTL's.
* ``rsp_third_id`` passes: 1,536 beats each, 749 / 701 packets, 653 / 601 closings for a third
  ARID, 0 undecided, 0 findings; 151 / 322 cycles with both lanes able to send checked against
  the stage-1 rule of the time (the QoS ranking). Seeds 2 to 6 pass as well.
* ``rsp_b_open`` passes on seeds 1 to 6 at both configurations: every flit as the lane model
  gives (0 findings, 0 undecided), 51 to 79 closings by a B per run; the choice between two idle
  lanes after two headers left out of their lanes' opening order occurs at edge-pair on seeds 1,
  5 (once each) and 4 (twice), and follows ``last_vc`` as the lanes opened.
* Planted fault, on a copy of the tree only: ``RSP_HOLD_MAX`` = 9 in the RTL fails
  ``rsp_hold_close`` and ``rsp_third_id`` (a held beat sent as a body flit where the hold time of
  8 cycles had closed the lane).

The ten ``smoke_*`` tests, ``sink_bad`` and the other response bandwidth tests pass on the same
build; ``rsp_stream_loop6`` misses its floor at server-mesh on this bench's random sequence
(0.899, known issue).
