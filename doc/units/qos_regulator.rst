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
  Tokens are held in bytes with 8 fractional bits, signed. Every agent_clk cycle the rate is
  added and the sum is limited to ``depth``. A request of ``bytes`` is admitted when the tokens
  are at least ``min(bytes, depth)``; admission subtracts ``bytes`` (the tokens may go negative
  for a request larger than the depth, never below ``depth - 4096``). Over any interval of
  ``T`` agent cycles a direction therefore admits at most ``depth + rate * T`` bytes when no
  request exceeds the depth, and at most one request more otherwise. After reset and at every
  applied commit the bucket is full (tokens = depth of the set that applies).

Outstanding limit (per direction, when max_outst is non-zero)
  A count of transactions from the address handshake on ``dn`` to the last R beat (RLAST
  handshake on ``up``) or the B handshake on ``up``. A request is admitted only while the count
  is below ``max_outst``. The count is kept across commits.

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
  no added cycle. An enabled regulator adds at most one agent_clk cycle to an admitted request
  (AR to ``dn`` one cycle after AR on ``up`` at the latest when tokens and limits allow). The
  zero-load read latency and the read-stream targets hold with a regulator enabled at a rate
  above the stream's need.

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
