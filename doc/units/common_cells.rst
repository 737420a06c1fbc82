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

======================  =====  ============================================================
Port                    Dir    Meaning
======================  =====  ============================================================
clk, rst                in     clock, synchronous reset (empties the FIFO)
push                    in     write ``push_data``; illegal when ``full`` unless ``pop`` is
                               also high in the same cycle
push_data[WIDTH]        in     data to write
full                    out    no free entry
pop                     in     remove the oldest entry; illegal when ``empty``
pop_data[WIDTH]         out    oldest entry (valid while ``!empty``)
empty                   out    no entry
count[$clog2(DEPTH+1)]  out    number of entries
======================  =====  ============================================================

Microarchitecture. ``DEPTH`` flop entries with a write enable and no reset; read and write
pointers of ``$clog2(DEPTH)`` bits that wrap by comparing with ``DEPTH-1`` (no modulo, so any
depth works); an occupancy register ``count``; ``full`` and ``empty`` are flops loaded from the
next count, so neither flag has logic after its flop. ``pop_data`` is the array entry at the
read pointer (a ``DEPTH``:1 mux, no output register). There is no bypass: a word pushed in cycle
*t* can be popped from cycle *t+1*. A push while full without a pop, or a pop while empty, is
ignored by the cell (the pointers and the array stay consistent) and reported by the bound
checker.

bsn_skid_buf
------------
Two-entry register slice with valid/ready on both sides; full throughput, registered ``in_ready``
and ``out_valid``. Parameter ``WIDTH``. Ports: ``clk, rst, in_valid, in_ready, in_data[WIDTH],
out_valid, out_ready, out_data[WIDTH]``. Latency one cycle.

Microarchitecture. An output register (``out_valid``, ``out_data``) and a skid register.
``in_ready`` is a flop loaded with the inverse of the skid register's next valid, so it is high
exactly when the skid register is empty, except that it resets low: it is low while ``rst`` is
high and in the first cycle after, and rises after the first edge with ``rst`` low, so no word is
taken while the valid flops that would keep it are held in reset. A word
goes straight to the output register when that register is empty or is being drained; it goes
to the skid register only in the cycle after ``out_ready`` fell, when the output register is
full and upstream has not yet seen ``in_ready`` low. The skid word moves to the output register
on the next ``out_ready``, ahead of anything newer. ``out_valid`` and ``out_data`` stay stable
while stalled. Data registers are enabled, not reset.

bsn_async_fifo
--------------
Gray-pointer asynchronous FIFO. Parameters ``WIDTH``, ``DEPTH`` (power of two, >= 4),
``SYNC_STAGES`` (>= 2). Write side: ``wr_clk, wr_rst, wr_valid, wr_ready, wr_data[WIDTH]``. Read
side: ``rd_clk, rd_rst, rd_valid, rd_ready, rd_data[WIDTH]``. Valid/ready on both sides (AXI
style: a transfer happens when valid and ready are both high). Pointers cross through
``bsn_sync_2ff``. Both resets must be asserted together (each synchronous to its own clock), and
held for at least ``SYNC_STAGES + 2`` cycles of the slower clock.

Microarchitecture. ``DEPTH`` flop entries written on ``wr_clk``. Each side keeps a binary
pointer of ``$clog2(DEPTH)+1`` bits (the array address plus a lap bit) and its gray code in a
register; only the gray registers cross, each through a ``bsn_sync_2ff`` of ``SYNC_STAGES``
flops in the other domain. ``wr_ready`` is the inverted full flop: full is registered from the
next write gray pointer compared with the synchronized read gray pointer with its two MSBs
inverted. Full resets high, so ``wr_ready`` is low while ``wr_rst`` holds the write pointer and in
the first ``wr_clk`` cycle after, and rises after the first edge with ``wr_rst`` low; a word
written while ``rd_rst`` is still high is kept and read once the read side leaves reset. The read side has an output register (``rd_valid``, ``rd_data``) loaded from the array
whenever it is empty or being read and the array is not empty; the array-empty flag is
registered from the next read gray pointer compared with the synchronized write gray pointer.
So the FIFO holds ``DEPTH`` words in the array plus one in the output register, and every
output is a flop. Both sides run at one transfer per cycle while the other keeps up (a Verilator
run with both sides always ready moved one word per cycle of the slower clock).

Latency: ``rd_valid`` rises after the ``SYNC_STAGES + 2``-th ``rd_clk`` edge that follows the
``wr_clk`` edge of the write (two synchronizer stages, the empty flag, the output register;
plus up to one edge of sampling uncertainty), measured as 4 edges at ``SYNC_STAGES = 2`` with
equal, aligned clocks. An entry is free for the writer again about ``2 * SYNC_STAGES + 3``
edges after it was written, so full rate across the crossing needs ``DEPTH`` of at least that
round trip; ``DEPTH = 8`` at ``SYNC_STAGES = 2`` was measured at one transfer per cycle of the
slower clock.

Timing constraints for implementation: the gray pointers into the synchronizers and the array
read path (``wr_clk`` flops, through the mux selected by the ``rd_clk`` read pointer, into the
``rd_clk`` output register) need a maximum-delay constraint of one period of the faster clock
(and are excluded from normal inter-clock timing); the entry that the read mux selects was
written at least ``SYNC_STAGES`` ``rd_clk`` cycles earlier.

bsn_sync_2ff
------------
Technology wrapper of the multi-flop synchronizer for single-bit levels (or gray-coded buses).
Parameters ``WIDTH`` (default 1), ``STAGES`` (>= 2, default 2), ``RESET_VALUE``. Ports:
``clk, rst, d[WIDTH], q[WIDTH]``.

Microarchitecture. ``STAGES`` flops in series, all reset synchronously to ``RESET_VALUE``.
Latency ``STAGES`` cycles plus up to one cycle of sampling uncertainty. Only a level that stays
stable for more than one ``clk`` period, or a gray-coded bus, may pass. This cell is the place
where a library's synchronizer cell would be instantiated; the synthesis constraints keep the
chain together (no retiming) with minimal routing between stages.

bsn_rst_sync
------------
Reset synchronizer. Parameter ``STAGES`` (>= 2). Ports: ``clk``, ``rst_n_in`` (external,
asynchronous, active low), ``rst`` (active high, synchronous to ``clk``: asserted within
``STAGES`` cycles of ``rst_n_in`` low, deasserted ``STAGES`` cycles after it rises). Built from
``bsn_sync_2ff`` with synchronous flops, so the clock must run during reset.

Microarchitecture. ``rst_n_in`` is shifted into a ``bsn_sync_2ff`` of ``STAGES`` flops whose
own reset is tied low (the flops hold whatever ``rst_n_in`` shifted in, so ``RESET_VALUE`` is
irrelevant); ``rst`` is the inverted output of the last stage. Assertion is synchronous too: a
reset pulse on ``rst_n_in`` shorter than one ``clk`` period may be missed, and after power-up
``rst`` is unknown until ``STAGES`` ``clk`` cycles have passed with ``rst_n_in`` low. The clock
must run during reset for at least ``STAGES`` cycles plus the reset length that the domain's
logic needs (for example the ``SYNC_STAGES + 2`` cycles of the asynchronous FIFO).

bsn_async_or
------------
OR of request levels from several clock domains, for an asynchronous output. Parameter
``WIDTH`` (>= 1). Ports: ``a[WIDTH]`` (levels, each launched in its own domain), ``y`` (their
OR, combinational, of no clock). Used for the Q-Channel's ``qactive`` (AMBA Low Power Interface
Specification, Q-Channel: QACTIVE may be driven asynchronously). Hazard: ``y`` may glitch where
one input falls as another rises; it may drive only a receiver that synchronizes it and
tolerates a short pulse, and is never registered in one of its inputs' domains without a
synchronizer. The constraints make its input-to-output paths false paths.

bsn_hs_sync
-----------
Handshake bundle synchronizer for multi-bit configuration and status. Parameter ``WIDTH``. Source
side: ``src_clk, src_rst, src_valid, src_ready, src_data[WIDTH]``: ``src_data`` is captured when
``src_valid && src_ready``; ``src_ready`` is low while a transfer is in flight. Destination side:
``dst_clk, dst_rst, dst_valid`` (one-cycle pulse when new data has arrived), ``dst_data[WIDTH]``
(held until the next transfer). Four-phase request/acknowledge through ``bsn_sync_2ff``; the data
is held stable in the source register while the request crosses.

Microarchitecture. An extra parameter ``SYNC_STAGES`` (default 2, at least 2) sets the
synchronizer length. Source side: a request flop and a data register; ``src_ready`` is high only
when the request and the synchronized acknowledge are both low; an accepted word is loaded into
the data register and raises the request, and the synchronized acknowledge lowers it.
Destination side: the request passes through a ``bsn_sync_2ff``; a flop one cycle behind it is
both the rising-edge detector and the acknowledge sent back (through a ``bsn_sync_2ff`` in the
source domain). On the rising edge the source data register is captured into the ``dst_data``
register and ``dst_valid`` pulses in the next cycle, together with the new ``dst_data``. The
word is captured in the same ``dst_clk`` edge that raises the acknowledge, so the source never
changes the word before it is captured, and the word has been stable for at least
``SYNC_STAGES`` ``dst_clk`` cycles when sampled (the data bus itself needs a maximum-delay
constraint, not a synchronizer). Latency: ``dst_valid`` rises after the ``SYNC_STAGES + 1``-th
``dst_clk`` edge after the source handshake (plus up to one edge of sampling uncertainty); the
source is ready again ``4 * SYNC_STAGES + 3`` edges after the handshake with equal clocks
(measured: 3 and 11 edges at ``SYNC_STAGES = 2``), so the cell carries at most one word per
``4 * SYNC_STAGES + 3`` cycles: it is for configuration and status only. Both resets should be
asserted together; ``dst_data`` is unknown until the first transfer.

bsn_arb_prio
------------
Combinational arbiter with an external priority input (the form that the centralized priority
manager and the cooperation-priority arbiter need). Parameter ``N`` (>= 1). Ports:
``req[N]``, ``prio[N]`` (one-hot: the position that has highest priority; requests are searched
from there upward, wrapping around), ``gnt[N]`` (one-hot or zero; zero only when ``req`` is zero).
``prio`` of zero behaves as position 0. No clock.

Microarchitecture. Thermometer mask, no carry chain: ``prio_mask`` is the prefix OR of ``prio``
(every position at or above the priority position); the first request under the mask and the
first request of the whole vector are found in parallel, and the masked one wins when the
masked vector is non-zero (the unmasked search covers the wrapped part). Each prefix OR is a
log2(N)-level shift-and-OR network and a first-one search is ``vec & ~(prefix_or(vec) << 1)``,
so the depth is about ``2 * log2(N) + 2`` gates (five levels of OR per prefix at N = 20). A
``prio`` with several bits set searches from its lowest set bit (outside the contract; the
bound checker compares against the reference only for one-hot or zero ``prio``). With N = 1,
``gnt = req``.

bsn_arb_rr
----------
Round-robin arbiter. Parameter ``N``. Ports: ``clk, rst, req[N], update, gnt[N]``. ``gnt`` is
combinational from ``req`` and the internal pointer; when ``update`` is high and ``gnt`` is
non-zero, the pointer moves to the position after the granted one, so the granted requester has
lowest priority next. Built on ``bsn_arb_prio``.

Microarchitecture. A one-hot pointer register (reset to position 0) drives ``prio`` of a
``bsn_arb_prio``; with ``update`` and a non-zero grant it loads the grant rotated up by one
position, which stays one-hot. ``update`` may be low in a cycle whose grant is not used (for
example a grant masked downstream); the pointer then stays. With ``update`` high in every cycle
in which requests are present, a request held high is granted within N arbitrations (proved,
see below).

bsn_arb_2class
--------------
Two-class priority arbiter with a run-length starvation guard: the high class first, the low
class after ``RUN`` high-class units that it lost. Parameters ``RUN`` (>= 1) and
``LO_IDLE_CLEARS`` (0 or 1). Ports: ``clk, rst``; ``req_lo``, ``req_hi`` (requests);
``lo_end``, ``hi_end`` (the granted unit of that class ends in this cycle: the tail of a packet,
or tied high where a unit is one grant); ``gnt_lo``, ``gnt_hi`` (at most one, only to a
requester, one whenever either requests); ``lo_turn`` (the low class's turn, a register).

Behaviour. A *lost unit* is a cycle in which the low class requests, the high class is granted
and ``hi_end`` is high. A run count starts at 0 after reset; each lost unit adds one, and the
``RUN``-th sets the low class's turn. While the turn is set, a requesting low class wins; when
it does not request, the high class is granted as usual (and nothing is lost). A *restart*
clears the count and the turn: a cycle in which the low class is granted with ``lo_end`` high,
and with ``LO_IDLE_CLEARS`` = 1 also every cycle in which the low class does not request, so that
only lost units in a row count. With ``LO_IDLE_CLEARS`` = 0 the count and the turn hold over
cycles in which the low class does not request. So a low class that requests is passed by at most
``RUN`` high-class units before it is granted; with units of one cycle (``lo_end`` = ``hi_end``
= 1) and ``LO_IDLE_CLEARS`` = 1, a request held high is granted within ``RUN + 1`` cycles.

Microarchitecture. ``gnt_hi = req_hi && !(req_lo && lo_turn_q)``, ``gnt_lo = req_lo &&
!gnt_hi``: two gates on the requests after the turn register. The count register runs from 0 to
``RUN - 1`` (``$clog2(RUN)`` bits); the lost unit that finds it at ``RUN - 1`` clears it and sets
the turn register, so the turn costs no compare in the grant path. During the turn no unit can be
lost by a requesting low class, so the count stays at 0 until the restart.

Uses: the class selection of the target NI's ejection (``RUN`` = ``HI_BURST``, units are
packets, ``LO_IDLE_CLEARS`` = 0), the QoS ranking of R against B in the target NI's response
packetizer (``RUN`` = ``HI_BURST``, units are cycles, ``LO_IDLE_CLEARS`` = 1, low and high class
= the lower and higher QoS level while the levels differ) and the link arbiter of the initiator
NI (``RUN`` = ``LINK_HI_RUN``, units are flits, ``LO_IDLE_CLEARS`` = 1).

bsn_credit_cnt
--------------
Credit counter for one downstream buffer. Parameter ``DEPTH`` (>= 1, the reset and maximum
count). Ports: ``clk, rst, dec`` (a flit was sent), ``inc`` (a credit came back), ``count``
(``$clog2(DEPTH+1)`` bits), ``avail`` (``count != 0``). ``dec`` is illegal when ``count == 0``;
``inc`` is illegal when ``count == DEPTH`` and ``dec`` is low. ``dec`` and ``inc`` together leave
the count unchanged.

Microarchitecture. A count register (reset to ``DEPTH``) and an ``avail`` flop loaded from
``next_count != 0``, so ``avail`` has no logic after its flop and can drive allocation directly.
Illegal use is not corrected by the cell (the bound checker reports it).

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

Microarchitecture of the behavioral models: an unpacked array written with nonblocking
assignments and a read register loaded only on a read, so read data holds otherwise and a
same-cycle read of the written address returns the old word. ``DEPTH`` must be at least 2.

ASAP7 wrappers (``rtl/tech/asap7``, used only in the synthesis file list
``rtl/bsn_common_asap7.f``). Arrays of at most 4,096 bits use the behavioral description inline
(flops). Larger arrays are tiled over one type of the platform's 1R1W register files
``fakeregfile_32x46``, ``fakeregfile_64x64`` and ``fakeregfile_128x64`` (ports ``rclk``,
``ren_in``, ``raddr_in``, ``rdata_out``, ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``,
``wmask_in`` as in the platform's liberty and LEF views; the platform's Verilog files of the
64x64 and 128x64 macros show other, single-address ports and are not used). The type chosen is
the one whose tiling (``ceil(DEPTH/words) * ceil(WIDTH/bits)`` macros) has the least total
liberty area, which is the tiling that wastes least area; a tie goes to the larger macro. Rows
of macros cover the depth, columns the width (data zero-padded to whole macros, write mask all
ones). The upper address bits enable ``wen_in`` or ``ren_in`` of one row only; the row of a
read is registered and selects the row outputs in the next cycle, so the select is not in
series with ``rd_addr``. The macros are not specified to hold ``rdata_out`` while ``ren_in`` is
low, so the wrapper keeps the last word read in a hold register and selects it in every cycle
that does not follow a read. Macro timing from the liberty files: clock to ``rdata_out`` 218 ps,
setup and hold 50 ps. ``bsn_ram_1p`` above 4,096 bits is the ASAP7 ``bsn_ram_1r1w`` with both
ports driven from the one address (write with ``en && we``, read with ``en && !we``), so its
read and write never meet.

Macro selection, as elaborated by Yosys with ``dv/scripts/elab_ram_asap7.sh`` (``read_slang``
of ``rtl/bsn_common_asap7.f`` with the macros' liberty files read as black boxes, then
``hierarchy -check; proc; flatten; check -assert`` and no latch; it needs ``FLOW_HOME``):

==========================  ====================================================  ==========
Size (DEPTH x WIDTH)        Mapping                                               Use
==========================  ====================================================  ==========
1024 x 128                  16 x ``fakeregfile_128x64`` (8 rows, 2 columns)       server-mesh
                                                                                  reorder
                                                                                  buffer
128 x 66                    2 x ``fakeregfile_128x64`` (1 row, 2 columns)         edge-pair
                                                                                  with
                                                                                  sideband
128 x 64                    1 x ``fakeregfile_128x64``                            edge-pair
64 x 128                    2 x ``fakeregfile_64x64``
300 x 20                    10 x ``fakeregfile_32x46`` (rows of 32, last partly
                            used)
64 x 16, 64 x 64            flops (1,024 and 4,096 bits)
==========================  ====================================================  ==========

At 128 x 66 the two 128x64 macros (550 um^2) beat eight 32x46 macros (659 um^2) although more
of their bits are unused; the two extra sideband bits cost a second macro column. Both
``bsn_ram_1p`` and ``bsn_ram_1r1w`` were elaborated at each size.

Simulation of the wrappers: ``dv/tech`` holds the project's models of the three macros (same
module names and ports; a read without ``ren_in`` and a read of the word being written return
random data, so that a wrapper relying on either fails). The test ``ram_asap7/ram_random``
(build ``dv/builds/ram_asap7.f``) drives random reads and writes, with idle cycles and bursts in
a small address window, into ``bsn_ram_1r1w`` and ``bsn_ram_1p`` at 1024 x 128, 128 x 66,
64 x 128, 300 x 20 and 64 x 16, and compares the read data in every cycle (including the
held data) with a reference model written from this page. It passes (about 19,000 checked
reads per RAM). With the hold register removed, the row select taken from the unregistered
address, or the write row decoded from the read address, it fails.


Verification status
-------------------

What was run on the common cells (all at the date of this page):

* Lint: ``verilator --lint-only -Wall`` with ``lint/verilator.vlt`` and ``slang -Wextra
  -Werror`` on ``rtl/bsn_common.f`` for every cell at its default parameters, clean with no
  waiver; also clean at N = 1, 2, 3, 5, 20 (arbiters), DEPTH = 2, 3, 5, 16 (FIFO), DEPTH = 1 to
  7 (credit counter). The ASAP7 wrappers with the ``dv/tech`` macro models are clean at the sizes
  of the table above. Each parameter check was seen to stop elaboration with its message in
  slang; Verilator stops too, in some cases on a width error first.
* Bound checkers (``dv/assert/bsn_<cell>_chk.sv``, bound by ``dv/assert/bsn_common_bind.sv``, file
  list ``dv/assert/bsn_common_chk.f``): concurrent assertions for ``bsn_fifo``, ``bsn_skid_buf``,
  ``bsn_async_fifo``, ``bsn_hs_sync``, ``bsn_arb_rr``, ``bsn_arb_2class`` and ``bsn_credit_cnt``;
  deferred immediate assertions for the combinational ``bsn_arb_prio``. They repeat the formal
  properties below and add the cross-domain ones: for the asynchronous FIFO no write accepted with
  ``DEPTH`` words in the array, no array read when empty, read side stable while stalled, gray
  pointers changing by at most one bit, and words read in order and unchanged (reference queue
  filled on ``wr_clk``, emptied on ``rd_clk``); for the handshake synchronizer source data held
  while the request is high, one word in flight, ``dst_valid`` a one-cycle pulse, ``dst_data``
  changing only with it and equal to the accepted word. Clocked checks start at the first reset and
  are off while reset is high. A random Verilator run of the two FIFOs, the skid buffer, the
  handshake synchronizer, the arbiters ``bsn_arb_prio`` and ``bsn_arb_rr`` and the credit counter
  with the checkers bound raised no assertion; each checker was seen to fire on a planted fault of
  its cell (wrong read pointer, skid register bypassed, full compare with one MSB inverted, binary
  instead of gray pointer, level instead of edge detection, pointer not rotated, stale ``avail``).
  That run is not a committed test: the unit tests of the cells are written separately from this
  page. The ``bsn_arb_2class`` checker is bound in every build that reads
  ``dv/assert/bsn_common_chk.f``; it raised no assertion in ``make test`` of the lists
  ``tgt_ni_smoke``, ``ini_ni_smoke``, ``rob_smoke``, ``router`` and ``router_smoke`` (seed 1). The
  common-cell unit testbench has no test of ``bsn_arb_2class`` yet.
* Formal (``make formal``, which runs ``dv/scripts/run_formal.sh`` over ``dv/formal/*/*.sby``;
  SymbiYosys with ``read_slang``; each wrapper assumes reset in the first cycle and legal use
  of the cell). All are full proofs (prove mode), none bounded, beside one reachability cover
  of ``bsn_async_fifo``; ``make formal`` with ``FORMAL_JOBS=2`` on a loaded machine took 25
  minutes, the longest proof ``bsn_async_fifo`` at DEPTH 8 (193 s):

  ================  =============  ==============  =============================================
  Cell              Parameters     Engine          Properties proved
  ================  =============  ==============  =============================================
  bsn_arb_prio      N = 5, 20      smtbmc yices    for every ``req`` and one-hot or zero
                                   (k-induction)   ``prio``: ``gnt`` one-hot or zero, subset of
                                                   ``req``, non-zero when ``req`` is non-zero,
                                                   equal to the first request at or after the
                                                   priority position, wrapping (linear
                                                   reference search)
  bsn_arb_rr        N = 4, 5       abc pdr         the same four against a reference pointer
                                                   kept in the wrapper; fairness: a request
                                                   held high loses fewer than N update cycles
                                                   in a row (bounded counter per requester)
  bsn_fifo          WIDTH = 4,     abc pdr         ``count`` equals accepted pushes minus pops,
                    DEPTH = 3, 4                   ``count <= DEPTH``, ``full`` and ``empty``
                                                   consistent with ``count``; data order and
                                                   integrity: an arbitrary tracked push leaves
                                                   after exactly the entries ahead of it, with
                                                   its data
  bsn_skid_buf      WIDTH = 1, 4   abc pdr         output held while stalled, at most two
                                                   words, ``out_valid`` exactly when a word is
                                                   held, ``in_ready`` low in reset and in the
                                                   first cycle after, otherwise only with two
                                                   words held; an arbitrary tracked word leaves
                                                   once, in order, unchanged
  bsn_async_fifo    DEPTH = 4, 8   abc pdr         both clocks free (multiclock): pointers equal
                                   (cover: smtbmc  the words accepted and delivered, at most
                                   yices, DEPTH 4) ``DEPTH`` words, gray codes one bit per edge,
                                                   read side held while stalled, ``wr_ready`` low
                                                   in write reset and in the first write cycle
                                                   after; an arbitrary tracked word is read
                                                   unchanged at its pointer
  bsn_credit_cnt    DEPTH = 1,     smtbmc yices    ``count`` equals ``DEPTH`` minus ``dec``
                    3, 4           (k-induction)   plus ``inc``, ``count`` within 0..DEPTH,
                                                   ``avail == (count != 0)``
  bsn_arb_2class    RUN = 1, 4     abc pdr         at most one grant, only to a requester, one
                    (hold); 3, 4                   whenever either requests; ``lo_turn`` equal
                    (idle)                         to a reference run count kept in the wrapper
                                                   (at ``RUN``), ``gnt_hi`` as specified from
                                                   it; the run never passes ``RUN``; bound: the
                                                   low class, requesting, loses at most ``RUN``
                                                   high-class units before its grant (hold:
                                                   ``LO_IDLE_CLEARS`` = 0, idle: 1)
  ================  =============  ==============  =============================================

  Planted faults (search not wrapping, priority mask shifted, pointer not rotated, pointer not
  moved after a grant at position 0, read pointer swapped for the write pointer, wrong wrap
  compare, full from the current count, stale ``avail``, inc counted alone) each made the proof
  fail. For ``bsn_arb_2class`` (at ``RUN`` = 4, on a copy of the cell): the turn ignored in the
  high-class grant and the turn set one unit early each made the proof fail at both
  ``LO_IDLE_CLEARS`` settings; the turn never set and the restart without ``lo_end`` made it fail
  at ``LO_IDLE_CLEARS`` = 0 (the only setting run for them); a lost unit counted without a
  low-class request failed at ``LO_IDLE_CLEARS`` = 0 and is equivalent at 1 (a cycle without a
  low-class request restarts the run there).

Not proved or not run:

* No formal proof of ``bsn_hs_sync``, ``bsn_sync_2ff`` and ``bsn_rst_sync``; they are covered
  by the bound checkers and simulation only, and no CDC tool was run. The ``bsn_async_fifo``
  proof treats the synchronizer flops as plain registers; metastability is modelled neither
  there nor in simulation.
* The proofs hold at the parameters listed; larger N and DEPTH are covered only by the bound
  checkers in simulation. The FIFO proofs use WIDTH = 4.
* ``bsn_arb_prio`` behavior for a ``prio`` with more than one bit set is outside the contract
  and not checked.
* The ASAP7 wrappers were elaborated and simulated with the project's macro models, not
  synthesized through the flow or simulated at gate level.
