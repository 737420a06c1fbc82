// bsn_rsp_dst_count: link listener on a target NI's response link that counts, while enabled,
// the read-response data flits (R beats) it carries per destination node.
// Function: a read-response head flit opens its VC's packet with the header's destination; every
// later flit of that packet counts as one beat for that destination; the tail closes it. Write
// responses carry no data and are not counted. Latency: none (called from the flit monitor).
class bsn_rsp_dst_count extends bsn_link_pkg::bsn_link_listener;
  int unsigned           mesh_x;
  bit                    enabled;
  longint                beats[int unsigned];  // by destination node id
  protected bit          open_rd                                        [bsn_pkg::NUM_VCS];
  protected int unsigned open_dst                                       [bsn_pkg::NUM_VCS];

  function new(int unsigned mesh_x);
    this.mesh_x = mesh_x;
    foreach (open_rd[v]) open_rd[v] = 1'b0;
  endfunction

  function void clear();
    beats.delete();
  endfunction

  function longint beats_of(int unsigned node);
    return beats.exists(node) ? beats[node] : 0;
  endfunction

  virtual function void on_flit(int link, bsn_link_pkg::link_flit_t f);
    bsn_pkg::rsp_hdr_t h;
    int unsigned       v = int'(f.vc);
    if (bsn_pkg::flit_is_head(f.ftype)) begin
      h           = bsn_pkg::rsp_hdr_t'(f.data);
      open_rd[v]  = (h.rt.pkt_type == bsn_pkg::PKT_RD_RSP) && !bsn_pkg::flit_is_tail(f.ftype);
      open_dst[v] = int'(h.rt.dst_y) * mesh_x + int'(h.rt.dst_x);
      return;
    end
    if (!open_rd[v]) return;
    if (enabled) begin
      if (!beats.exists(open_dst[v])) beats[open_dst[v]] = 0;
      beats[open_dst[v]]++;
    end
    if (bsn_pkg::flit_is_tail(f.ftype)) open_rd[v] = 1'b0;
  endfunction
endclass
