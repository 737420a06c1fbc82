Known issues
============

Each line: what, and why. Tests listed here run in ``make test`` and are reported, but do not
fail it (``dv/tests/known_failures.list``).

Features not yet built
----------------------

* QoS regulators (token buckets, outstanding limits, AxQOS override, urgency escalation, shadow
  registers with commit) and their registers and counters: not built in this release.
* Adaptive response routing, the congestion monitor and the adaptive route selector: not built;
  both response VCs route XY.
* The hotspot target (a regulated high-priority initiator receiving at least 90 percent of its
  share): not measured, as the regulators are not built.
* coverage, formal (beyond the common cells), mutants and pnr flows: not run.
