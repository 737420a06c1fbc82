// bsn_link_sel_chk: independent model of one router's congestion monitors and check of its
// adaptive route selection, from the flits and credits seen at the router's links (router
// specification, "Adaptive response routing"); one per router, created and ticked by the bound
// flit monitor (bsn_router_flit_mon), found by get(x, y).
// Monitor model, per built output port: a flit on out_link in cycle t took its credit in its
// switch-traversal cycle t-1; a credit on out_link.crd_valid in cycle c pops the oldest flit of
// its VC and gives the interval c - (t-1) (mod 2**CONG_TS_W, saturated at 255); the port keeps
// its last 8 intervals; the value seen in cycle k is max(0, (sum of the window of the credits up
// to k-3) >> 3 - cong_base of k-1). It is compared every cycle with the router's cong_value
// (zero on a port that is not built).
// Selection check, for every head that entered on the adaptive VC 3 in cycle b and left on port
// q in cycle t: its VA grant was in some cycle g <= t-2 and used the selection registered from
// the state of g-1, so q must be the specification's selection for the state of some cycle in
// [b, t-3] (for a head queued behind a tail in its input VC: from its ROUTING cycle r, the cycle
// after the tail left the FIFO; in r itself it requests the XY port, so a VA grant there allows
// the XY port). State: the VC 3 of a productive port is available when it is not
// allocated and has a credit; of two available ports the lower congestion value wins, then the
// larger credit count, then the XY port; of one, that one; of none, the XY port (escape
// fallback). What the ports do not fix is enumerated: the credit count of a cycle (the counter,
// less a grant in flight, or with a credit arriving in that cycle) and the allocation of a VC 3
// between a head's earliest possible grant and its departure. A head is checked when it leaves
// and every head that entered early enough to matter has left; q must be one of the possible
// selections; the check is exact when there is only one.
class bsn_link_sel_chk;
  typedef struct {
    int cong[NUM_PORTS];
    int s[NUM_PORTS];     // VC 3 flits on out_link up to and including this cycle
    int c[NUM_PORTS];     // VC 3 credits on out_link up to and including this cycle
  } hist_t;
  // Allocation of VC 3 of a port by one packet: surely from sure_from to stop, possibly from
  // maybe_from on.
  typedef struct {
    int unsigned id;
    longint      maybe_from;
    longint      sure_from;
    longint      stop;
  } span_t;
  typedef struct {
    longint cycle;
    int     ival;
  } ret_t;
  // A head inside the router, by serial number (heads are matched from input to output on the
  // head flit with its route field masked, so that the check needs no testbench packet id).
  typedef struct {
    port_e       in_port;
    vc_t         in_vc;
    longint      b;
    int          pred;     // serial number of the packet before it in its input VC (-1: none)
    bit          left;
    int unsigned pkt_id;   // testbench packet id, for the decisions kept for directed tests
  } head_t;
  typedef struct {
    int unsigned id;
    int          dx;
    int          dy;
    port_e       q;
    vc_t         vc;
    longint      t;
  } pend_t;
  // Outcome of the check of one head (by testbench packet id, when keep_decisions is set), for
  // the directed tests.
  typedef struct {
    bit    exact;
    port_e port;
    vc_t   vc;
    port_e expected;          // the one possible selection when exact
    bit    fallback;
    int    cong[NUM_PORTS];
    int    cred[NUM_PORTS];
    bit    avail[NUM_PORTS];
  } decision_t;

  localparam longint NEVER = 64'h7fff_ffff_ffff_ffff;
  localparam int HIST_KEEP = 5000;
  localparam int CHECK_TIMEOUT = 4000;

  static bsn_link_sel_chk inst[int];
  int unsigned            x;
  int unsigned            y;
  int unsigned            mesh_x;
  int unsigned            vc_depth;
  bit                     present                [  NUM_PORTS];
  bit                     check_values                                        = 1'b1;

  longint                 stamps                 [  NUM_PORTS] [NUM_VCS] [$];
  ret_t                   rets                   [  NUM_PORTS] [      $];
  span_t                  spans                  [  NUM_PORTS] [      $];
  int                     s_cnt                  [  NUM_PORTS];
  int                     c_cnt                  [  NUM_PORTS];
  int                     exp_cong               [  NUM_PORTS];
  bit                     exp_known;
  hist_t                  hist[longint];
  head_t                  heads[int unsigned];
  int unsigned            by_data                [flit_data_t] [      $];
  int unsigned            next_sn;
  bit                     keep_decisions                                      = 1'b0;
  int                     last_in                [  NUM_PORTS] [NUM_VCS];
  int                     cur_out                [  NUM_PORTS] [NUM_VCS];
  longint                 tail_out[int unsigned];
  pend_t                  pend                   [          $];
  decision_t              decision[int unsigned];
  longint                 now;

  longint unsigned        n_value_checks;
  longint unsigned        n_checked;
  longint unsigned        n_exact;
  longint unsigned        n_timeout;
  longint unsigned        n_routing_xy;
  longint unsigned        n_two_choice;
  longint unsigned        n_non_xy;
  longint unsigned        n_by_cong;
  longint unsigned        n_by_credit;
  longint unsigned        n_by_xy_tie;
  longint unsigned        n_fallback;
  int                     max_cong;

  function new(int unsigned mesh_x, int unsigned x, int unsigned y, int unsigned vc_depth,
               bit present[NUM_PORTS]);
    this.mesh_x   = mesh_x;
    this.x        = x;
    this.y        = y;
    this.vc_depth = vc_depth;
    this.present  = present;
    clear();
  endfunction

  static function bsn_link_sel_chk get(int unsigned x, int unsigned y);
    int k;
    k = int'(y * 8 + x);
    return inst.exists(k) ? inst[k] : null;
  endfunction

  static function void register(bsn_link_sel_chk c);
    inst[int'(c.y*8+c.x)] = c;
  endfunction

  function void clear();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        stamps[p][v].delete();
        last_in[p][v] = -1;
        cur_out[p][v] = -1;
      end
      rets[p].delete();
      spans[p].delete();
      s_cnt[p]    = 0;
      c_cnt[p]    = 0;
      exp_cong[p] = 0;
    end
    hist.delete();
    heads.delete();
    by_data.delete();
    tail_out.delete();
    pend.delete();
  endfunction

  // A head entered the router on input port p, VC vc, in cycle b.
  function void on_in_head(port_e p, flit_data_t d, vc_t vc, longint b);
    head_t       h;
    int unsigned id;
    id             = next_sn++;
    h.in_port      = p;
    h.in_vc        = vc;
    h.b            = b;
    h.pred         = last_in[p][vc];
    h.left         = 1'b0;
    h.pkt_id       = get_pkt_id(d);
    heads[id]      = h;
    last_in[p][vc] = int'(id);
    by_data[set_route(d, PORT_L)].push_back(id);
  endfunction

  static function int interval(longint c, longint st);
    longint d;
    d = (c - st) % (1 << CONG_TS_W);
    return (d > (1 << CONG_W) - 1) ? (1 << CONG_W) - 1 : int'(d);
  endfunction

  // Allocation of VC 3 of port p in cycle k by packets other than own: 0 free, 1 allocated,
  // 2 unknown.
  function int alloc_state(int p, longint k, int unsigned own);
    int st;
    st = 0;
    foreach (spans[p][i]) begin
      if (spans[p][i].id == own) continue;
      if (spans[p][i].sure_from <= k && k <= spans[p][i].stop) return 1;
      if (spans[p][i].maybe_from <= k && k < spans[p][i].sure_from) st = 2;
    end
    return st;
  endfunction

  // Credit count of VC 3 of port p in cycle k, variant m (0 counter, 1 less a grant in flight,
  // 2 with a credit of cycle k).
  function int credits(int p, longint k, int m);
    case (m)
      0:       return int'(vc_depth) - hist[k].s[p] + hist[k-1].c[p];
      1:       return int'(vc_depth) - hist[k+1].s[p] + hist[k-1].c[p];
      default: return int'(vc_depth) - hist[k].s[p] + hist[k].c[p];
    endcase
  endfunction

  // The specification's selection from the state d (cong, cred, avail of every port).
  function port_e select(logic [NUM_PORTS-1:0] prod, port_e xy, ref decision_t d);
    port_e cand[$];
    port_e av  [$];
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (prod[p]) begin
        cand.push_back(port_e'(p));
        if (d.avail[p]) av.push_back(port_e'(p));
      end
    end
    d.fallback = 1'b0;
    if (cand.size() == 1) return cand[0];
    if (av.size() == 0) begin
      d.fallback = 1'b1;
      return xy;
    end
    if (av.size() == 1) return av[0];
    if (d.cong[av[0]] != d.cong[av[1]]) return (d.cong[av[0]] < d.cong[av[1]]) ? av[0] : av[1];
    if (d.cred[av[0]] != d.cred[av[1]]) return (d.cred[av[0]] > d.cred[av[1]]) ? av[0] : av[1];
    return xy;
  endfunction

  // Every selection possible in cycle k (bit per port of poss), and one state that gave each.
  function void possible(int unsigned own, logic [NUM_PORTS-1:0] prod, port_e xy, longint k,
                         ref logic [NUM_PORTS-1:0] poss, ref decision_t ex[NUM_PORTS]);
    int unk[        $];
    int as [NUM_PORTS];
    for (int p = 0; p < NUM_PORTS; p++) begin
      as[p] = (p == PORT_L || !prod[p]) ? 0 : alloc_state(p, k, own);
      if (as[p] == 2) unk.push_back(p);
    end
    for (int m = 0; m < 3; m++) begin
      for (int u = 0; u < (1 << unk.size()); u++) begin
        decision_t d;
        port_e     s;
        for (int p = 0; p < NUM_PORTS; p++) begin
          bit busy;
          d.cong[p] = hist[k].cong[p];
          d.cred[p] = (p == PORT_L) ? 1 : credits(p, k, m);
          busy      = (as[p] == 1);
          foreach (unk[j]) if (unk[j] == p) busy = u[j];
          d.avail[p] = !busy && d.cred[p] > 0;
        end
        s = select(prod, xy, d);
        if (!poss[s]) ex[s] = d;
        poss[s] = 1'b1;
      end
    end
  endfunction

  // Check of a head that left; returns 0 when it must wait for earlier heads to leave.
  function bit try_check(pend_t c, bit force_now);
    head_t                     h;
    logic      [NUM_PORTS-1:0] prod;
    logic      [NUM_PORTS-1:0] poss;
    port_e                     xy;
    longint                    k0;
    decision_t                 ex   [NUM_PORTS];
    decision_t                 d;
    h = heads[c.id];
    // Heads that entered by t-5 could hold a VC 3 from a cycle of the window: wait for them.
    if (!force_now) begin
      foreach (heads[i]) begin
        if (i != c.id && !heads[i].left && heads[i].in_vc == VC_RSP_ADAPTIVE
            && heads[i].b <= c.t - 5) begin
          return 1'b0;
        end
      end
    end else begin
      n_timeout++;
    end
    prod = productive_ports(coord_t'(x), coord_t'(y), coord_t'(c.dx), coord_t'(c.dy));
    xy   = xy_route(coord_t'(x), coord_t'(y), coord_t'(c.dx), coord_t'(c.dy));
    poss = '0;
    k0   = h.b;
    if (h.pred >= 0 && tail_out.exists(h.pred) && tail_out[h.pred] - 1 > h.b) begin
      // Queued behind the previous packet's tail: ROUTING in the cycle after the tail's read.
      // A VA grant in ROUTING gives the XY port, whenever the switch grant follows.
      k0       = tail_out[h.pred];
      poss[xy] = 1'b1;
      if (c.q == xy) n_routing_xy++;
    end
    for (longint k = k0; k <= c.t - 3; k++) begin
      if (!hist.exists(k - 1) || !hist.exists(k + 1)) continue;
      possible(c.id, prod, xy, k, poss, ex);
    end
    heads.delete(c.id);
    if (poss == '0) return 1'b1;  // within cycles of a reset: no state to check against
    n_checked++;
    d.expected = c.q;
    for (int p = 0; p < NUM_PORTS; p++) if (poss[p] && !poss[c.q]) d.expected = port_e'(p);
    d       = ex[poss[c.q]?c.q : d.expected];
    d.port  = c.q;
    d.vc    = c.vc;
    d.exact = ($countones(poss) == 1);
    if (!poss[c.q]) begin
      for (int p = 0; p < NUM_PORTS; p++) if (poss[p]) d.expected = port_e'(p);
    end else begin
      d.expected = c.q;
    end
    if (d.exact) n_exact++;
    if (c.q != xy) n_non_xy++;
    if ($countones(prod) == 2 && d.exact) begin
      port_e o;
      n_two_choice++;
      o = xy;
      for (int p = 1; p < NUM_PORTS; p++) if (prod[p] && p != int'(xy)) o = port_e'(p);
      if (poss[c.q]) begin
        if (d.fallback) n_fallback++;
        else if (d.avail[xy] && d.avail[o]) begin
          if (d.cong[xy] != d.cong[o]) n_by_cong++;
          else if (d.cred[xy] != d.cred[o]) n_by_credit++;
          else n_by_xy_tie++;
        end
      end
    end
    if (keep_decisions) decision[h.pkt_id] = d;
    if (!poss[c.q]) begin
      tb_error($sformatf(
               "router (%0d,%0d): adaptive head %0d to (%0d,%0d) in %0d left on %s in %0d, %s %s",
               x,
               y,
               h.pkt_id,
               c.dx,
               c.dy,
               h.b,
               c.q.name(),
               c.t,
               "the selection allows",
               ports_str(
                   poss
               )
               ));
      if (tb_errors < MAX_ERROR_PRINTS) begin
        $display("    from input %s VC %0d, window of cycles %0d..%0d%s", h.in_port.name(),
                 h.in_vc, k0, c.t - 3, (k0 != h.b) ? " (queued behind a tail)" : "");
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (poss[p]) $display("    selection %s from state%s", port_name(p), state_str(ex[p]));
        end
      end
    end
    return 1'b1;
  endfunction

  static function string ports_str(logic [NUM_PORTS-1:0] m);
    string s;
    s = "";
    for (int p = 0; p < NUM_PORTS; p++) if (m[p]) s = {s, " ", port_name(p)};
    return s;
  endfunction

  function string state_str(decision_t d);
    string s;
    s = d.fallback ? " (fallback)" : "";
    for (int p = 1; p < NUM_PORTS; p++) begin
      if (!present[p]) continue;
      s = {
        s,
        $sformatf(
            " %s:cong %0d cred %0d %s",
            port_name(
                p
            ),
            d.cong[p],
            d.cred[p],
            d.avail[p] ? "avail" : "busy"
        )
      };
    end
    return s;
  endfunction

  // A head left on port q in cycle t.
  function void on_out_head(port_e q, link_flit_t f, longint t);
    route_hdr_t  h;
    int unsigned id;
    pend_t       c;
    flit_data_t  k;
    h = get_hdr(f.data);
    k = set_route(f.data, PORT_L);
    // The hop checker reports a head that never entered.
    if (!by_data.exists(k) || by_data[k].size() == 0) return;
    id = by_data[k].pop_front();
    if (by_data[k].size() == 0) by_data.delete(k);
    if (!heads.exists(id)) return;
    if (f.vc == VC_RSP_ADAPTIVE) begin
      span_t sp;
      sp.id         = id;
      sp.maybe_from = heads[id].b + 2;
      sp.sure_from  = t - 1;
      sp.stop       = NEVER;
      spans[q].push_back(sp);
      // Keep every allocation record that can still cover a cycle a pending check may look at
      // (checks are put off up to CHECK_TIMEOUT; the cycle history is kept HIST_KEEP cycles).
      while (spans[q][0].stop < t - HIST_KEEP) void'(spans[q].pop_front());
    end
    cur_out[q][f.vc] = int'(id);
    heads[id].left   = 1'b1;
    // Under node bypass there is no adaptive selection: VC 3 heads follow their route field
    // (the hop checker's node-bypass rules).
    if (heads[id].in_vc != VC_RSP_ADAPTIVE || bsn_link_hop_chk::get().bypass_on()) begin
      heads.delete(id);
      return;
    end
    c.id = id;
    c.dx = h.dst_x;
    c.dy = h.dst_y;
    c.q  = q;
    c.vc = f.vc;
    c.t  = t;
    pend.push_back(c);
  endfunction

  // Called once per clock edge with the values of the cycle that just ended (t): per port the
  // output flit, the returned credit and cong_value, and the router's cong_base.
  function void tick(bit rst, longint t, bit fv[NUM_PORTS], link_flit_t f[NUM_PORTS],
                     bit cv[NUM_PORTS], vc_t cvc[NUM_PORTS], int cong_obs[NUM_PORTS], int base);
    hist_t hcur;
    now = t;
    if (rst) begin
      clear();
      exp_known = 1'b1;
      return;
    end
    // The design's values of cycle t against the model.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (exp_known && check_values) begin
        n_value_checks++;
        if (cong_obs[p] != (present[p] ? exp_cong[p] : 0)) begin
          tb_error($sformatf(
                   "router (%0d,%0d): cong_value[%s] %0d, model %0d",
                   x,
                   y,
                   port_name(
                       p
                   ),
                   cong_obs[p],
                   exp_cong[p]
                   ));
        end
      end
      hcur.cong[p] = exp_cong[p];
      if (exp_cong[p] > max_cong) max_cong = exp_cong[p];
    end
    // Flits and credits of cycle t on every output link.
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!present[p]) continue;
      if (cv[p] && stamps[p][cvc[p]].size() != 0) begin
        ret_t r;
        r.cycle = t;
        r.ival  = interval(t, stamps[p][cvc[p]].pop_front());
        rets[p].push_back(r);
        if (rets[p].size() > CONG_WINDOW + 4) void'(rets[p].pop_front());
      end
      if (cv[p] && cvc[p] == VC_RSP_ADAPTIVE) c_cnt[p]++;
      if (fv[p]) begin
        stamps[p][f[p].vc].push_back(t - 1);
        if (f[p].vc == VC_RSP_ADAPTIVE) s_cnt[p]++;
        if (flit_is_head(f[p].ftype)) on_out_head(port_e'(p), f[p], t);
        if (flit_is_tail(f[p].ftype) && cur_out[p][f[p].vc] >= 0) begin
          tail_out[cur_out[p][f[p].vc]] = t;
          if (f[p].vc == VC_RSP_ADAPTIVE && spans[p].size() != 0) spans[p][$].stop = t - 1;
          cur_out[p][f[p].vc] = -1;
        end
      end
      hcur.s[p] = s_cnt[p];
      hcur.c[p] = c_cnt[p];
    end
    hist[t] = hcur;
    if (hist.exists(t - HIST_KEEP)) hist.delete(t - HIST_KEEP);
    // Heads whose check can be made now.
    begin
      pend_t keep[$];
      foreach (pend[i]) begin
        if (!try_check(pend[i], t - pend[i].t > CHECK_TIMEOUT)) keep.push_back(pend[i]);
      end
      pend = keep;
    end
    // Model values of cycle t+1.
    for (int p = 0; p < NUM_PORTS; p++) begin
      int sum;
      int n;
      int avg;
      sum = 0;
      n   = 0;
      for (int i = rets[p].size() - 1; i >= 0 && n < CONG_WINDOW; i--) begin
        if (rets[p][i].cycle <= t - 2) begin
          sum += rets[p][i].ival;
          n++;
        end
      end
      avg         = sum >> CONG_WINDOW_LOG2;
      exp_cong[p] = (avg > base) ? avg - base : 0;
    end
  endfunction

  // Heads that left but were not checked yet (called at the end of a test).
  function void flush_checks();
    foreach (pend[i]) void'(try_check(pend[i], 1'b1));
    pend.delete();
  endfunction

  function void report(string name);
    $display("%s: %0d adaptive heads checked, %0d exact, %0d left on the non-XY port", name,
             n_checked, n_exact, n_non_xy);
    $display("%s: exact with two productive ports %0d: by congestion %0d, by credits %0d,", name,
             n_two_choice, n_by_cong, n_by_credit);
    $display("%s: XY tie %0d, escape fallback %0d; XY in ROUTING %0d, checked late %0d", name,
             n_by_xy_tie, n_fallback, n_routing_xy, n_timeout);
    $display("%s: %0d congestion values checked, max %0d", name, n_value_checks, max_cong);
  endfunction
endclass
