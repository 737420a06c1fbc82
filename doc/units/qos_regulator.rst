QoS regulator (bsn_qos_regulator)
=================================

One regulator per initiator port sits on the agent side, between the flat port and the width and
clock adapter: on the initiator's ``agent_clk`` (or ``noc_clk`` for a synchronous port). It limits
the bandwidth and the outstanding transactions of its initiator per direction, overrides AxQOS,
and escalates the QoS level of a request that it has held too long. Its settings are written over
APB to shadow registers and carried to the agent domain by a commit, which takes effect at a
quiet point. This section is the specification that the regulator tests check.

Parameters and ports
--------------------

==================  =======  ==============================================================
Parameter           Default  Meaning
==================  =======  ==============================================================
``DATA_W``          128      agent-side AXI data width (32, 64 or 128)
``ID_W``            8        AXI ID width
``ADDR_W``          40       AXI address width
==================  =======  ==============================================================

=====================  ========  ===========================================================
Port                   Dir       Meaning
=====================  ========  ===========================================================
``agent_clk``,         in        the agent domain clock and its synchronous active-high reset
``agent_rst``
``up``                 sub       ``bsn_axi_if``: the initiator (agent) side, agent domain
``dn``                 mgr       ``bsn_axi_if``: toward the width and clock adapter
``apb_clk``,           in        the register block's clock and its reset
``apb_rst``
``cfg``                reg_side  ``bsn_qos_cfg_if``: shadow set, commit, counter clear and
                                 status snapshots, apb_clk domain
=====================  ========  ===========================================================

Settings (``bsn_qos_pkg::qos_cfg_t``)
-------------------------------------

Per direction (read: AR, R; write: AW, W, B):

=============  ====================================================================================
Field          Meaning
=============  ====================================================================================
bucket_en      1: a request waits for tokens (token bucket below); 0: no bandwidth limit
rate           tokens added per agent_clk cycle, in bytes, unsigned 8.8 fixed point
depth          bucket depth in bytes (the most tokens the bucket holds)
max_outst      outstanding-transaction limit; 0: no limit
ovr_en         1: the request's AxQOS is replaced by ovr_qos
ovr_qos        the override AxQOS value
=============  ====================================================================================

For the regulator as a whole: ``urg_bound`` (agent cycles; 0 turns escalation off) and
``urg_qos`` (the AxQOS of an escalated request). The all-zero set, the reset value, is a
disabled regulator.

Behaviour
---------

Request size
  ``bytes = (AxLEN + 1) << AxSIZE`` at the agent side (``bsn_qos_pkg::axi_req_bytes``).

Token bucket (per direction, when bucket_en)
  Tokens are held in bytes with 8 fractional bits, signed. ``K(t)`` is the token count of agent
  cycle ``t``: it holds the rate of every cycle before ``t`` and the charge of every address
  handshake on ``dn`` before ``t``. From one cycle to the next

  ::

      K(t+1) = min(K(t) + rate, depth) - a(t)

  where ``a(t)`` is the bytes of the address handshake on ``dn`` in cycle ``t`` (0 without one).
  A request at ``up`` in cycle ``t`` is admitted in cycle ``t`` when ``K(t) >= min(bytes,
  depth)``, ``bytes`` being the request's own size in that cycle (from its AxLEN and AxSIZE on
  ``up``). The handshake of cycle ``t - 1`` is already charged in ``K(t)``, so a request that
  follows a handshake in the next cycle is compared against the tokens less the request before
  it, and a direction admits one request per agent cycle while the tokens cover each request.
  An admitted request that waits on ``dn`` for AxREADY is charged at its handshake; no other
  request of its direction is admitted meanwhile, and the tokens only grow, so it stays covered.
  For a request larger than the depth the compare needs a full bucket (``K(t) = depth``), and
  its charge takes the tokens below zero, never below ``depth - 4096``.

  Bound: over any interval of ``T`` agent cycles under one set, a direction's address handshakes
  on ``dn`` carry at most

  ::

      depth + rate * T + max(0, B - depth)      bytes

  with ``B`` the largest request charged (at most 4096 bytes: an AXI burst does not cross a 4 KB
  boundary). The extra term is zero when no request exceeds the depth: then the bound is
  ``depth + rate * T`` exactly. (From the update, ``a(t) <= K(t) - K(t+1) + rate``; summed over
  the interval, with ``K <= depth`` at its start and ``K >= min(0, depth - B)`` at its end.)
  After reset and at every applied commit the bucket is full (``K = depth`` of the set that
  applies).

Outstanding limit (per direction, when max_outst is non-zero)
  A count of transactions from the address handshake on ``dn`` to their end on ``up``: the read
  count takes each AR and ends it at its last R beat (RLAST handshake); the write count takes
  each AW and ends it at its B handshake. An AXI5 atomic is one transaction of the write
  direction, also when it returns R beats (AtomicLoad, AtomicSwap, AtomicCompare): its R burst
  ends no read, and it ends once, at its B. A request is admitted only while the count is below
  ``max_outst``. The count is kept across commits.

Admission and holding
  A request at ``up`` (AxVALID high) is held (not passed to ``dn``) while its direction's
  bucket or outstanding limit does not admit it, or while a commit is pending (below). A held
  request stays on ``up`` unchanged (AXI: VALID stays high). An admitted request is passed to
  ``dn`` with its AxQOS replaced as below; W, B and R pass unchanged, with no added cycle.

AxQOS
  An escalated request carries ``urg_qos``; otherwise, with ``ovr_en``, ``ovr_qos``; otherwise
  the initiator's AxQOS.

Urgency escalation (when urg_bound is non-zero)
  Per direction, a wait counter counts the agent cycles that the request at ``up`` has been held
  by the regulator (it is cleared when the request is passed). When it reaches ``urg_bound``
  the request is escalated: it still waits for its tokens and its outstanding limit (so the
  regulator never admits more than the bucket allows: escalation changes the request's priority
  in the fabric, not the bandwidth), and it leaves with ``urg_qos``. Every escalation counts one
  event (``qos_snap_t.urg_events``, wrapping), which sets ``QOS_STATUS.URG``.

Added latency
  A disabled regulator (every field of the applied set zero) passes AR and AW combinationally:
  no added cycle. An enabled regulator admits a request in the first cycle in which its
  admission terms hold (tokens as above, outstanding limit, no pending commit); it adds no cycle
  of its own: a request whose terms hold when it arrives on ``up`` is on ``dn`` in that cycle.
  The specification's allowance for an enabled regulator is at most one agent_clk cycle. The
  zero-load read latency and the read-stream targets hold with a regulator enabled at a rate
  above the stream's need.

Throughput
  Each address channel passes one request per agent cycle (back to back, with ``dn`` AxREADY
  high) whenever the admission terms hold for each request in its own cycle; with a bucket
  enabled that is whenever ``K(t)`` covers the request of cycle ``t``, whether the bucket is
  full or not.

Counters (agent domain, saturating at ``2**32 - 1``)
  ``rd_bytes``, ``wr_bytes``: bytes of requests at their address handshake on ``dn`` (whether or
  not the regulator is enabled). ``rd_stall``, ``wr_stall``: agent cycles in which a request of
  that direction was held by the regulator (AxVALID on ``up`` high and not passed because of
  tokens, outstanding limit or a pending commit); cycles in which the adapter holds AxREADY low
  are not counted. A counter that reaches its maximum stays there and sets its saturation flag
  (``qos_snap_t.sat``), which sets ``QOS_STATUS.SAT``. A clear (``clear_valid``) sets all four
  counters and the flags to zero in the agent domain; ``qos_snap_t.clear_epoch`` counts the
  clears applied.

Commit and quiet point
  A commit hands the whole shadow set to the regulator (``commit_valid`` / ``commit_ready`` on
  apb_clk); it crosses to the agent domain through ``bsn_hs_sync``. From its arrival there until
  it is applied the commit is pending: the regulator admits no new AR or AW. It is applied in the
  first agent cycle that is a quiet point: no write burst in progress (every AW passed to ``dn``
  has had its WLAST handshake on ``up``) and no address handshake on ``dn`` in that cycle. A
  request held at ``up`` at that moment is evaluated with the new set from the next cycle on; no
  request is ever evaluated partly under each. The old set therefore holds for every request
  admitted before the quiet point, the new one for every request after it. Applying fills the
  bucket to the new depth, keeps the outstanding counts and counters, and increments
  ``qos_snap_t.commit_epoch``. A second commit that arrives while one is pending replaces it.

Status snapshots
  The agent domain sends ``qos_snap_t`` (counters, flags, epochs, event count) to apb_clk
  through ``bsn_hs_sync`` back to back; the register block keeps the latest.

Reset
  Both domains reset together (the top resets every domain from its own input). After reset the
  applied set is all zero, the bucket is full at depth zero, the counts and counters are zero.
  The regulator has no READY of its own: AxREADY and WREADY at ``up`` are those of ``dn``
  (AxREADY ANDed with admission), so they are low while the adapter below holds them low in
  reset.

Microarchitecture
-----------------

This part describes how ``rtl/qos/`` builds the specification above; where the build differs
from or sharpens the text, the section "Deviations and clarifications" says so.

Structure
~~~~~~~~~

=======================  ========  ==============================================================
Module                   Count     Function
=======================  ========  ==============================================================
``bsn_qos_regulator``    1         top: wiring, W/B/R pass-through, AR/AW payload pass-through
``bsn_qos_gate``         2         admission gate of AR and of AW, AxQOS rewrite,
                                   raised-request flag, registered handshake bytes
``bsn_qos_bucket``       2         token bucket of a direction, its whole-token count
``bsn_qos_tok_cmp``      2         compare of the whole-token count against the request at
                                   ``up``
``bsn_qos_outst``        2         outstanding-transaction count of a direction and its limit
``bsn_qos_amo_ids``      1         one flag per AXI ID of an outstanding atomic that returns R:
                                   tells its R burst from a read's
``bsn_qos_urg``          2         urgency timer of a direction (wait count, escalated flag)
``bsn_qos_counters``     1         byte and stall counters, flags, clear epoch, escalation count
``bsn_qos_sat_cnt``      4         one saturating 32-bit counter with its flag
``bsn_qos_commit``       1         pending commit, write-burst count, quiet point, applied set,
                                   commit epoch
``bsn_qos_cdc``          1         two ``bsn_hs_sync``: command word to the agent domain,
                                   snapshot to apb_clk
=======================  ========  ==============================================================

Every admission term but one is a register or a compare of registers; the token compare also
takes AxLEN and AxSIZE of the request at ``up`` (below). Nothing from ``dn`` enters the decision
except ``AxREADY`` itself, so each address channel carries two combinational gates after
``open``::

    dn.AxVALID = up.AxVALID && open        up.AxREADY = dn.AxREADY && open
    open       = raised_q || (!pending && outst_ok && (tok_full || tok_ge_req))

The AR/AW payload passes as wires; AxQOS passes through one 3:1 multiplexer whose selects are
registers (escalated flag, ``ovr_en`` of the applied set). W, B and R are wires.

Admission, pipeline and added cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``raised_q`` is set when ``dn.AxVALID`` was high without ``dn.AxREADY``: a raised request stays
raised whatever happens to the admission terms meanwhile (a commit arriving is the only term
that can withdraw an admission; tokens only grow and the count only falls while a request
waits), so ``dn`` never sees a VALID dropped or a payload changed before its handshake.

Every term is evaluated in the cycle itself for the request at ``up`` in that cycle:

* Bucket disabled, or bucket full and settled (``tok_full``: no charge outstanding and
  ``tokens = depth``, which covers ``min(bytes, depth)`` for any request): no size needed. The
  all-zero set is this case.
* Bucket enabled and not full: ``tok_ge_req``, the token compare below, against the request's
  bytes from its AxLEN and AxSIZE on ``up`` in the same cycle.
* Outstanding limit and pending commit: register terms.

No term needs a cycle of its own, so a request whose terms hold passes in the cycle it arrives
(no added cycle), and one request per cycle passes while the terms hold for each (after a
handshake in cycle ``t``, the request of cycle ``t + 1`` is compared against the tokens less the
bytes of the handshake of cycle ``t``). A 128-bit port's 16-beat bursts need one request in 16
cycles; a stream of single beats at full rate needs one per cycle.

Token bucket arithmetic
~~~~~~~~~~~~~~~~~~~~~~~

Tokens are a signed 26-bit register ``tok_q``: 8 fractional bits (the rate's), 18 integer bits
(depth up to 65535 plus one rate step, down to ``-32768`` for the largest request that the byte
count can express, a 256-beat burst of 128 bytes). The address handshake's bytes are registered
in the gate (``hs_q``, ``hs_bytes_q``); the bucket subtracts them one cycle later, so no input
port feeds the adder. With ``K`` the token count of the specification and ``s`` the bytes of
the previous cycle's handshake (0 without one, or without ``bucket_en``), ``tok_q = K + s`` and
the update ``K' = min(K + rate, depth) - a`` becomes

::

    tok_q' = min(tok_q + rate - s, depth)       (depth on apply: the bucket is full)

one three-operand add with, side by side, the sign of the same sum less the depth as the clamp
select. ``full_q`` records that the clamp was taken (``tok_q = depth``); the bucket is full
(``K = depth``) when also no charge is outstanding: ``tok_full = !bucket_en || (full_q &&
!hs_q)``. Without ``bucket_en`` nothing is charged.

Token compare (``tok_ge_req``), in the cycle of the request, for the request at ``up``:

1. Whole tokens less the request in flight, a register: ``k = floor(tok_q) - s``, held in
   ``tok_net_q`` (19 bits, signed) and loaded one cycle ahead with the next cycle's value: the
   next ``tok_q`` rounded down, less the bytes of this cycle's handshake (which the next
   ``tok_q`` still holds, charged one cycle later). The fractional bits do not take part: ``s``
   and the request's bytes are whole bytes, so ``K >= bytes`` exactly when ``floor(K) >=
   bytes``, and ``floor(K) = k``. No handshake takes place in an apply cycle (``pending`` admits
   nothing and no request is raised), so the charge is taken under the one ``bucket_en`` that
   holds on both sides of it; after reset and after an apply ``k`` is the whole tokens of
   ``tok_q`` with nothing in flight.
2. Against ``bytes = (AxLEN + 1) << AxSIZE`` without forming ``bytes``: for an integer
   ``k >= 0``, ``k >= (AxLEN + 1) * 2**z`` exactly when ``(k >> z) > AxLEN``. For each of the
   eight sizes ``z`` the bucket compares ``k[z+7:z]`` with AxLEN (8 bits) and ORs the bits of
   ``k`` above ``z + 7`` (``k >> z`` at least 256); AxSIZE then selects one of the eight
   results; a negative ``k`` gives 0.

``tok_ge_req`` therefore is ``K >= bytes``; with ``K <= depth`` always, ``tok_full ||
tok_ge_req`` is ``K >= min(bytes, depth)``, the specification's rule (a request larger than the
depth passes only with ``tok_full``). The admitted bytes obey the specification's bound exactly:
over ``T`` cycles at most ``depth + rate * T`` bytes, plus ``B - depth`` when a request of
``B > depth`` bytes was charged.

Timing of the compare: ``k`` is a register, so the admission has no adder: from ``tok_net_q``
and from AxLEN and AxSIZE on ``up`` an 8-bit compare, an 8:1 select, then ``open`` and the
gates to ``dn.AxVALID`` and ``up.AxREADY``; the subtractions (``tok_q`` update, then the whole
bytes less the handshake's) end in registers. The longest path from ``up`` is AxLEN through the
compare and the gate to ``dn.AxVALID`` or ``up.AxREADY``. The compare is a tree (per bit
greater and equal, then three levels merging neighbouring groups) and the select a tree of 2:1
stages on AxSIZE, in ``bsn_qos_tok_cmp``, which like ``bsn_qos_bucket`` is a level of hierarchy
of its own (synthesis attribute ``keep_hierarchy``): the gate mapping knows no port delays, and
in the flattened regulator it maps the smaller ripple compare and deepens the bucket's
arithmetic into the whole-token register, beyond the AxVALID budget (layout document,
Constraints) and the cycle; mapped alone, each unit's trees are its own critical paths and
stay trees. For the same reason the outstanding count forms its increment and decrement from
the register as kept nets (attribute ``keep``), and the handshakes only select among them.
With a bucket enabled, ``dn.AxVALID`` and ``up.AxREADY`` therefore depend combinationally on
``up`` AxLEN and AxSIZE (AXI allows both: a VALID does not depend on its READY, and a READY may
depend on the payload).

Outstanding count and urgency timer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The count (10 bits per direction) increments at the address handshake on ``dn``; the read count
decrements at the RLAST handshake on ``up`` of a read, the write count at the B handshake on
``up``; an increment and a decrement in one cycle cancel. An atomic that returns R
(``AWATOP[5]`` set) is told by its ID: ``bsn_qos_amo_ids`` keeps one flag per AXI ID
(``2**ID_W`` flags, 256 at an 8-bit ID), set at the atomic's AW handshake on ``dn`` and cleared
at the RLAST handshake with that RID; an RLAST whose RID has its flag set is the atomic's and does
not decrement the read count. AXI5 keeps an atomic's ID unique among all outstanding
transactions, reads included, so the flag names one burst. The lookup is one ``2**ID_W``:1
multiplexer on RID from the flags (no search), ahead of the count's next-state logic; an
atomic's R cannot arrive in the cycle of its own AW handshake. ``outst_ok`` compares the registered count with
``max_outst`` (8-bit compare). The count runs past 255 without a limit and is kept across commits.

The urgency timer (16 bits per direction) counts the cycles in which the request at ``up`` is
held (``up.AxVALID`` high, ``dn.AxVALID`` low: by tokens, limit or pending commit) and clears at the handshake. The cycle whose count reaches
``urg_bound`` sets the escalated flag and gives one event; from the next cycle the request
carries ``urg_qos``. The flag only changes while the request is held, so the AxQOS of a raised
request is stable. A set with ``urg_bound = 0`` drops the escalation of a request at once.

Counters
~~~~~~~~

Four ``bsn_qos_sat_cnt``: the byte counters add ``hs_bytes_q`` when ``hs_q`` (one cycle after
the handshake), the stall counters add one for a registered copy of the held flag (one cycle
after the held cycle), so every 32-bit adder starts at flops. Saturation: a second adder
``cnt + inc + 1`` beside the sum gives the carry that says the sum reached ``2**32 - 1``; the
counter then stays at all ones and its flag is set. A clear zeroes counters and flags in the
cycle it arrives (a handshake of the cycle before is not counted) and increments
``clear_epoch``. ``urg_events`` adds both directions' events (0 to 2 per cycle), wrapping.

Commit, quiet point and the crossing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``bsn_qos_cdc`` offers one ``bsn_hs_sync`` (``WIDTH`` 114: the 112-bit set, a commit flag, a
clear flag) whenever ``commit_valid`` or ``clear_valid`` is high; ``commit_ready`` and
``clear_ready`` are its source ready, so a commit and a clear offered together are taken in one
transfer. In the agent domain the word arrives as a one-cycle strobe: a commit loads the pending
register (112 bits; a later commit replaces it) and sets ``pending``; a clear acts at once. The
second ``bsn_hs_sync`` (``WIDTH`` 148, ``qos_snap_t``) is offered a snapshot in every agent cycle
and captures it whenever its source is ready (once per four-phase handshake, a few apb_clk
cycles); each delivered word is one cycle's coherent state.

``bsn_qos_commit`` keeps a signed write-burst count (AW handshakes on ``dn`` less ``WLAST``
handshakes on ``up``, negative while W leads AW) and applies in the first cycle with
``pending``, a count of zero or less, and no raised request on AR or AW. All three are
registers, so the apply cycle admits nothing (``pending`` is still high) and the new set governs
admission from the next cycle; applying loads the applied set (112 bits), fills both buckets to
the new depths and advances ``commit_epoch``. Latency of a commit: the crossing (3 to 4 agent
cycles after the apb_clk handshake), then at least one cycle pending.

Sizes
~~~~~

Agent domain: applied set 112, pending set 112, command destination word 114, snapshot source
word 148, counters 4 x 32 + 4 flags, tokens 2 x 26 + 2 full flags, whole tokens less the charge
in flight 2 x 19, handshake bytes 2 x 16, outstanding counts 2 x 10, atomic ID flags
``2**ID_W``, wait counts 2 x 16, write-burst count 10, epochs and event count 16, plus single
control flops and the synchronizer flops. apb_clk domain: command source word 114, snapshot destination word 148.

Elaboration checks
~~~~~~~~~~~~~~~~~~

``DATA_W`` is 32, 64 or 128; ``ID_W`` 1 to 10 (one atomic ID flag per ID); ``ADDR_W`` 12 to
64; the widths of both ``bsn_axi_if`` ports equal the parameters; ``QOS_REQ_BYTES_W`` holds 256 x 128 bytes. In the
sub-modules: the token width holds the depth plus one rate step, signed, and a request's bytes;
the outstanding count is wider than the limit; the write-burst count is signed (at least 2 bits);
a saturating counter's increment is no wider than the counter.

Deviations and clarifications
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These points go beyond the specification text above or settle what it leaves open.

* Quiet point: besides the two conditions above, the regulator also waits until no address
  request is raised on ``dn`` waiting for its handshake. Such a request was admitted under the
  old set; applying under it would charge it to the new bucket and change its AxQOS while VALID
  is high. Since a pending commit admits nothing new, the wait ends with the adapter's next
  address handshake.
* Commit epoch after a replaced commit: when a second commit replaces a pending one, applying
  advances ``commit_epoch`` by the number of commits received since the last apply (two, or
  more), not by one. The register block shows a commit pending while the commits it handed over
  differ from ``commit_epoch``; counting only applied sets would leave that difference for ever
  after a replacement.
* Token range: the lower bound is ``min(0, depth - 4096)`` bytes for requests of at most 4 KB
  (an AXI burst does not cross a 4 KB boundary): with a depth above 4096 the tokens can reach 0,
  which is below ``depth - 4096``. The checker checks ``[min(0, depth - 4096), depth]``.
* Held cycles: every cycle with ``up.AxVALID`` high and ``dn.AxVALID`` low counts in
  ``rd_stall``/``wr_stall`` and in the urgency wait; the regulator adds no cycle of its own, so
  these are the cycles in which tokens, the limit or a pending commit hold the request.
* ``cfg.snap`` is unknown until the first ``snap_valid`` after reset (the register block keeps
  its own copy from ``snap_valid`` on).

Lint of the unit alone
~~~~~~~~~~~~~~~~~~~~~~

With interface ports at its top, the unit needs slang's ``--allow-toplevel-iface-ports`` (also
for Yosys ``read_slang``); Verilator sees one side of ``bsn_qos_cfg_if`` only and reports the
other side's signals as undriven or unused, waived in ``lint/verilator.vlt`` for that interface
file (at the top level both sides are connected and ``make elab`` fails on an undriven net).
The flat-port synthesis wrapper ``bsn_qos_synth_top`` lints clean without either option. The
module imports ``bsn_qos_pkg`` only: importing ``bsn_pkg`` as well would make the parameter
``ADDR_W`` hide ``bsn_pkg::ADDR_W`` (a Verilator warning); the parameters and ports are as
listed above.

Verification
~~~~~~~~~~~~

Bound checker ``bsn_qos_chk`` (``dv/assert``, bound by ``bsn_qos_bind``, list
``dv/assert/bsn_qos_chk.f``): AR and AW VALID held and payload stable until READY on ``up`` and
on ``dn``; requests on ``up`` at most 4 KB; the request on ``dn`` is the one on ``up`` (same
address, ID, length, size, same READY); no ``dn`` request raised while a commit is pending other
than one raised before; with a limit, no address handshake at or above ``max_outst``, and a
count above a lowered limit never grows; with the all-zero set and no commit pending, AR/AW
VALID and AxQOS pass unchanged in the same cycle; counters never decrease without a clear and
are zero after one; an apply only while pending, with no write burst in progress (the checker
counts AW handshakes on ``dn`` and ``WLAST`` handshakes on ``up`` itself) and no address
handshake; true tokens within ``[min(0, depth - 4096), depth]`` with the bucket enabled. The
handshake and 4 KB checks are also off while the reset input of the regulator's clock domain is
low (a shipped top: the initiator's ``noc_rst_n`` or ``agent_rst_n``, from ``bsn_noc_rst_in``
bound into ``bsn_noc``; tied high in the unit benches), from its fall between clock edges until
``agent_rst`` follows. The two ``bsn_hs_sync`` carry their own checker (``bsn_common_chk.f``).

The unit testbench is written separately from this page (``dv/tb/qos``). A bring-up test of the
designer's, ``dv/tb/qos_smoke`` (build ``qos_smoke``, list ``qos_smoke``), puts the regulator
between a random AXI4 manager and a subordinate model, drives the configuration port in the
register block's place and compares the counters of the last snapshot with its own tallies
(bytes of the ``dn`` address handshakes, cycles with ``up.AxVALID`` high and ``dn.AxVALID`` low):

=================  ==============================================================================
Test               What it checks
=================  ==============================================================================
``qos_pass``       all-zero set, random traffic with backpressure: nothing held, counters exact
``qos_rate``       buckets on both directions (8 and 4 bytes per cycle): the bound
                   ``depth + rate * T`` on every interval, at least 0.9 of the rate admitted
``qos_outst``      limits 2 (read) and 1 (write) with 40-cycle responses: reached, never exceeded
``qos_urg``        override and escalation: each ``dn`` AxQOS against the rule (urgency level
                   after ``urg_bound`` held cycles); ``urg_events`` equals the escalations; with
                   bound 3 and random response latency, hold times around the bound
``qos_commit``     60 random sets (one in four all zero) and clears committed while slow write
                   bursts are in progress and requests wait on ``dn``; every commit applied; then
                   exact counters
``qos_latency``    added cycles of a read: disabled, bucket full, bucket below full with tokens
=================  ==============================================================================

Run: ``make test LIST=qos_smoke``: 6 passed, 0 failed (seed 1); the six tests also passed by
hand on seeds 2 and 3. Measured (``make test``, ``qos_smoke``): ``qos_rate`` read 8.098 bytes per
cycle at rate 8.000 and write 4.023 at rate 4.000 (over a window that starts with a full
bucket, so the depth adds to the bytes); ``qos_latency`` 0 added cycles disabled, 0 with a full
bucket, 0 with the bucket below full. With the registered whole-token count and the compare
and select trees: the lists ``qos`` (27) and ``qos_smoke`` (6) from their binaries, 33 passed,
0 failed (seed 1); the unit model's bucket bound held in every test. A test of one admission
per cycle with the bucket below full is not in these lists yet. A SymbiYosys k-induction proof
(run by hand, not part of ``make formal``) of the bucket before against after the registered
count, under the regulator's environment (no handshake in an apply cycle, settings that change
only after an apply), shows equal ``tok_full``, ``tok_ge_req`` and ``tok_q`` in every cycle.

Fourteen faults planted one at a time on a copy of the RTL (never in the product) and run
against the six tests; each was caught (first test and report). They were run on the admission
logic that took the token compare from a registered request size one cycle after the request
arrived (a candidate register, now removed), and have not been run again on the compare against
the request at ``up`` described above:

==================================================  =========================================
Fault                                               Caught by
==================================================  =========================================
raised request not kept (``raised_q`` dropped)      ``qos_commit``: ``a_dn_aw_stable``
bucket not limited to the depth                     ``qos_rate``: ``a_rd_tokens``
apply ignores write bursts in progress              ``qos_commit``: ``a_apply_quiet``
admission ignores a pending commit                  ``qos_commit``: ``a_no_ar_while_pending``
outstanding limit compared with ``<=``              ``qos_outst``: over the limit
escalation one cycle late                           ``qos_urg``: AxQOS at bound 3
stall counter counts the other direction's holds    ``qos_rate``: ``rd_stall``
full bucket trusted in the cycle after a handshake  ``qos_rate``: rate bound
half the bytes charged to the bucket                ``qos_rate``: rate bound
commit epoch advanced by one for a replaced commit  ``qos_commit``: no snapshot epoch
candidate kept valid across its handshake           ``qos_rate``: rate bound
escalated AxQOS never selected                      ``qos_urg``: AxQOS after 64 cycles
counter clear ignored                               ``qos_urg``: ``a_cnt_clear``
read count decremented on every R beat              ``qos_outst``: over the limit
==================================================  =========================================

Not run: the saturation of a 32-bit counter (2**32 bytes or cycles is out of reach of a
simulation; the flag logic is covered by the checker's monotonic property only) and any
gate-level simulation of the regulator. Inside ``bsn_noc`` the regulator runs in the top-level
tests (``qos_reprogram``, ``hotspot``, ``sw_driver``), not in this unit bench.

Synthesis results (make synth)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Run: ``make synth`` unit ``qos`` (``bash syn/synth.sh qos``): ``bsn_qos_regulator`` with
``DATA_W`` 128, ``ID_W`` 8, ``ADDR_W`` 40, in the flat-port wrapper
``syn/qos/bsn_qos_synth_top.sv``. The OpenROAD flow's synthesis step for ASAP7 (Yosys, slang
front end, RVT cells, delay target 1.6 ns), then OpenSTA at the slow corner with
``syn/qos/bsn_qos.sdc``: the agent clock at 1.6 ns (the worst case, a synchronous port at
``noc_clk``) on every AXI port, ``apb_clk`` 10 ns on the configuration port; the budgets that
compose with the regulator's neighbours (layout document, Constraints): 20 percent in and out
on ``up``, 40 percent output delay on ``dn_awvalid`` and ``dn_arvalid``, 50 percent on the other
``dn`` outputs and input delay on the ``dn`` inputs; minimum delays, a driving cell and a load
on every port; both resets excluded before placement; the two clocks asynchronous groups whose
crossing paths ``syn/sta.tcl`` times against one agent-clock period.

==================================  ===============================================================
Figure                              Result
==================================  ===============================================================
cells                               9316 (1365 flip-flops)
area                                1260.4 um2 (497.5 um2 in flip-flops)
agent_clk worst setup slack         +158.2 ps, depth 10: from ``up_awlen`` through the token
                                    compare and the gate to ``dn_awvalid``, within the 640 ps that
                                    the port budgets leave between ``up`` and ``dn``;
                                    ``up_arlen`` to ``dn_arvalid`` +158.9 ps
apb_clk worst setup slack           +7779.8 ps (``commit_valid`` into the command source word)
agent_clk to apb_clk crossing       +1422.0 ps (snapshot word into its destination register)
apb_clk to agent_clk crossing       +1422.0 ps (command word into its destination register)
==================================  ===============================================================

Other paths of the same netlist (OpenSTA, same constraints): the applied set into the
whole-token register +177.0 ps; ``dn_rid`` through the atomic-ID lookup into the read
outstanding count +228.5 ps; ``up_arsize`` to ``dn_arvalid`` +222.3 ps; from a register to
``dn_arvalid`` +434.0 ps (from ``tok_net_q``); ``up_arvalid`` to ``dn_arvalid`` +561.4 ps;
``dn_arready`` to ``up_arready`` +401.8 ps. The +80 ps floor is met. The netlist keeps
``bsn_qos_bucket`` and ``bsn_qos_tok_cmp`` as modules of their own (``keep_hierarchy``).
Nothing was placed or routed.

Resource cost: per regulator about 9,300 cells and 1.3 thousand um2 before placement, about
40 percent of it in flip-flops. The setting and snapshot words take 748 of the 1365
flip-flops: applied and pending set (2 x 112), the command word at both ends of its crossing
(2 x 114) and the snapshot word at both ends of its own (2 x 148); the four 32-bit counters
take 128 and the atomic-ID flags 256.
