Packet and flit formats
=======================

The formats are defined once, in ``rtl/pkg/bsn_pkg.sv``; this section is their specification.

Link
----

A link carries one flit per cycle from a transmitter to a receiver and at most one credit per
cycle back (``bsn_link_if``).

=============  ==============  ====================================================================
Signal         Width           Meaning
=============  ==============  ====================================================================
valid          1               a flit is on the link
ftype          2               ``FLIT_BODY`` 00, ``FLIT_HEAD`` 01, ``FLIT_TAIL`` 10,
                               ``FLIT_HEAD_TAIL`` 11
vc             2               VC of the flit
data           ``FLIT_W``      header or one data beat
side           ``FLIT_W/8``    W beat: WSTRB; R beat: RRESP in bits [1:0], other bits zero
dpar           ``FLIT_W/64``   data flit: even parity of each 64-bit granule; zero on headers
poison         ``FLIT_W/64``   data flit: AXI5 poison of each 64-bit granule; zero on headers
crd_valid      1               (reverse) one buffer slot of VC ``crd_vc`` has been freed
crd_vc         2               (reverse) VC of the credit
=============  ==============  ====================================================================

There is no ready signal: a transmitter sends on a VC only while it holds a credit for it. Every
VC buffer holds ``VC_DEPTH`` flits; credit counters start at ``VC_DEPTH``. The flits of one packet
are contiguous within their VC; packets on different VCs interleave flit by flit.

Virtual networks and VCs
------------------------

VC number = vnet x 2 + k.

===  =====  ==========  =========================================================================
VC   vnet   class       use
===  =====  ==========  =========================================================================
0    0      normal      requests of QoS levels 0 and 1; keeps its VC number at every hop
1    0      high        requests of QoS levels 2 and 3; keeps its VC number at every hop
2    1      escape      responses, XY only; a packet on the escape VC stays on it
3    1      adaptive    responses, minimal adaptive (XY in this release)
===  =====  ==========  =========================================================================

Header
------

A header is 128 bits (``HDR_W``), low bits first. The routing fields are bits [23:0] of the first
flit whatever the flit width, so a router reads only the first flit of a packet. With 128-bit
flits every header is one flit. With 64-bit flits a request header takes two flits (bits [63:0]
in the head flit, bits [127:64] in the next, a body flit); a response header uses only bits
[63:0] and is always one flit (``HDR_FLITS``: ``req_hdr_flits(FLIT_W)`` for requests, 1 for
responses).

Routing fields (``route_hdr_t``, bits [23:0])

========  =====  =============  ===============================================================
Bits      Width  Field          Meaning
========  =====  =============  ===============================================================
3:0       4      pkt_type       packet type (table below)
4         1      vnet           0 request, 1 response
6:5       2      qos            QoS level (AxQOS[3:2]); ranks switch allocation
9:7       3      route          output port at the router holding the flit (lookahead); port
                                order L 0, N 1, E 2, S 3, W 4
12:10     3      dst_x          destination column
15:13     3      dst_y          destination row
18:16     3      src_x          source column
21:19     3      src_y          source row
22        1      mcast          1: multicast packet (``mcast_route_hdr_t``, section Multicast)
23        1      hpar           header protection: even parity over bits 22:0
========  =====  =============  ===============================================================

Transaction fields (``txn_hdr_t``, bits [39:24])

========  =====  =============  ===============================================================
29:24     6      tag            initiator NI transaction (reorder-buffer slot) index
33:30     4      stream         initiator ordering stream (ID-tracker slot of its direction)
34        1      rsvd           zero
35        1      tpar           header protection: even parity of the rest of the header
                                (error-protection document, header protection)
39:36     4      gen            tag generation for the response timeout: the slot's count of
                                reservations modulo 16, echoed by the target NI in every
                                response
========  =====  =============  ===============================================================

Request fields (``req_hdr_t``, bits [127:40])

========  =====  =============  ===============================================================
79:40     40     addr           address of the packet's first beat
83:80     4      len            beats - 1 of this packet (at most 16 beats)
86:84     3      size           AxSIZE
88:87     2      burst          AxBURST
92:89     4      cache          AxCACHE
95:93     3      prot           AxPROT
96        1      lock           AxLOCK (exclusive)
100:97    4      axqos          AxQOS as issued
106:101   6      atop           AXI5 AWATOP of an atomic request, zero otherwise
114:107   8      axi_id         the initiator's AXI ID, zero-extended (exclusive thread identity
                                with the source node)
120:115   6      rtag           atomic request (type 4) that returns R: the initiator's R slot,
                                the tag of the read response; zero otherwise
                                (``req_hdr_t.rsvd[5:0]``)
124:121   4      rtag gen       with ``rtag``: the generation of the R slot, the ``gen`` of the
                                read response; zero otherwise (``req_hdr_t.rsvd[9:6]``)
127:125   3      rsvd           zero
========  =====  =============  ===============================================================

Response fields (``rsp_hdr_t``, bits [63:40])

========  =====  =============  ===============================================================
43:40     4      beat_ofs       index of this packet's first data beat within its request
45:44     2      resp           BRESP of a write response
63:46     18     rsvd           zero
========  =====  =============  ===============================================================

Packet types
------------

=====  ==================  ========================================================
Code   Type                Flits
=====  ==================  ========================================================
0      read request        header only
1      write request       header, then its W beats (one beat per flit)
2      read response       header, then R beats
3      write response      one flit
4      atomic request      header (``atop`` non-zero, ``rtag``), then its W beats, as a write
5      reserved            not used: an atomic is answered with a read response (tag
                           ``rtag``) and a write response (tag)
6      multicast write     one header flit (``mcast_hdr_t``), then at most ``VC_DEPTH-1``
                           flit-width W beats (no size field; section Multicast for
                           cache invalidations)
7-15   reserved
=====  ==================  ========================================================

The packet limit is ``MAX_PKT_BEATS`` = 16 data beats. A write is never split between its header
and its data. One data beat per flit at the NI's bus width, which equals the flit width.

Provisions for the next release
-------------------------------

Multicast uses ``mcast`` and packet type 6 with its own one-flit header (section Multicast for
cache invalidations).
AXI5 atomics use packet type 4, ``atop`` and ``rtag``; their responses are ordinary read and
write responses (initiator NI and target NI sections, "AXI5 atomics"). The link carries ``dpar``
and ``poison`` (above, error-protection document); ``hpar`` and ``tpar`` protect the header
(generated by the NIs, ``hpar`` corrected by every router for its route rewrite). ``axi_id`` carries the initiator's AXI ID for
exclusive accesses. Node bypass with detour
XY routing uses the ``route`` field as it is. A field stays zero until its function is built.
