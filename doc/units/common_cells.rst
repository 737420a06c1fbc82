Common cells
============

The common cells are the only place where RAMs, synchronizers and clock or reset crossings are
built. Every other unit instantiates them. All cells use the clock ``clk`` and the active-high
synchronous reset ``rst`` unless they have two domains. Port lists below are the contract; the
microarchitecture notes and verification status are completed with the RTL.

bsn_fifo
--------
Synchronous FIFO in flops. Parameters ``WIDTH`` (>= 1), ``DEPTH`` (>= 2, any value, not only a
power of two). Zero-latency read port: ``pop_data`` shows the oldest entry while ``empty`` is low.

====================  =====  ============================================================
Port                  Dir    Meaning
====================  =====  ============================================================
clk, rst              in     clock, synchronous reset (empties the FIFO)
push                  in     write ``push_data``; illegal when ``full`` unless ``pop`` is
                             also high in the same cycle
push_data[WIDTH]      in     data to write
full                  out    no free entry
pop                   in     remove the oldest entry; illegal when ``empty``
pop_data[WIDTH]       out    oldest entry (valid while ``!empty``)
empty                 out    no entry
count[$clog2(DEPTH+1)] out   number of entries
====================  =====  ============================================================

bsn_skid_buf
------------
Two-entry register slice with valid/ready on both sides; full throughput, registered ``in_ready``
and ``out_valid``. Parameter ``WIDTH``. Ports: ``clk, rst, in_valid, in_ready, in_data[WIDTH],
out_valid, out_ready, out_data[WIDTH]``. Latency one cycle.

bsn_async_fifo
--------------
Gray-pointer asynchronous FIFO. Parameters ``WIDTH``, ``DEPTH`` (power of two, >= 4),
``SYNC_STAGES`` (>= 2). Write side: ``wr_clk, wr_rst, wr_valid, wr_ready, wr_data[WIDTH]``. Read
side: ``rd_clk, rd_rst, rd_valid, rd_ready, rd_data[WIDTH]``. Valid/ready on both sides (AXI
style: a transfer happens when valid and ready are both high). Pointers cross through
``bsn_sync_2ff``. Both resets must be asserted together (each synchronous to its own clock), and
held for at least ``SYNC_STAGES + 2`` cycles of the slower clock.

bsn_sync_2ff
------------
Technology wrapper of the multi-flop synchronizer for single-bit levels (or gray-coded buses).
Parameters ``WIDTH`` (default 1), ``STAGES`` (>= 2, default 2), ``RESET_VALUE``. Ports:
``clk, rst, d[WIDTH], q[WIDTH]``.

bsn_rst_sync
------------
Reset synchronizer. Parameter ``STAGES`` (>= 2). Ports: ``clk``, ``rst_n_in`` (external,
asynchronous, active low), ``rst`` (active high, synchronous to ``clk``: asserted within
``STAGES`` cycles of ``rst_n_in`` low, deasserted ``STAGES`` cycles after it rises). Built from
``bsn_sync_2ff`` with synchronous flops, so the clock must run during reset.

bsn_hs_sync
-----------
Handshake bundle synchronizer for multi-bit configuration and status. Parameter ``WIDTH``. Source
side: ``src_clk, src_rst, src_valid, src_ready, src_data[WIDTH]``: ``src_data`` is captured when
``src_valid && src_ready``; ``src_ready`` is low while a transfer is in flight. Destination side:
``dst_clk, dst_rst, dst_valid`` (one-cycle pulse when new data has arrived), ``dst_data[WIDTH]``
(held until the next transfer). Four-phase request/acknowledge through ``bsn_sync_2ff``; the data
is held stable in the source register while the request crosses.

bsn_arb_prio
------------
Combinational arbiter with an external priority input (the form that the centralized priority
manager and the cooperation-priority arbiter need). Parameter ``N`` (>= 1). Ports:
``req[N]``, ``prio[N]`` (one-hot: the position that has highest priority; requests are searched
from there upward, wrapping around), ``gnt[N]`` (one-hot or zero; zero only when ``req`` is zero).
``prio`` of zero behaves as position 0. No clock.

bsn_arb_rr
----------
Round-robin arbiter. Parameter ``N``. Ports: ``clk, rst, req[N], update, gnt[N]``. ``gnt`` is
combinational from ``req`` and the internal pointer; when ``update`` is high and ``gnt`` is
non-zero, the pointer moves to the position after the granted one, so the granted requester has
lowest priority next. Built on ``bsn_arb_prio``.

bsn_credit_cnt
--------------
Credit counter for one downstream buffer. Parameter ``DEPTH`` (>= 1, the reset and maximum
count). Ports: ``clk, rst, dec`` (a flit was sent), ``inc`` (a credit came back), ``count``
(``$clog2(DEPTH+1)`` bits), ``avail`` (``count != 0``). ``dec`` is illegal when ``count == 0``;
``inc`` is illegal when ``count == DEPTH`` and ``dec`` is low. ``dec`` and ``inc`` together leave
the count unchanged.

bsn_ram_1p and bsn_ram_1r1w
---------------------------
Technology wrappers of synchronous RAMs. ``bsn_ram_1p``: parameters ``WIDTH, DEPTH``; ports
``clk, en, we, addr[$clog2(DEPTH)], wdata[WIDTH], rdata[WIDTH]``; a read (``en && !we``) returns
data one cycle later; ``rdata`` holds its value otherwise. ``bsn_ram_1r1w``: parameters ``WIDTH,
DEPTH``; ports ``clk, wr_en, wr_addr, wr_data[WIDTH], rd_en, rd_addr, rd_data[WIDTH]``; a read
returns data one cycle after ``rd_en``; a read of the address being written in the same cycle
returns the old data in the behavioral model and is undefined in the macros, so users must not
rely on it. No reset; contents are unknown after power-up. The behavioral models
(``rtl/common``) are used in simulation. The ASAP7 versions (``rtl/tech/asap7``) keep arrays of
at most 4,096 bits in flops and tile larger arrays onto the platform's 1R1W register-file macros.
