// bsn_pkg: configuration-independent definitions shared by every Basalt-NoC unit.
// Function: port and VC numbering, flit types, packet types, the fixed header layouts of request
// and response packets (routing fields in the low bits so that a router reads only the first flit
// of a packet, whatever the flit width), the node and address-region table types, and the route
// functions that the routers and the network interfaces share (one definition, no copies).
// Latency: none (definitions only). Handshakes: none.
package bsn_pkg;

  // ---------------------------------------------------------------------------------------------
  // Mesh geometry and router ports
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned COORD_W = 3;  // up to an 8 x 8 mesh
  localparam int unsigned NODE_W = 2 * COORD_W;  // node id = y * MESH_X + x
  localparam int unsigned NUM_PORTS = 5;
  localparam int unsigned PORT_IDX_W = 3;

  typedef logic [COORD_W-1:0] coord_t;
  typedef logic [NODE_W-1:0] node_id_t;

  // Router port order: Local, North, East, South, West. y grows north, x grows east.
  typedef enum logic [PORT_IDX_W-1:0] {
    PORT_L = 3'd0,
    PORT_N = 3'd1,
    PORT_E = 3'd2,
    PORT_S = 3'd3,
    PORT_W = 3'd4
  } port_e;

  // Node bypass (bsn_byp_pkg): the applied fault configuration, one register in the register
  // block (noc_clk, ungated), written only while the fabric is quiesced. Every field is derived
  // from the one-bit-per-router map when it is applied; with on = 0 the others are zero.
  typedef struct packed {
    logic   on;      // the map has a failed router
    coord_t fx;      // failed router
    coord_t fy;
    coord_t bx;      // its tile's bypass neighbour
    coord_t by;
    port_e  bp;      // port of the bypass neighbour that faces the failed router
    logic   side_n;  // off-row step beside the failed router when the destination is in its row:
                     // 1 north, 0 south (south only in the top row)
    logic   side_e;  // column-aside step at a first router in the failed router's column:
                     // 1 east, 0 west (west only in the east column)
  } byp_cfg_t;

  // ---------------------------------------------------------------------------------------------
  // Virtual networks and virtual channels
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned NUM_VNETS = 2;
  localparam int unsigned VCS_PER_VNET = 2;
  localparam int unsigned NUM_VCS = NUM_VNETS * VCS_PER_VNET;
  localparam int unsigned VC_W = $clog2(NUM_VCS);

  typedef logic [VC_W-1:0] vc_t;

  typedef enum logic {
    VNET_REQ = 1'b0,
    VNET_RSP = 1'b1
  } vnet_e;

  // VC number = vnet * VCS_PER_VNET + k.
  // Request network: k = 0 normal class, k = 1 high-QoS class; a request keeps its VC number at
  // every hop. Response network: k = 0 escape VC (XY only), k >= 1 adaptive VCs.
  localparam vc_t VC_REQ_NORMAL = vc_t'(0);
  localparam vc_t VC_REQ_HIGH = vc_t'(1);
  localparam vc_t VC_RSP_ESCAPE = vc_t'(2);
  localparam vc_t VC_RSP_ADAPTIVE = vc_t'(3);

  // ---------------------------------------------------------------------------------------------
  // Flits and link sideband
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FLIT_BODY      = 2'b00,
    FLIT_HEAD      = 2'b01,
    FLIT_TAIL      = 2'b10,
    FLIT_HEAD_TAIL = 2'b11
  } flit_type_e;

  function automatic logic flit_is_head(flit_type_e t);
    return (t == FLIT_HEAD) || (t == FLIT_HEAD_TAIL);
  endfunction

  function automatic logic flit_is_tail(flit_type_e t);
    return (t == FLIT_TAIL) || (t == FLIT_HEAD_TAIL);
  endfunction

  // Sideband of a data flit (FLIT_W/8 bits): the byte strobes of a W beat, or for an R beat the
  // response code in bits [1:0] (other bits zero, reserved).
  localparam int unsigned SIDE_RESP_LSB = 0;

  // ---------------------------------------------------------------------------------------------
  // Packet types (4 bits). Values 4..15 are reserved; the next release uses the marked ones.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PKT_TYPE_W = 4;
  typedef enum logic [PKT_TYPE_W-1:0] {
    PKT_RD_REQ     = 4'd0,  // header only
    PKT_WR_REQ     = 4'd1,  // header, then its W beats
    PKT_RD_RSP     = 4'd2,  // header, then R beats
    PKT_WR_RSP     = 4'd3,  // one flit
    PKT_ATOMIC_REQ = 4'd4,  // reserved: AXI5 atomic request (header, then W beats)
    PKT_ATOMIC_RSP = 4'd5,  // reserved: AXI5 atomic response (B, then R beats)
    PKT_MCAST_INV  = 4'd6   // multicast invalidation write (mcast_hdr_t, then its W beats)
  } pkt_type_e;

  // ---------------------------------------------------------------------------------------------
  // AXI field widths carried in the request header
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned PKT_LEN_W = 4;  // beats - 1 of one packet
  localparam int unsigned MAX_PKT_BEATS = 16;  // packet limit: data beats per packet
  localparam int unsigned QOS_LEVEL_W = 2;  // four QoS levels = AxQOS[3:2]
  localparam int unsigned NUM_QOS_LEVELS = 4;
  localparam int unsigned TAG_W = 6;  // initiator NI transaction index, up to 64 entries
  localparam int unsigned STREAM_W = 4;  // initiator ordering stream (ID tracker slot)
  localparam int unsigned BEAT_OFS_W = 4;  // beat offset of a response packet within its request
  localparam int unsigned AXI_ID_MAX_W = 8;  // widest initiator-side AXI ID of any configuration

  typedef logic [ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10
  } axi_burst_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // Merge of the responses of the parts of a split transaction:
  // DECERR > SLVERR > OKAY, EXOKAY only if every part returned EXOKAY.
  function automatic axi_resp_e resp_merge(axi_resp_e a, axi_resp_e b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    if (a == RESP_EXOKAY && b == RESP_EXOKAY) return RESP_EXOKAY;
    return RESP_OKAY;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Header layout. A header is HDR_W bits; bits [ROUTE_HDR_W-1:0] are the routing fields that
  // the routers read, and they always sit in the first flit. With 64-bit flits a request header
  // takes two flits (low half first); a response header always fits one 64-bit flit.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned HDR_W = 128;

  typedef struct packed {
    logic hpar;  // header protection: even parity over the other routing fields (zero until
                 // header protection is built)
    logic mcast;  // 1: multicast packet, read as mcast_route_hdr_t (destination set follows)
    coord_t src_y;
    coord_t src_x;
    coord_t dst_y;
    coord_t dst_x;
    port_e route;  // output port at the router that holds the flit (lookahead result)
    logic [QOS_LEVEL_W-1:0] qos;  // QoS level: ranks switch allocation and target-NI issue
    vnet_e vnet;
    pkt_type_e pkt_type;
  } route_hdr_t;

  localparam int unsigned ROUTE_HDR_W = $bits(route_hdr_t);  // 24

  // Generation of a reorder-buffer slot (initiator NI response timeout): a count of the slot's
  // reservations, modulo 2**GEN_W, so that a late response up to 2**GEN_W - 1 reuses of its slot
  // old is told from the slot's current transaction.
  localparam int unsigned GEN_W = 4;
  typedef logic [GEN_W-1:0] gen_t;

  // Transaction fields common to requests and responses.
  typedef struct packed {
    gen_t                gen;     // generation of the tag: a response whose gen differs from its
                                  // slot's is late
    logic                tpar;    // header protection: even parity over the transaction fields
                                  // and the rest of the header beyond the routing fields
    logic                rsvd;    // zero
    logic [STREAM_W-1:0] stream;  // ordering stream at the initiator NI
    logic [TAG_W-1:0]    tag;     // initiator NI transaction (remap table) index
  } txn_hdr_t;

  localparam int unsigned TXN_HDR_W = $bits(txn_hdr_t);  // 16

  // Request header rsvd bits of an atomic that returns R: [TAG_W-1:0] the R slot (rtag), bits
  // [RTAG_GEN_LSB +: GEN_W] its generation (the gen of the read response).
  localparam int unsigned RTAG_GEN_LSB = TAG_W;
  localparam int unsigned RTAG_W = TAG_W + GEN_W;  // {gen, tag} of the read response

  typedef struct packed {
    logic [12:0]             rsvd;    // reserved, zero (rtag and its gen of an atomic)
    // The initiator's own AXI ID, zero-extended: with the source node, the exclusive-access
    // thread identity.
    logic [AXI_ID_MAX_W-1:0] axi_id;
    logic [5:0]              atop;    // AXI5 AWATOP of an atomic request, zero otherwise
    logic [3:0]              axqos;   // AxQOS as issued by the initiator (after regulation)
    logic                    lock;    // exclusive access
    logic [2:0]              prot;
    logic [3:0]              cache;
    axi_burst_e              burst;
    logic [2:0]              size;
    logic [PKT_LEN_W-1:0]    len;     // beats - 1 of this packet
    addr_t                   addr;    // address of the first beat of this packet
    txn_hdr_t                txn;
    route_hdr_t              rt;
  } req_hdr_t;

  typedef struct packed {
    logic [63:0]           rsvd_hi;   // never sent: a response header is one 64-bit flit
    logic [17:0]           rsvd;
    axi_resp_e             resp;      // write response code (PKT_WR_RSP)
    logic [BEAT_OFS_W-1:0] beat_ofs;  // first data beat of this packet within its request
    txn_hdr_t              txn;
    route_hdr_t            rt;
  } rsp_hdr_t;

  localparam int unsigned RSP_HDR_USED_W = 64;

  // ---------------------------------------------------------------------------------------------
  // Multicast invalidation header. It takes one flit at every flit width (64 bits used), so that
  // a multicast packet of one header flit and at most VC_DEPTH-1 beats fits one input VC whole.
  // The routing fields keep the unicast positions, except that the destination coordinates are
  // replaced by the output port set at the router that holds the flit (lookahead result). The
  // destination set is a node bit mask (bit n: node id n) that each branch carries only its
  // part of. Target address: the offset inside the group slot, in MCAST_OFS_LSB units.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned MCAST_MASK_W = 16;  // destination set: nodes 0..15
  localparam int unsigned MCAST_OFS_W = 6;  // slot offset, address bits [MCAST_OFS_LSB +: 6]
  localparam int unsigned MCAST_OFS_LSB = 3;  // 8-byte granules
  localparam int unsigned MCAST_SLOT_LOG2 = MCAST_OFS_W + MCAST_OFS_LSB;  // 512-byte slots
  localparam int unsigned MCAST_GROUPS = 8;  // group slots in the multicast window
  localparam int unsigned MCAST_GROUP_W = $clog2(MCAST_GROUPS);
  localparam int unsigned MCAST_LEN_W = 2;  // beats - 1; the limit is VC_DEPTH - 1 beats
  localparam int unsigned MCAST_HDR_USED_W = 64;

  typedef logic [MCAST_MASK_W-1:0] mcast_mask_t;

  typedef struct packed {
    logic                   hpar;      // header protection, as in route_hdr_t
    logic                   mcast;     // 1
    coord_t                 src_y;
    coord_t                 src_x;
    logic                   rsvd;      // zero
    logic [NUM_PORTS-1:0]   ports;     // output ports at this router, bit = port_e
    port_e                  route;     // zero (PORT_L); the port set above stands for it
    logic [QOS_LEVEL_W-1:0] qos;
    vnet_e                  vnet;      // VNET_REQ
    pkt_type_e              pkt_type;  // PKT_MCAST_INV
  } mcast_route_hdr_t;

  typedef struct packed {
    logic [63:0]            rsvd_hi;   // never sent: zero
    logic [MCAST_LEN_W-1:0] len;       // beats - 1
    logic [MCAST_OFS_W-1:0] ofs;       // slot offset, address bits [MCAST_OFS_LSB +: MCAST_OFS_W]
    mcast_mask_t            dst_mask;  // destination set of this branch
    txn_hdr_t               txn;
    mcast_route_hdr_t       rt;
  } mcast_hdr_t;

  // Position of the destination set in the first flit (read by the routers).
  localparam int unsigned MCAST_MASK_LSB = ROUTE_HDR_W + TXN_HDR_W;  // 40

  // Number of flits a request header takes at a given flit width.
  function automatic int unsigned req_hdr_flits(int unsigned flit_w);
    return (flit_w >= HDR_W) ? 1 : (HDR_W + flit_w - 1) / flit_w;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Node table and address region table (one entry type each; the configuration packages fill
  // them and the top levels check them at elaboration).
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    NI_NONE = 2'd0,
    NI_INI  = 2'd1,  // initiator NI (AXI subordinate port toward an agent)
    NI_TGT  = 2'd2   // target NI (AXI manager port toward a memory or device)
  } ni_kind_e;

  typedef enum logic [1:0] {
    AXI_W32  = 2'd0,
    AXI_W64  = 2'd1,
    AXI_W128 = 2'd2
  } axi_width_e;

  function automatic int unsigned axi_width_bits(axi_width_e w);
    return 32 << w;
  endfunction

  // AXI5 AWATOP encodings: AWATOP[5:4] selects the class (AtomicStore, AtomicLoad); the
  // single-operation atomics are whole codes.
  localparam logic [1:0] ATOP_STORE = 2'b01;  // AWATOP[5:4] of AtomicStore
  localparam logic [1:0] ATOP_LOAD = 2'b10;  // AWATOP[5:4] of AtomicLoad
  localparam logic [5:0] ATOP_SWAP = 6'b11_0000;  // AtomicSwap
  localparam logic [5:0] ATOP_COMPARE = 6'b11_0001;  // AtomicCompare

  typedef struct packed {
    ni_kind_e   kind;
    axi_width_e axi_width;  // agent-side AXI data width (initiators); targets use FLIT_W
    logic       sync;       // 1: agent port on noc_clk, adapter FIFOs bypassed
    logic [3:0] index;      // initiator index or target index
    logic       excl_mon;   // target: 1 = the target NI's own exclusive monitor answers
                            // exclusive accesses; 0 = passed to the subordinate's monitor
    logic       amo_unit;   // target: 1 = the target NI executes AXI5 atomics in its own unit;
                            // 0 = atomics are passed to the subordinate (AWATOP)
    port_e      byp_dir;    // node bypass: direction of the tile's bypass neighbour (circle
                            // topology; the router document's table)
  } node_cfg_t;

  typedef struct packed {
    addr_t      base;
    logic [5:0] size_log2;    // region size = 2 ** size_log2 bytes, base aligned to it
    logic       interleaved;  // 1: target = memory set entry addr[12 +: log2(NUM_MEM)]
    node_id_t   tgt_node;     // target node when not interleaved
  } region_t;

  localparam int unsigned INTERLEAVE_LSB = 12;  // 4 KB interleaving granule

  // ---------------------------------------------------------------------------------------------
  // Decode-error event from an initiator NI to the register block's error log (noc_clk domain).
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned ERR_ID_W = 16;  // AXI ID, zero-extended
  localparam int unsigned ERR_KIND_W = 4;

  // Kind of a logged error (ERR_STATUS.KIND).
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_DECERR = 4'd0;  // decode error, answered DECERR
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_EXCL = 4'd1;  // exclusive refused, answered SLVERR
  // Multicast window errors: a read (DECERR); a write past the multicast limit, a non-INCR
  // write of more than one beat, an exclusive or an atomic (SLVERR); a group with an empty set
  // (DECERR).
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_MCAST_RD = 4'd12;
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_MCAST_FMT = 4'd13;
  localparam logic [ERR_KIND_W-1:0] ERR_KIND_MCAST_EMPTY = 4'd14;

  typedef struct packed {
    logic [ERR_KIND_W-1:0] kind;      // ERR_KIND_DECERR or ERR_KIND_EXCL
    addr_t                 addr;      // address of the failing request
    logic [ERR_ID_W-1:0]   id;        // its AXI ID
    logic                  is_write;  // 1: AW, 0: AR
    logic [3:0]            ini;       // initiator index
  } decerr_event_t;

  // ---------------------------------------------------------------------------------------------
  // Congestion monitor (adaptive response routing). Each output port times the interval from a
  // flit's switch traversal to the return of its credit (TS_W-bit free-running timestamps,
  // intervals saturating at 2**CONG_W - 1), averages the last CONG_WINDOW intervals (sum >> 3),
  // and subtracts the programmable base (CONG_BASE register) saturating at zero.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned CONG_W = 8;  // interval, average, base and congestion value
  localparam int unsigned CONG_TS_W = 10;  // timestamp counter
  localparam int unsigned CONG_WINDOW = 8;  // intervals averaged
  localparam int unsigned CONG_WINDOW_LOG2 = 3;
  localparam int unsigned CONG_SUM_W = CONG_W + CONG_WINDOW_LOG2;
  // Zero-load flit-to-credit interval of a router-to-router link (reset value of CONG_BASE).
  localparam int unsigned CONG_BASE_RESET = 4;

  typedef logic [CONG_W-1:0] cong_t;

  // ---------------------------------------------------------------------------------------------
  // Route functions. Dimension-order XY: first along x, then along y.
  // ---------------------------------------------------------------------------------------------
  function automatic port_e xy_route(coord_t cur_x, coord_t cur_y, coord_t dst_x, coord_t dst_y);
    if (dst_x > cur_x) return PORT_E;
    if (dst_x < cur_x) return PORT_W;
    if (dst_y > cur_y) return PORT_N;
    if (dst_y < cur_y) return PORT_S;
    return PORT_L;
  endfunction

  // Coordinates of the neighbour in direction p (p = PORT_L returns the node itself).
  function automatic coord_t next_x(coord_t cur_x, port_e p);
    case (p)
      PORT_E:  return cur_x + coord_t'(1);
      PORT_W:  return cur_x - coord_t'(1);
      default: return cur_x;
    endcase
  endfunction

  function automatic coord_t next_y(coord_t cur_y, port_e p);
    case (p)
      PORT_N:  return cur_y + coord_t'(1);
      PORT_S:  return cur_y - coord_t'(1);
      default: return cur_y;
    endcase
  endfunction

  // Lookahead route: the XY output port at the neighbour reached through port p.
  function automatic port_e xy_route_next(coord_t cur_x, coord_t cur_y, port_e p, coord_t dst_x,
                                          coord_t dst_y);
    return xy_route(next_x(cur_x, p), next_y(cur_y, p), dst_x, dst_y);
  endfunction

  // Productive directions toward the destination, as a one-hot-per-port mask over NUM_PORTS
  // (bit PORT_L alone when the packet has arrived). At most one x and one y direction are set.
  function automatic logic [NUM_PORTS-1:0] productive_ports(coord_t cur_x, coord_t cur_y,
                                                            coord_t dst_x, coord_t dst_y);
    logic [NUM_PORTS-1:0] m;
    m = '0;
    if (dst_x > cur_x) m[PORT_E] = 1'b1;
    if (dst_x < cur_x) m[PORT_W] = 1'b1;
    if (dst_y > cur_y) m[PORT_N] = 1'b1;
    if (dst_y < cur_y) m[PORT_S] = 1'b1;
    if (m == '0) m[PORT_L] = 1'b1;
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Multicast route functions (XY tree). Node n sits at (n % mesh_x, n / mesh_x); mesh_x is a
  // parameter, so the node coordinates are constants and only the router's own coordinates are
  // signals. A destination is reached through the port that XY routing gives it, so the branch
  // masks of the five ports partition the destination set: no destination gets two copies.
  // ---------------------------------------------------------------------------------------------
  // Destinations of mask that leave the router at (cur_x, cur_y) through port p.
  function automatic mcast_mask_t mcast_branch_mask(int unsigned mesh_x, coord_t cur_x,
                                                    coord_t cur_y, port_e p, mcast_mask_t mask);
    mcast_mask_t m;
    for (int unsigned n = 0; n < MCAST_MASK_W; n++) begin
      m[n] = mask[n] && (xy_route(cur_x, cur_y, coord_t'(n % mesh_x), coord_t'(n / mesh_x)) == p);
    end
    return m;
  endfunction

  // Output port set at the router at (cur_x, cur_y) of a packet whose destination set is mask.
  function automatic logic [NUM_PORTS-1:0] mcast_port_set(int unsigned mesh_x, coord_t cur_x,
                                                          coord_t cur_y, mcast_mask_t mask);
    logic [NUM_PORTS-1:0] ps;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      ps[p] = |mcast_branch_mask(mesh_x, cur_x, cur_y, port_e'(p), mask);
    end
    return ps;
  endfunction

endpackage
