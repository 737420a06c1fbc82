Registers
=========

The register block (``bsn_regblock``) is an APB4 subordinate on ``apb_clk`` with a 4 KB window of
32-bit registers at word-aligned offsets. Every access completes with zero wait states (PREADY
high in the access phase) out of reset, except a write of 1 to ``ERR_STATUS.VALID`` or
``RAS_LOG.VALID``: it is held until its clear has been applied in noc_clk and the control
bundle's handshake has returned, 7 wait states at the rated clocks (100 MHz apb_clk, 625 MHz
noc_clk), up to 11 when another settings write's bundle is still in flight. While such a write
waits (from the second cycle of its access phase to the cycle in which PREADY is high), the
fabric's ``qactive`` is high, so a Q-Channel clock controller that has stopped ``noc_clk`` in
QUIESCED restarts it; the write completes then (integration guide, Fabric quiesce). While the
register block's reset is held PREADY is low and no access takes effect. An access to an offset
that is not in the table returns PSLVERR and has no effect. A write to a read-only register or
field has no effect and returns no PSLVERR. PSTRB selects the bytes that a write changes; PPROT
is accepted and not checked.

The map has one source, ``sw/bsn_regs.tsv``; ``sw/gen_regs.py`` generates from it the RTL package
``rtl/regs/bsn_regs_pkg.sv``, the C header ``sw/bsn_regs.h`` and the tables below, and
``make lint`` (``regs-check``) fails if any of them is stale. The per-initiator regulator block
is a register array in the description (an ``arr`` line with name prefix, base, stride and a
maximum of 16 blocks): the package gives ``REG_QOS_BASE``, ``REG_QOS_STRIDE``, ``REG_QOS_MAX``
and offsets relative to the block, the header macros that take the index
(``BSN_REG_QOS_CTRL(i)``), and the table lists the array once. A field may carry its own access
(``WO`` or ``RO``), so that the write actions and the read state of ``QOS_COMMIT`` share bits.

.. include:: registers_table.rst

Notes
-----

* ``ID``, ``VERSION`` and ``CFG0`` read the configuration (the reset column shows zero for fields
  that come from parameters).
* ``ERR_STATUS``: the log holds the first error since the last clear, a decode error
  (``KIND`` = 0) or an exclusive access that an initiator NI refused with SLVERR (``KIND`` = 1,
  initiator NI document, Exclusive accesses); both count in ``COUNT``, one error per request at
  the initiator NI (a burst that the downsizer splits into several NI requests counts once per
  request); writing 1 to
  ``VALID`` clears the log and the count. The log itself sits in the noc_clk domain; the
  registers show its latest snapshot, which crosses to apb_clk through the handshake bundle
  synchronizer a few cycles of each clock after the error. A snapshot taken before a clear took
  effect is discarded, and the clear takes effect before the clearing write completes (wait
  states above), so an error whose address handshake follows the completion of that write
  (PREADY high) always shows.
* ``IRQ_STATUS.DECERR`` is set when any entry appears in the log: a decode error, a refused
  exclusive or a refused multicast access; ``irq`` is high while
  ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Writing 1 clears the bit; a new error in the same
  cycle sets it again.
* ``TGT_LO_CAP`` reaches every target NI in the noc_clk domain through the handshake bundle
  synchronizer (the latest written value wins).

Error protection (0x500-0x5ff)
------------------------------

The function is specified in the error-protection unit document (``units/ras``).

* ``RAS_CTRL``, ``RAS_TO`` and ``RAS_INJ`` cross to noc_clk as one handshake bundle (the latest
  written value wins); ``RAS_INJ.ARM`` travels as a one-shot with that bundle and reaches the NI
  with the ``NODE``, ``KIND`` and ``GRAN`` of the same bundle (one write of all fields injects
  with the new fields). ``RAS_INJ.DONE`` is also set by an ARM that cannot inject (no NI at
  ``NODE``, or ``KIND`` 3).
* ``RAS_LOG`` and the ``RAS_CNT_*`` counters show the latest snapshot of the noc_clk log, like
  ``ERR_STATUS``; writing 1 to ``RAS_LOG.VALID`` clears the log and every counter before the
  write completes (wait states above), and a snapshot taken before the clear took effect is
  discarded, so an event reported after the completion always shows.
* ``IRQ_STATUS`` bits 3 to 6 are set when the matching counters change in a snapshot: ``DPAR``
  for ``DATA_W`` or ``DATA_R``, ``HPAR`` for any header kind, ``TIMEOUT``, ``LATE``.

Congestion base and read-out
----------------------------

* ``CONG_BASE`` (0x044, RW, ``BASE`` bits 7:0, reset ``CONG_BASE_RESET`` = 4): the programmable
  base that every congestion monitor subtracts from its average (router document, Adaptive
  response routing). It reaches every router in the noc_clk domain through the control
  handshake bundle (the latest written value wins).
* ``CONG_SEL`` (0x048, RW): ``NODE`` (bits 5:0, router id = y * MESH_X + x) and ``PORT`` (bits
  10:8, ``port_e``: 0 L, 1 N, 2 E, 3 S, 4 W) select one output port; it crosses with the
  control bundle.
* ``CONG_VALUE`` (0x04c, RO): ``VALUE`` (bits 7:0), a snapshot of the selected port's
  congestion value, taken in the noc_clk domain and carried to apb_clk by the status snapshots;
  zero for a node or port that does not exist. ``SEL_NODE`` (bits 21:16) and ``SEL_PORT``
  (bits 26:24) show the selection the snapshot was taken with. A read of ``CONG_VALUE`` that
  completes 12 or more apb_clk cycles after a ``CONG_BASE`` write completes shows a value under
  the new base (rated clocks, control bundle idle; 7 to 12 cycles with the clock phase; a
  router whose clock is gated keeps its value until it wakes): the bundle crossing, one noc_clk
  cycle each in the router's monitor and the read-out register, then up to one whole read-out
  handshake and its crossing.

QoS regulators
--------------

One block of registers per initiator ``i``, at ``0x100 + 0x40 * i`` (``i`` below ``NUM_INI``; the
blocks of absent initiators return PSLVERR). The setting registers are shadow registers: a write
changes only the shadow copy; ``QOS_COMMIT.COMMIT`` hands the whole set to the regulator, which
applies it at its next quiet point (regulator document, Commit and quiet point).

======  ================  ======  ==========================================================
Offset  Register          Access  Fields
======  ================  ======  ==========================================================
+0x00   ``QOS_CTRL``      RW      ``RD_EN`` 0, ``WR_EN`` 1 (bucket_en), ``RD_OVR_EN`` 2,
                                  ``WR_OVR_EN`` 3, ``RD_OVR_QOS`` 11:8, ``WR_OVR_QOS`` 15:12,
                                  ``URG_QOS`` 19:16
+0x04   ``QOS_RD_RATE``   RW      ``RATE`` 15:0: bytes per agent_clk cycle, 8.8 fixed point
+0x08   ``QOS_RD_DEPTH``  RW      ``DEPTH`` 15:0: bytes
+0x0c   ``QOS_WR_RATE``   RW      ``RATE`` 15:0
+0x10   ``QOS_WR_DEPTH``  RW      ``DEPTH`` 15:0
+0x14   ``QOS_OUTST``     RW      ``RD_MAX`` 7:0, ``WR_MAX`` 15:8 (0: no limit)
+0x18   ``QOS_URG``       RW      ``BOUND`` 15:0: agent cycles (0: no escalation)
+0x1c   ``QOS_COMMIT``    RW      write: ``COMMIT`` 0 (1: commit the shadow set), ``CLEAR`` 1
                                  (1: clear the counters and SAT); read: ``PENDING`` 0 (a
                                  commit was written and is not yet applied), ``CLEAR_PENDING``
                                  1, ``EPOCH`` 11:8 (applied commits, wrapping)
+0x20   ``QOS_STATUS``    W1C     ``SAT`` 0 (a counter of this regulator saturated), ``URG`` 1
                                  (a request of this regulator was escalated)
+0x24   ``QOS_RD_BYTES``  RO      bytes of read requests admitted, saturating
+0x28   ``QOS_WR_BYTES``  RO      bytes of write requests admitted, saturating
+0x2c   ``QOS_RD_STALL``  RO      agent cycles a read request was held, saturating
+0x30   ``QOS_WR_STALL``  RO      agent cycles a write request was held, saturating
======  ================  ======  ==========================================================

* All settings reset to zero (a disabled regulator).
* The counters are snapshots that cross from the agent domain to apb_clk; a read returns the
  latest snapshot (a few cycles of each clock old). A snapshot taken before the latest clear was
  applied is discarded, so after ``CLEAR`` the counters read zero or newer values.
* ``QOS_STATUS.SAT`` is set when a snapshot shows a saturation flag that the previous accepted
  snapshot did not; ``QOS_STATUS.URG`` when a snapshot shows more escalation events than the
  previous one. Writing 1 clears a bit; a set in the same cycle wins.

Register block implementation of the regulator registers
---------------------------------------------------------

``bsn_regblock`` has one ``bsn_qos_regs`` per present initiator (``rtl/regs``); the regulator
itself does its own crossings (``bsn_qos_cfg_if``, regulator document).

* Shadow and send registers. Each block keeps the shadow set (what the setting registers read
  back) and a send register that drives ``cfg`` of the interface. A commit copies the shadow set
  into the send register and raises ``commit_valid`` until ``commit_ready``; ``cfg`` changes only
  at the next commit, so it is stable while ``commit_valid`` is high and a shadow write is never
  held, lost or seen by a commit in flight.
* One commit at a time. The send register is loaded and ``commit_valid`` raised only when every
  commit handed over before has been applied (``snap.commit_epoch`` equals the commits handed
  over, a ``QOS_EPOCH_W``-bit wrapping count). The regulator therefore never holds two commits at
  once, and each handed-over commit counts exactly one application. A ``COMMIT`` written while an
  earlier one is pending waits and is then sent with the shadow set as it is at that time;
  several such writes merge into one. ``PENDING`` reads 1 from the ``COMMIT`` write until the
  regulator's snapshot shows that set applied. Software that writes a new set therefore waits
  for ``PENDING`` to clear first (the driver does).
* ``CLEAR`` raises ``clear_valid`` until ``clear_ready``; one more ``CLEAR`` written meanwhile is
  queued and handed over after it. ``CLEAR_PENDING`` reads 1 until a snapshot's
  ``clear_epoch`` equals the clears handed over. The ``CLEAR`` write sets the visible counters
  and ``QOS_STATUS.SAT`` to zero at once; snapshots taken before the clear was applied (their
  ``clear_epoch`` differs, or the clear is not yet handed over) are dropped.
* ``QOS_STATUS.SAT`` and ``URG`` are set from accepted snapshots (a saturation flag not in the
  previous accepted snapshot; an escalation count different from the previous one), and each
  such event also sets ``IRQ_STATUS.QOS_SAT`` or ``QOS_URG`` (the OR over all regulators).
* Multicast (``bsn_mcast_regs``, multicast document, section Registers). ``MCAST_GROUP[0..7]``
  are apb_clk registers that keep only the bits of ``INV_NODE_MASK`` (the others are written as
  zero and read as zero). A group write marks the control bundle pending; the eight sets travel
  in it (128 bits beside the congestion base) to one noc_clk copy, the ``mcast_mask`` output of
  the register block, which every initiator NI reads. ``MCAST_STATUS.PENDING`` is set by the
  write and cleared when a bundle transfer that started after the write has completed its
  four-phase handshake (the noc_clk copy is loaded one cycle after the destination's capture,
  well before the acknowledge returns low). ``IRQ_STATUS.MCAST_ERR`` (bit 12): the error log
  keeps a flag of a multicast-kind error (``ERR_KIND_MCAST_*``) reported since its previous
  snapshot and sends it with the next snapshot; every arriving snapshot with the flag sets the
  bit, also one that the log drops for its clear epoch, so every refused multicast access sets it.
* Congestion. ``CONG_BASE`` and ``CONG_SEL`` travel with the target cap and the log clear in the
  control bundle to noc_clk. There ``bsn_cong_readout`` registers the selected port's value
  (a multiplexer indexed by the selection, zero outside the mesh) together with the selection,
  and sends both back to back to apb_clk through its own handshake bundle synchronizer.
* The commit and clear handshakes carry assertions in the bound checker ``bsn_qos_regs_chk``
  (valid held until ready, ``cfg`` stable while ``commit_valid`` waits, no write lost, one
  commit at a time), bound by ``dv/assert/bsn_regs_chk.f``.

Router clock gating and fabric quiesce
--------------------------------------

Offsets 0x600-0x6ff; ``bsn_pm_regs`` (``rtl/regs``) holds them and does their crossings. The
behaviour is in the router document (Clock gating) and the integration guide (Fabric quiesce).

* ``PM_IDLE`` (0x600, RW): ``CYCLES`` (bits 15:0, reset 0), the idle time ``T`` of every
  router's gating controller; 0 keeps every router awake (gating off). It reaches ``noc_clk``
  through the handshake bundle synchronizer (latest value wins). Setting 0 wakes every sleeping
  router.
* ``PM_STATUS`` (0x604, RO, snapshot): ``ASLEEP`` (bits 15:0, bit n = router n in SLEEP;
  edge-pair uses bits 3:0), ``SAT`` (bit 16, some gated-cycle counter at its maximum).
* ``PM_CNT_SEL`` (0x608, RW): ``NODE`` (bits 5:0) selects the router whose gated-cycle counter
  ``PM_CNT_VALUE`` shows; ``SNAP_NODE`` (bits 21:16, RO) is the node of the latest
  ``PM_CNT_VALUE`` snapshot; ``CLEAR`` (bit 31, WO): writing 1 clears every gated-cycle counter
  and ``SAT`` (a count taken before the clear reached ``noc_clk`` is not shown after it).
* ``PM_CNT_VALUE`` (0x60c, RO, snapshot): ``COUNT``, the 32-bit saturating count of
  ``noc_clk`` cycles the selected router spent in SLEEP; zero for a node outside the mesh.
* ``QCH_CTRL`` (0x620, RW): ``SW_REQ`` (bit 0), a software quiesce request, held until written
  0; ``DENY_BOUND`` (bits 31:16, reset 0: never deny), the deny bound in ``noc_clk`` cycles.
* ``QCH_STATUS`` (0x624, RO, snapshot): ``STATE`` (bits 1:0: 0 RUN, 1 DRAIN, 2 QUIESCED,
  3 DENIED), ``QREQ`` (bit 4, synchronized ``qreq_n`` low), ``QACTIVE`` (bit 5, the ``noc_clk``
  term of ``qactive``: a request at an initiator NI's port or the fabric not drained),
  ``DRAINED`` (bit 6), ``ACCEPTS`` (bits 15:8) and ``DENIES`` (bits 23:16), wrapping counts of entries into
  QUIESCED and DENIED.
* Interrupts: ``IRQ_STATUS.QUIESCED`` (bit 8) is set when a snapshot shows ``ACCEPTS``
  advanced, ``QDENIED`` (bit 9) when ``DENIES`` advanced, ``PM_SAT`` (bit 10) when ``SAT``
  rises; enabled by the same bits of ``IRQ_ENABLE``.

Snapshots of the noc_clk state are taken continuously and reach ``apb_clk`` a few cycles of each
clock after the fact; while ``noc_clk`` is stopped (QUIESCED) they show the state before the
stop.

Driver: ``bsn_pm_set_idle(dev, cycles)`` writes ``PM_IDLE``; ``bsn_pm_gated_cycles(dev, node,
&count, polls)`` writes ``PM_CNT_SEL.NODE`` and polls until ``SNAP_NODE`` matches, then reads
``PM_CNT_VALUE``; ``bsn_pm_clear(dev)``; ``bsn_quiesce(dev, deny_bound, polls)`` writes
``QCH_CTRL`` with ``SW_REQ`` = 1 and polls ``QCH_STATUS.STATE`` until QUIESCED (returns 0) or
DENIED (returns ``BSN_ERR_DENIED`` after withdrawing the request); ``bsn_unquiesce(dev, polls)``
writes ``SW_REQ`` = 0 and polls until RUN.

Node bypass fault map
---------------------

Offsets 0x700-0x77f; ``bsn_fault_regs`` (``rtl/regs``) holds them and does their crossings. The
routing and bypass behaviour is in the router document (Node bypass and fault-aware routing),
the apply sequence in the integration guide (Node bypass).

* ``FAULT_MAP`` (0x700, RW): ``MAP`` (bits 15:0, reset 0), one bit per router (bit n = router
  of node n; edge-pair uses bits 3:0). Reads return the last accepted map. A write is refused,
  with PSLVERR, ``FAULT_MAP`` unchanged and ``FAULT_STATUS.REFUSED`` set, when any of these
  holds: ``FAULT_STATUS.PENDING`` is 1 (a change is still pending); a bit at or above the
  number of nodes is set; more than one bit is set (an unsupported set: the specification
  supports one failed router; every set of two or more is refused, among them each pair of
  which one is the other's bypass neighbour, which would isolate a tile). A write that is not
  refused is accepted, even with the map already applied: ``FAULT_MAP`` takes the value,
  ``PENDING`` becomes 1, and the map crosses to ``noc_clk`` through the handshake bundle
  synchronizer, where it is applied at the next drained fabric.
* ``FAULT_STATUS`` (0x704, W1C): ``APPLIED`` (bits 15:0, RO), the map the routers use
  (snapshot of the ``noc_clk`` register, taken after each apply); ``PENDING`` (bit 16, RO), an
  accepted write whose map is not yet applied (set by the write; cleared when the apply's
  snapshot reaches ``apb_clk``, in the same cycle that ``APPLIED`` shows the new map);
  ``REFUSED`` (bit 17, W1C), some ``FAULT_MAP`` write was refused since the last clear.
* Interrupt: ``IRQ_STATUS.FAULT`` (bit 11) is set when a change is applied (``PENDING`` falls)
  and when a write is refused; enabled by ``IRQ_ENABLE.FAULT``.

Reset empties the applied map (every router in service) in both domains.

Driver: ``bsn_fault_set(dev, map, polls)`` clears ``REFUSED``, writes ``FAULT_MAP``, returns
``BSN_ERR_REFUSED`` if ``REFUSED`` is then set, else polls ``PENDING`` until 0 (returns 0, or
``BSN_ERR_TIMEOUT``); ``bsn_fault_status(dev, &applied, &pending)`` reads ``FAULT_STATUS``.

Interrupt
---------

``IRQ_STATUS`` and ``IRQ_ENABLE`` have six bits: ``DECERR`` 0, ``QOS_SAT`` 1 (some regulator's
``QOS_STATUS.SAT`` was set), ``QOS_URG`` 2 (some regulator's ``QOS_STATUS.URG`` was set),
``QUIESCED`` 8, ``QDENIED`` 9 and ``PM_SAT`` 10 (Router clock gating and fabric quiesce, above),
``FAULT`` 11 (Node bypass fault map, above);
the other bits are reserved and read as zero. Each
status bit is set by its event, cleared by writing 1, and ``irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is non-zero. ``VERSION.MINOR`` is 1 from this map on.

Software
--------

``sw/bsn_regs.h`` (generated) gives offsets, shifts and masks, and index macros for the regulator
blocks; ``sw/bsn_driver.c`` is a small driver:

* ``bsn_init``: identification check, low-class cap, log clear, every interrupt status bit
  cleared, and (on request) the decode-error and both regulator interrupts enabled;
  ``bsn_num_ini`` reads ``CFG0.NUM_INI``.
* ``bsn_qos_program``: polls ``PENDING`` until an earlier commit has applied, writes a whole
  setting set (``QOS_CTRL`` to ``QOS_URG``), writes ``COMMIT`` and polls ``PENDING`` until the
  regulator has applied it; ``bsn_qos_shadow_read`` reads the shadow set back.
* ``bsn_qos_counters_read`` and ``bsn_qos_counters_clear`` (writes ``CLEAR``, polls
  ``CLEAR_PENDING``).
* ``bsn_cong_base_set`` and ``bsn_cong_read`` (writes ``CONG_SEL``, polls ``CONG_VALUE`` until
  its ``SEL_NODE`` and ``SEL_PORT`` show the selection).
* ``bsn_err_log_read``, ``bsn_err_log_clear`` and ``bsn_irq_service``, which serves the decode
  error as before and, for ``QOS_SAT`` and ``QOS_URG``, clears those ``IRQ_STATUS`` bits first and
  then every regulator's ``QOS_STATUS`` bits that it finds set, reporting them per initiator (an
  event between the two writes sets both again and is not lost).

Every poll stops after a caller-given number of reads and returns ``BSN_ERR_TIMEOUT``; an index
beyond ``NUM_INI`` (or a node or port outside the mesh) returns ``BSN_ERR_ARG``. The driver
reaches the block only through the caller's bus access hook (integration guide, Register
driver). ``make lint`` compiles the driver as C99 with warnings as errors; the top-level test
``sw_driver`` (edge-pair) runs it against the RTL (test plan).

Synthesis results (make synth)
------------------------------

Run: ``make synth`` (``syn/synth.sh``, unit ``regblock``), with the regulator registers and the
congestion read-out of this map. ``bsn_regblock`` at server-mesh
parameters (12 initiators, 4 targets, 4 x 4 mesh, 128-bit flits, configuration identifier 0), APB4
with 12-bit addresses and 32-bit data, in the flat-port wrapper
``syn/regblock/bsn_regblock_synth_top.sv``. The OpenROAD flow's synthesis step for ASAP7 (Yosys,
slang front end, mapping to the RVT cells with a delay target of 1.6 ns), then OpenSTA at the
slow corner (SS liberty, 0.63 V, 100 C) with ``syn/regblock/bsn_regblock.sdc``: ``apb_clk`` 10 ns
(100 MHz) on the APB ports, the flattened ports of the twelve regulator interfaces and ``irq``,
``noc_clk`` 1.6 ns (625 MHz) on the decode-error inputs, ``tgt_lo_cap``, ``cong_base`` and the
80 congestion values, input and output delays of 20 percent of the period of each port's clock,
both reset inputs excluded (before placement each is one unbuffered net). The two clocks are
asynchronous clock groups in the SDC: every path between them runs through the three handshake
bundle synchronizers (error log and congestion snapshots, control word; request and
acknowledge into two-flop synchronizers, the word held stable in its source register into its
destination register). ``syn/sta.tcl`` then times those crossing
paths on their own against a maximum delay of one ``noc_clk`` period (1.6 ns).

===================================  ===========================================================
Figure                               Result
===================================  ===========================================================
cells                                43,333
cell area                            6,257.4 um2
worst setup slack, ``noc_clk``       +296.4 ps, 25 cells: from an event-valid register of the
                                     error-protection log (``u_ras_regs.u_log.ev_valid_q``) to
                                     its saturating counters (``u_ras_regs.u_log.snap_count``)
worst setup slack, ``apb_clk``       +5290.0 ps, 14 cells: from input ``paddr`` through the read
                                     multiplexer to output ``prdata`` (zero-wait read, within
                                     the access phase)
crossing ``noc_clk`` to ``apb_clk``  +1421.8 ps against 1.6 ns, 2 cells: congestion snapshot
                                     word, source register to destination register
crossing ``apb_clk`` to ``noc_clk``  +1421.3 ps against 1.6 ns, 2 cells: control word, source
                                     register to destination register
===================================  ===========================================================

Both clocks are met and every crossing path is within one ``noc_clk`` period. What this is not:
timing before placement with ideal clocks and no wire parasitics (pin loads only); the slow
corner only (no fast corner, no hold check); no placement, clock tree or routing; no CDC
structure check beyond these timing reports; the edge-pair register block is not in
``make synth``.
