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
which flit the output arbitration sends is taken from the link and checked against the QoS
ranking of the lanes where the page leaves no choice (a higher level first when the lower could
not go in the cycle before, at most ``HI_BURST`` = 4 higher-level flits passing a lower one, equal
levels alternating). One choice the page leaves open: a B sent and a lane opened in one cycle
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

Run directly (``build/tgt_ni_smoke/sim +test=<t> +verilator+seed+1 +verilator+rand+reset+2``, as
``make test LIST=tgt_ni_smoke`` runs them), seed 1, both configurations in each test.

On the RTL with one response packet open at a time (main): all four fail, as they must there:
``rsp_shared_vc`` never has read packets on both VCs (0 of at least 10 episodes);
``rsp_hold_close`` keeps packets open over every gap; ``rsp_third_id`` and ``rsp_b_open`` end a
packet at every change of ARID.

On the target NI branch's RTL (commit "Target NI response path: two response lanes (VC 2, VC 3)
with 8-beat buffers ...", merged here with the router branch's RTL):

* ``rsp_shared_vc`` passes: every read completes; 352 and 395 hold episodes (280 and 314 with a
  VC 2 read packet open), the longest 31 and 32 cycles (server-mesh, edge-pair); 439 and 505
  packets for 64 reads.
* ``rsp_hold_close`` fails: every beat after a gap of 3 to 7 idle R cycles continues its packet
  and every beat after 9 or more starts one, as specified, but after exactly 8 idle cycles
  (``RSP_HOLD_MAX``) the RTL continues the packet in 4 of 60 reads at server-mesh and 5 at
  edge-pair, where the specification closes it: a one-cycle difference between the document and
  the RTL (known issue). Tried and withdrawn: a lane that counts its hold time from its last
  beat entering (while it has room) passed every test of ``make test LIST=tgt_ni_smoke``,
  ``rsp_hold_close`` included, and met ``bash syn/synth.sh tgt_ni`` at +290.1 ps, but
  ``top_edge rand_rw`` seeds 1 and 4 then failed (BRESP of exclusive writes; at seed 1 two read
  data bytes) where they pass without it; not analysed.
* ``rsp_third_id``: server-mesh as the model gives on every beat (1,536 beats, 721 packets, 625
  closings for a third ARID, the model unsure on 5); edge-pair fails on the bench's own limit
  (model unsure on 422 beats) and one beat off the model (known issue).
* ``rsp_b_open`` fails on the bench's stimulus limits (model unsure on most beats, 1 and 2
  closings by a B); no beat differs from the model (known issue).

The four earlier response bandwidth tests and the ten ``smoke_*`` tests pass on the same build
and RTL: ``rsp_stream`` RREADY 0.942 / 0.940, ``rsp_interleave`` 0.941 / 0.941,
``rsp_stream_loop6`` 0.903 / 0.727 (edge-pair has no floor on that loop),
``rsp_interleave_loop6`` 0.941 / 0.753 (server-mesh / edge-pair).
