Registers
=========

The register block (``bsn_regblock``) is an APB4 subordinate on ``apb_clk`` with a 4 KB window of
32-bit registers at word-aligned offsets. Every access completes with zero wait states (PREADY
high in the access phase). An access to an offset that is not in the table returns PSLVERR and
has no effect. PSTRB selects the bytes that a write changes; PPROT is accepted and not checked.

The map has one source, ``sw/bsn_regs.tsv``; ``sw/gen_regs.py`` generates from it the RTL package
``rtl/regs/bsn_regs_pkg.sv``, the C header ``sw/bsn_regs.h`` and the table below, and
``make lint`` (``regs-check``) fails if any of them is stale.

.. include:: registers_table.rst

Notes
-----

* ``ID``, ``VERSION`` and ``CFG0`` read the configuration (the reset column shows zero for fields
  that come from parameters).
* ``ERR_STATUS``: the log holds the first decode error since the last clear; writing 1 to
  ``VALID`` clears the log and the count. The log itself sits in the noc_clk domain; the
  registers show its latest snapshot, which crosses to apb_clk through the handshake bundle
  synchronizer a few cycles of each clock after the error. A snapshot taken before a clear took
  effect is discarded, so a clear followed by a new error always shows the new error.
* ``IRQ_STATUS.DECERR`` is set when a decode error appears in the log; ``irq`` is high while
  ``IRQ_STATUS & IRQ_ENABLE`` is non-zero. Writing 1 clears the bit; a new error in the same
  cycle sets it again.
* ``TGT_LO_CAP`` reaches every target NI in the noc_clk domain through the handshake bundle
  synchronizer (the latest written value wins).

Reserved for units not built in this release
--------------------------------------------

=========  ===================================================================================
Offsets    Use
=========  ===================================================================================
0x044      congestion base of the adaptive response routing
0x100 up   QoS regulator settings with commit, and the per-regulator byte and stall counters,
           0x40 bytes per initiator
=========  ===================================================================================

These offsets return PSLVERR until their units are built.

Software
--------

``sw/bsn_regs.h`` (generated) gives offsets, shifts and masks; ``sw/bsn_driver.c`` is a small
driver: ``bsn_init`` (identification check, low-class cap, log clear, interrupt enable),
``bsn_err_log_read``, ``bsn_err_log_clear`` and ``bsn_irq_service``. ``make lint`` compiles it as
C99 with warnings as errors; it is not run against the RTL.
