// bsn_tb_router_rec: records what the router probes (bsn_tb_router_probe) see on every router
// port; one instance for the whole simulation (get()). Off until a test enables it.
// Function: per router it follows every flit from its input link to its output link: the input
// VC queues hold the arrival cycles in order; a head leaving on an output VC is matched to the
// input VC whose oldest flit is the same head (route field and hpar masked), and the packet's
// later flits leave from that input VC. Switch-allocation wait of a flit, as the router document
// defines it (cycles in which its request is present and not granted): its output cycle less
// the earliest cycle it could have left, which is the latest of: its arrival plus the router's
// zero-load pipeline, the previous flit of its input VC plus one, the credit it uses plus the
// credit-use delay, and for a head the output VC freed by the previous tail plus one. The wait
// is kept per class (flits of the tracked nodes or not) and per head/non-head, for every
// candidate zero-load pipeline length, so the caller picks the one measured at zero load.
// Response heads also record their path (router and output port per hop) by destination and
// transaction tag, finished when the head leaves on a local port.
class bsn_tb_router_rec;
  localparam int unsigned MAX_PIPE = 4;
  // Flit bits the probe keys a head by: the first 64 bits (the smallest flit) hold the routing
  // and transaction fields and, of a response, its first beat, of a request its packet's address,
  // so that the packets of one split transaction are told apart.
  localparam int unsigned KEY_W = 64;
  // A flit leaves on an output VC no earlier than CRD_USE cycles after the credit it uses
  // appeared on the link (architecture, credit loop: usable 4 cycles after the flit, on the
  // output register 2 cycles later).
  localparam int unsigned CRD_USE = 2;

  static bsn_tb_router_rec inst;

  bit enabled;
  int unsigned mesh_x = 4;
  int unsigned mesh_y = 4;
  int unsigned vc_depth = 4;
  bit track_node[int];  // flits from (request) or to (response) these
  // Per input VC (key ikey): arrival cycles and, for heads, the masked header key.
  longint arr[int][$];
  bsn_pkg::route_hdr_t arr_hdr[int][$];
  logic [KEY_W-1:0] arr_head[int][$];
  bit arr_cls[int][$];
  bit in_cls[int];  // class of the open packet on an input VC
  longint in_last[int];  // last departure from an input VC
  // Per output VC (key okey): input VC of the open packet, credits, VC free cycle.
  int out_src[int];
  longint crd_q[int][$];
  longint vc_free[int];
  bit out_seen[int];
  // Results.
  longint wait_max[2][2][MAX_PIPE+1];  // [tracked][head][pipeline]
  longint wait_max_at[2][2][MAX_PIPE+1];
  longint over_bound[2][MAX_PIPE+1];  // flits above their router's bound
  longint pipe_min[2];  // least input-to-output cycles, [head]
  longint unsigned n_flits;
  longint unsigned n_unmatched;
  string path[int];  // open response paths, key dst * 64 + tag
  string path_done[int][$];

  static function bsn_tb_router_rec get();
    if (inst == null) inst = new();
    return inst;
  endfunction

  function new();
    clear();
  endfunction

  function void clear();
    arr.delete();
    arr_hdr.delete();
    arr_head.delete();
    arr_cls.delete();
    in_cls.delete();
    in_last.delete();
    out_src.delete();
    crd_q.delete();
    vc_free.delete();
    out_seen.delete();
    path.delete();
    path_done.delete();
    clear_stats();
  endfunction

  function void clear_stats();
    for (int c = 0; c < 2; c++)
    for (int h = 0; h < 2; h++)
    for (int p = 0; p <= MAX_PIPE; p++) begin
      wait_max[c][h][p]    = 0;
      wait_max_at[c][h][p] = 0;
      over_bound[c][p]     = 0;
    end
    pipe_min    = '{-1, -1};
    n_flits     = 0;
    n_unmatched = 0;
  endfunction

  function int vkey(int node, int port, int vc);
    return (node * bsn_pkg::NUM_PORTS + port) * bsn_pkg::NUM_VCS + vc;
  endfunction

  // Built ports of router (x, y): the local port and one per neighbour.
  function int unsigned ports_of(int x, int y);
    return 1 + int'(x > 0) + int'(x < int'(mesh_x) - 1) + int'(y > 0) + int'(y < int'(mesh_y) - 1);
  endfunction

  // Worst switch-allocation wait of the router document's age bound at router (x, y).
  function int unsigned age_wait_bound(int unsigned age_bound, int x, int y);
    return age_bound + bsn_pkg::NUM_VCS * ports_of(x, y);
  endfunction

  function bit cls_of(bsn_pkg::route_hdr_t h);
    int src = int'(h.src_y) * int'(mesh_x) + int'(h.src_x);
    int dst = int'(h.dst_y) * int'(mesh_x) + int'(h.dst_x);
    return (h.vnet == 1'b0) ? track_node.exists(src) : track_node.exists(dst);
  endfunction

  // A head as the probe keys it: the router rewrites the route field (lookahead) of every head
  // it sends and corrects hpar by the parity of the old and the new route (router document,
  // input unit), so both are masked; every other bit leaves as it arrived.
  function logic [KEY_W-1:0] masked(logic [KEY_W-1:0] d);
    logic                [KEY_W-1:0] m = d;
    bsn_pkg::route_hdr_t             h = bsn_pkg::route_hdr_t'(d[bsn_pkg::ROUTE_HDR_W-1:0]);
    h.route                     = bsn_pkg::PORT_L;
    h.hpar                      = 1'b0;
    m[bsn_pkg::ROUTE_HDR_W-1:0] = h;
    return m;
  endfunction

  // Reset of router node: drop its state.
  function void reset_router(int node);
    for (int p = 0; p < bsn_pkg::NUM_PORTS; p++)
    for (int v = 0; v < bsn_pkg::NUM_VCS; v++) begin
      int k = vkey(node, p, v);
      arr.delete(k);
      arr_hdr.delete(k);
      arr_head.delete(k);
      arr_cls.delete(k);
      in_cls.delete(k);
      in_last.delete(k);
      out_src.delete(k);
      crd_q.delete(k);
      vc_free.delete(k);
      out_seen.delete(k);
    end
  endfunction

  function void on_in(int node, int port, int vc, bit head, logic [KEY_W-1:0] d, longint cyc);
    int                  k = vkey(node, port, vc);
    bsn_pkg::route_hdr_t h = bsn_pkg::route_hdr_t'(d[23:0]);
    if (!enabled) return;
    if (head) in_cls[k] = cls_of(h);
    arr[k].push_back(cyc);
    arr_hdr[k].push_back(h);
    arr_head[k].push_back(head ? masked(d) : '0);
    arr_cls[k].push_back(in_cls.exists(k) ? in_cls[k] : 1'b0);
  endfunction

  function void on_crd(int node, int port, int vc, longint cyc);
    int k = vkey(node, port, vc);
    if (!enabled) return;
    crd_q[k].push_back(cyc + CRD_USE);
  endfunction

  function void on_out(int x, int y, int port, int vc, bit head, bit tail, logic [KEY_W-1:0] d,
                       longint cyc, int unsigned age_bound);
    int     node = y * int'(mesh_x) + x;
    int     ok = vkey(node, port, vc);
    int     ik = -1;
    longint a;
    longint eo = 0;
    bit     cls;
    if (!enabled) return;
    if (!out_seen.exists(ok)) begin
      out_seen[ok] = 1'b1;
      crd_q[ok].delete();
      for (int unsigned c = 0; c < vc_depth; c++) crd_q[ok].push_back(0);
    end
    if (head) begin
      logic [KEY_W-1:0] m = masked(d);
      for (int p = 0; p < bsn_pkg::NUM_PORTS && ik < 0; p++)
      for (int v = 0; v < bsn_pkg::NUM_VCS && ik < 0; v++) begin
        int k = vkey(node, p, v);
        if (arr_head.exists(k) && arr_head[k].size() != 0 && arr_head[k][0] == m) ik = k;
      end
      out_src[ok] = ik;
      if (vc_free.exists(ok)) eo = vc_free[ok];
      record_path(x, y, port, d);
    end else ik = out_src.exists(ok) ? out_src[ok] : -1;
    if (ik < 0 || !arr.exists(ik) || arr[ik].size() == 0) begin
      n_unmatched++;
      return;
    end
    a = arr[ik].pop_front();
    void'(arr_hdr[ik].pop_front());
    void'(arr_head[ik].pop_front());
    cls = arr_cls[ik].pop_front();
    n_flits++;
    if (in_last.exists(ik) && in_last[ik] + 1 > eo) eo = in_last[ik] + 1;
    in_last[ik] = cyc;
    if (crd_q[ok].size() != 0) begin
      longint c = crd_q[ok].pop_front();
      if (c > eo) eo = c;
    end
    if (tail) vc_free[ok] = cyc + 1;
    if (pipe_min[head] < 0 || cyc - a < pipe_min[head]) pipe_min[head] = cyc - a;
    for (int p = 1; p <= MAX_PIPE; p++) begin
      longint e = (a + p > eo) ? a + p : eo;
      longint w = cyc - e;
      if (w > wait_max[cls][head][p]) begin
        wait_max[cls][head][p]    = w;
        wait_max_at[cls][head][p] = node;
      end
      if (w >= age_wait_bound(age_bound, x, y)) over_bound[cls][p]++;
    end
  endfunction

  protected function void record_path(int x, int y, int port, logic [KEY_W-1:0] d);
    bsn_pkg::route_hdr_t h = bsn_pkg::route_hdr_t'(d[23:0]);
    int                  dst = int'(h.dst_y) * int'(mesh_x) + int'(h.dst_x);
    int                  k = dst * 64 + int'(d[29:24]);
    if (h.vnet != 1'b1) return;
    if (!path.exists(k)) path[k] = "";
    path[k] = {path[k], $sformatf("(%0d,%0d)%0d ", x, y, port)};
    if (port == 0) begin
      path_done[k].push_back(path[k]);
      path.delete(k);
    end
  endfunction

  // Oldest finished path of the response with this destination and tag, or "".
  function string take_path(int dst, int tag);
    int k = dst * 64 + tag;
    if (!path_done.exists(k) || path_done[k].size() == 0) return "";
    return path_done[k].pop_front();
  endfunction
endclass
