Architecture
============

Basalt-NoC is a configurable 2D-mesh network on chip for a many-core server processor. It carries
core-cluster, I/O and memory traffic between tiles over five-port virtual-channel routers with
credit-based flow control, on separate request and response virtual networks, between AXI4
initiator network interfaces (ID remapping, response reordering) and AXI4 target network
interfaces, with per-port width and clock conversion and an APB4 register block.

Block diagram
-------------

::

   agent_clk[i]                        | noc_clk                                        | apb_clk
   AXI4 sub port --> width converter --|--> initiator NI --> router (x,y) <==> links   |
   (32/64/128 b)     async FIFOs x5 ===|===>  + reorder buffer    ^                     | APB4 -->
                                       | target NI <------- router (x,y)               | register
                                       |  --> AXI4 manager port (flit width)           | block
                                       |                                               | irq <--

Units and their files:

==========================  ==================================================================
Unit                        RTL
==========================  ==================================================================
shared definitions          ``rtl/pkg/bsn_pkg.sv``, configuration packages, ``rtl/if/``
common cells                ``rtl/common/`` (FIFOs, synchronizers, arbiters, credit counter,
                            RAM wrappers), ``rtl/tech/asap7/`` (ASAP7 RAM wrappers)
router and mesh             ``rtl/router/`` (``bsn_router``, ``bsn_mesh``)
initiator NI                ``rtl/ni/bsn_ini_ni.sv`` and parts
reorder buffer              ``rtl/ni/bsn_rob.sv`` and parts
target NI                   ``rtl/ni/bsn_tgt_ni.sv`` and parts
width and clock adapter     ``rtl/adapter/``
register block              ``rtl/regs/``
tops                        ``rtl/top/`` (``bsn_noc``, ``bsn_server_mesh_top``,
                            ``bsn_edge_pair_top``)
==========================  ==================================================================

``bsn_mesh`` holds the routers and the registered links between them and exposes every local
port as a flit link, so the network-level tests drive it with flit traffic. ``bsn_noc`` adds one
network interface per node, the adapters and the register block. The two tops fix a
configuration package and have flat ports only.

Clock and reset domains
-----------------------

============  ============  ==================================================================
Domain        Reference     Contents
============  ============  ==================================================================
noc_clk       625 MHz       routers, links, initiator and target NIs, reorder buffers, target
                            ports, the error log of the register block
agent_clk[k]  400 MHz       agent side of one asynchronous initiator's adapter (width
                            conversion) and its QoS regulator
apb_clk       100 MHz       APB side of the register block
============  ============  ==================================================================

Each domain has its own active-low reset input, synchronized into the domain by
``bsn_rst_sync``; every flop uses synchronous reset. A synchronous initiator runs on noc_clk and
its adapter's FIFOs are bypassed. Every crossing goes through a common cell: the gray-pointer
asynchronous FIFO for AXI channels, the two-flop synchronizer for single-bit levels and gray
pointers, the handshake bundle synchronizer for multi-bit configuration and status.

Configurations
--------------

==================  ======================================  ======================================
                    server-mesh (main)                      edge-pair (smallest)
==================  ======================================  ======================================
mesh                4 x 4, five-port routers (edge ports    2 x 2, three-port routers
                    not built)
flit                128-bit payload                         64-bit payload
VCs                 2 virtual networks x 2 VCs x 4 flits    2 x 2 x 2 flits
initiators          12: 10 x 128-bit, 2 x 64-bit (0, 1),    3: 64-bit sync (node 0), 128-bit sync
                    all asynchronous                        via downsizer (node 1), 32-bit async
                                                            via upsizer (node 2)
targets             4 memory targets at nodes 1, 2, 13, 14  1 target at node 3, 64-bit
                    (1,0), (2,0), (1,3), (2,3), 128-bit
address map         64 GiB at 0x0 interleaved in 4 KB       1 GiB at 0x0 to node 3
                    granules over the four targets;
                    1 GiB at 0x10_0000_0000 to node 14
reorder buffer      64 slots x 16 beats, RAM                8 slots x 16 beats, RAM
==================  ======================================  ======================================

Node id = y x MESH_X + x; x grows east, y grows north; port order Local, North, East, South,
West. The node table of each configuration package gives every node's NI kind, agent AXI width
and clocking, and ``bsn_cfg_check`` checks it and the address map at elaboration.

Address decode
--------------

The region table is a constant per configuration: base, power-of-two size, and either one target
node or the interleaved memory set. A region hits when ``addr[39:size_log2] ==
base[39:size_log2]``; an interleaved region's target is ``MEM_NODES[addr[12 +: log2(NUM_MEM)]]``.
An address that hits no region is a decode error. Addresses reach the target unchanged. AXI
bursts never cross 4 KB, so one burst never spans two interleaved targets.

Ordering and deadlock freedom
-----------------------------

* Requests route dimension-order XY, keep one VC end to end, and the buffers are FIFOs, so the
  requests of one (source, destination, VC) stream arrive in order. The initiator NI pins all
  outstanding requests of one AXI ID to the VC of the first; a new ID takes the VC of its QoS
  class. XY routing has no cyclic channel dependency, so the request network cannot deadlock.
* Responses route minimal-adaptive on the adaptive VC with an XY escape VC (Duato's condition:
  an adaptive packet can always request the escape VC of its XY port, and escape VCs depend only
  on escape VCs in XY order). Each router selects the port of a head on the adaptive VC from its
  own output ports' congestion values and credits. Responses may arrive out of order; the
  reorder buffer restores AXI order.
* Protocol deadlock: requests and responses travel on separate virtual networks. Every response
  has reserved space at its destination before its request is injected (the initiator NI
  allocates a reorder-buffer slot per request packet), so the response network always drains.
  The target NI accepts a request packet only when it can take all of it (tracker entry and
  write-data space), so it backpressures the request network only at packet boundaries, and it
  never waits on the request network to sink a response.

Error handling
--------------

========================================  ======================================================
Case                                      Behaviour
========================================  ======================================================
read to an unmapped address               no network traffic; len+1 beats with RRESP = DECERR,
                                          in ID order; the error log records it
write to an unmapped address              all W beats accepted and dropped, then one B DECERR
                                          in ID order; the error log records it
subordinate SLVERR or DECERR on R         passed through per beat
subordinate SLVERR or DECERR on B         passed through; a split write returns the worst
                                          response of its parts (DECERR > SLVERR > OKAY;
                                          EXOKAY only if every part returned EXOKAY)
several decode errors                     the first since the last clear is held (address, ID,
                                          direction, initiator); all are counted (saturating)
APB access to an unmapped offset          PSLVERR; writes have no effect
========================================  ======================================================

Zero-load latency budget
------------------------

Server-mesh, read across three hops, synchronous NI, zero-wait subordinate (noc_clk cycles):

================================================  =====
Stage                                             Cycles
================================================  =====
initiator NI, AR handshake to head flit on link   2
request network (four routers at 3, three links)  16
target NI, head flit to AR valid                  2
subordinate                                       1
target NI, first R beat to response head flit     2
response network                                  16
reorder buffer, head flit to first R beat         3
total (required: at most 45)                      42
================================================  =====

Router: four cycles per hop at zero load (buffer write with lookahead route computation; VC
allocation with speculative switch allocation; switch traversal into the output register;
registered link). One VC's credit loop is 5 cycles, so one 4-flit VC carries at most 4/5 flits
per cycle (500 M flits/s at 625 MHz) and a port with traffic on both VCs of a virtual network up
to one flit per cycle (router document, Credit round trip). The target NI alternates the
response VC of new packets, so a 16-beat read stream (17 flits per 16 beats at 400 MHz, 425 M
flits/s) uses both response VCs.

Targets
-------

The customer's targets at server-mesh, with the make target that measures each (results in the
README and the known-issues list):

* zero-load head-flit latency at most 4 noc_clk cycles per hop (``make test``, mesh test
  ``zero_load_latency``);
* zero-load AXI read, AR accepted to first R beat, three hops, synchronous NI, zero-wait
  subordinate: at most 45 cycles (``make test``, top test ``zero_load_latency``);
* uniform random traffic of five-flit packets: accepted throughput at least 0.45 flits per node
  per cycle (``make test``, mesh test ``throughput``);
* one 128-bit initiator streaming 16-beat reads to one target: R busy on at least 95 percent of
  agent_clk cycles (``make test``, top test ``read_stream``);
* hotspot with QoS regulation: a high-priority initiator regulated to 25 percent of the port
  receives at least 90 percent of its share, with mean read latency at most twice zero-load
  (``make test``, top test ``hotspot``).

Timing is 1.6 ns at the slow ASAP7 corner.

QoS
---

Four levels (AxQOS[3:2]). In the network the level selects the request VC class for a new ID
(levels 2 and 3: high class), ranks switch allocation, and orders target-NI issue. The
per-initiator regulators (``bsn_qos_regulator``, one per initiator on its agent side: token
buckets, outstanding limits, AxQOS override, urgency escalation, shadow registers applied at a
quiet point) are specified in the QoS regulator document and set through the register block.
