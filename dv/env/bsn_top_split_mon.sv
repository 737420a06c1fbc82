// bsn_top_split_mon: follows the packets of split transactions at one initiator NI.
// Function: listener of one NI flit monitor of an initiator node; one instance on each of the
// node's two links (the one on the entering link reads the other's requests). On the link
// leaving the NI
// it records, per transaction tag, the request packet (type and first-beat address, from the
// header, whose request fields follow the routing and transaction fields); on the link entering
// the NI it gives every response head a sequence number of arrival and takes its path through
// the mesh from the router recorder (bsn_tb_router_rec, by destination and tag). A test asks for
// the arrival of the response to the request packet of a given type and address.
class bsn_top_split_mon extends bsn_link_pkg::bsn_link_listener;
  typedef struct {
    longint seq;   // arrival order of the response head at the NI
    int     tag;
    string  path;  // routers and output ports of the response
  } arr_t;

  int unsigned node;
  int unsigned mesh_x;
  bsn_top_split_mon req_side;  // null: this instance is on the link leaving the NI
  bit [39:0] tag_addr[int];  // open request per tag: first-beat address
  bit tag_wr[int];
  arr_t all[$];  // every response head, in arrival order
  int unsigned arrived[bit [40:0]][$];  // key {is_write, address}: indices in all
  int unsigned resolved;  // all[0 .. resolved-1] have their path
  longint seq;

  function new(int unsigned node, int unsigned mesh_x, bsn_top_split_mon req_side);
    this.node     = node;
    this.mesh_x   = mesh_x;
    this.req_side = req_side;
  endfunction

  virtual function void on_packet(int link, bsn_link_pkg::bsn_link_pkt p);
    logic [127:0] hdr;
    int           tag;
    int           ptype;
    if (req_side != null || p.data.size() == 0) return;
    // The request header is 128 bits: one flit of 128 bits or two of 64.
    hdr = p.data[0];
    if (p.flit_w == 64 && p.data.size() > 1) hdr = {p.data[1][63:0], p.data[0][63:0]};
    tag   = int'(hdr[29:24]);
    ptype = int'(hdr[3:0]);
    if (ptype > 1) return;
    tag_addr[tag] = hdr[79:40];
    tag_wr[tag]   = (ptype == 1);
  endfunction

  virtual function void on_flit(int link, bsn_link_pkg::link_flit_t f);
    int   tag;
    arr_t a;
    if (req_side == null || !bsn_pkg::flit_is_head(f.ftype)) return;
    tag = int'(f.data[29:24]);
    if (!req_side.tag_addr.exists(tag)) return;
    resolve();
    a.seq  = seq++;
    a.tag  = tag;
    a.path = "";
    arrived[{req_side.tag_wr[tag], req_side.tag_addr[tag]}].push_back(all.size());
    all.push_back(a);
    req_side.tag_addr.delete(tag);
    req_side.tag_wr.delete(tag);
  endfunction

  // Paths of the arrivals so far, in arrival order: the router recorder finishes a path when
  // the head leaves its last router, in the cycle the NI sees it, so a path is taken from a
  // later cycle on.
  function void resolve();
    bsn_tb_router_pkg::bsn_tb_router_rec rec = bsn_tb_router_pkg::bsn_tb_router_rec::get();
    while (resolved < all.size()) begin
      all[resolved].path = rec.take_path(int'(node), all[resolved].tag);
      resolved++;
    end
  endfunction

  // Oldest arrival of the response to a request packet of this direction and address.
  function bit take(bit is_write, bit [39:0] addr, output arr_t a);
    bit [40:0] k = {is_write, addr};
    resolve();
    if (!arrived.exists(k) || arrived[k].size() == 0) return 1'b0;
    a = all[arrived[k].pop_front()];
    return 1'b1;
  endfunction
endclass
