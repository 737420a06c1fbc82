// bsn_link_sb: end-to-end scoreboard of flit packets. Expected packets come from the drivers
// (on_inject), received ones from the monitors at the sinks (on_packet). Each packet must be
// delivered exactly once (a second copy is a duplicate, an unknown id a corrupted head), intact
// (flit count and types, every payload and sideband bit, the head except its route field), at
// its expected sink with its expected route field (or at its second allowed sink, when it has
// one, with the route field expected there and on the adaptive VC), on an allowed VC (the
// packet's expected VC when its environment gives one; else a request keeps its VC, a response
// injected on the escape VC arrives on it, an adaptive response on the escape or adaptive VC),
// and, on the request network, in order per
// (injection link, source, destination, VC). It keeps head-latency statistics and the cycle of
// the last delivery.
// A multicast packet is expected once at each sink of its copy list, with the head given there
// (the environment's branch partition), its other flits unchanged and its VC kept; a copy at
// another sink, or a second one at a sink, is an error; the packet is outstanding until its
// last copy. With check_sink_order set, request packets and multicast copies from one
// injection link and VC arrive at each sink in injection order.
class bsn_link_sb extends bsn_link_listener;
  bsn_link_pkt     exp[int unsigned];
  bit              done[int unsigned];
  int unsigned     order[longint]                                             [$];
  bit              check_order                                                     = 1'b1;
  bit              check_sink_order                                                = 1'b0;
  int unsigned     sink_order[longint]                                        [$];
  bit              mc_got[int unsigned]                                       [$];
  longint unsigned n_mc_copies;

  longint unsigned n_inj;
  longint unsigned n_del;
  longint unsigned flits_del;
  longint unsigned alt_del;  // packets delivered at their second allowed sink
  longint          last_del_cycle;
  longint          lat_sum;
  longint          lat_min;
  longint          lat_max;

  function new();
    clear_stats();
  endfunction

  function void clear_stats();
    n_del     = 0;
    flits_del = 0;
    lat_sum   = 0;
    lat_min   = -1;
    lat_max   = -1;
  endfunction

  function longint sink_key(int inj_link, vc_t vc, int sink);
    return {16'(inj_link), 8'(vc), 16'(sink)};
  endfunction

  function longint stream_key(bsn_link_pkt p);
    return {16'(p.inj_link), 8'(p.src_x), 8'(p.src_y), 8'(p.dst_x), 8'(p.dst_y), 8'(p.vc)};
  endfunction

  function int unsigned outstanding();
    return exp.size();
  endfunction

  // Drops every expectation (the network was reset with these packets in flight).
  function void flush();
    exp.delete();
    order.delete();
    sink_order.delete();
    mc_got.delete();
  endfunction

  virtual function void on_inject(int link, bsn_link_pkt p);
    if (exp.exists(p.id) || done.exists(p.id)) begin
      tb_error($sformatf("scoreboard: packet id %0d injected twice", p.id));
    end
    exp[p.id] = p;
    n_inj++;
    if (p.mcast) begin
      mc_got[p.id].delete();
      p.mc_arr_cycle.delete();
      p.mc_arr_tail.delete();
      foreach (p.mc_sink[k]) begin
        mc_got[p.id].push_back(1'b0);
        p.mc_arr_cycle.push_back(-1);
        p.mc_arr_tail.push_back(-1);
        if (check_sink_order) sink_order[sink_key(link, p.vc, p.mc_sink[k])].push_back(p.id);
      end
      if (p.mc_sink.size() == 0) tb_error($sformatf("scoreboard: %s has no copy", p.sprint()));
      return;
    end
    if (p.vnet == VNET_REQ) order[stream_key(p)].push_back(p.id);
    if (p.vnet == VNET_REQ && check_sink_order) begin
      sink_order[sink_key(link, p.vc, p.exp_sink)].push_back(p.id);
    end
  endfunction

  // Per injection link, VC and sink: the packet delivered must be the oldest one expected there.
  function void check_sink_seq(bsn_link_pkt e, int link);
    longint key;
    if (!check_sink_order || e.vnet != VNET_REQ) return;
    key = sink_key(e.inj_link, e.vc, link);
    if (!sink_order.exists(key)) return;
    if (sink_order[key].size() != 0 && sink_order[key][0] != e.id) begin
      tb_error($sformatf(
               "scoreboard: %s at sink %0d out of order (packet %0d of its input and VC is older)",
               e.sprint(),
               link,
               sink_order[key][0]
               ));
    end
    foreach (sink_order[key][i]) begin
      if (sink_order[key][i] == e.id) begin
        sink_order[key].delete(i);
        break;
      end
    end
  endfunction

  function void stamp(bsn_link_pkt e, bsn_link_pkt a, int link);
    longint lat;
    e.delivered      = 1'b1;
    e.arr_link       = link;
    e.arr_vc         = a.arr_vc;
    e.arr_route      = a.arr_route;
    e.arr_cycle      = a.arr_cycle;
    e.arr_tail_cycle = a.arr_tail_cycle;
    e.arr_fcycle     = a.arr_fcycle;
    n_del++;
    flits_del += a.nflits();
    last_del_cycle = a.arr_tail_cycle;
    lat            = a.arr_cycle - e.inj_cycle;
    lat_sum += lat;
    if (lat_min < 0 || lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
  endfunction

  // One copy of multicast packet e at sink link.
  function void on_copy(int link, bsn_link_pkt e, bsn_link_pkt a);
    string why;
    int    k = -1;
    bit    dup = 1'b0;
    foreach (e.mc_sink[i]) begin
      if (e.mc_sink[i] == link && !mc_got[e.id][i] && k < 0) k = i;
      if (e.mc_sink[i] == link && mc_got[e.id][i]) dup = 1'b1;
    end
    if (!a.mcast) begin
      tb_error($sformatf(
               "scoreboard: %s arrived at sink %0d without its multicast head", e.sprint(), link));
    end
    if (k < 0) begin
      tb_error($sformatf(
               "scoreboard: %s: %s copy at sink %0d",
               e.sprint(),
               dup ? "a second" : "a copy outside its tree:",
               link
               ));
      return;
    end
    mc_got[e.id][k]   = 1'b1;
    e.mc_arr_cycle[k] = a.arr_cycle;
    e.mc_arr_tail[k]  = a.arr_tail_cycle;
    n_mc_copies++;
    stamp(e, a, link);
    if (!e.compare_copy(a, k, why)) begin
      tb_error($sformatf("scoreboard: %s copy at sink %0d corrupted: %s", e.sprint(), link, why));
    end
    if (a.arr_vc != e.vc) begin
      tb_error($sformatf("scoreboard: %s copy at sink %0d on VC %0d", e.sprint(), link, a.arr_vc));
    end
    check_sink_seq(e, link);
    foreach (mc_got[e.id][i]) if (!mc_got[e.id][i]) return;
    exp.delete(e.id);
    mc_got.delete(e.id);
    done[e.id] = 1'b1;
  endfunction

  function bit vc_allowed(bsn_link_pkt e, vc_t arr);
    if (e.exp_vc >= 0) return int'(arr) == e.exp_vc;
    if (e.vnet == VNET_REQ) return arr == e.vc;
    if (e.vc == VC_RSP_ESCAPE) return arr == VC_RSP_ESCAPE;
    return (arr == VC_RSP_ESCAPE) || (arr == VC_RSP_ADAPTIVE);
  endfunction

  virtual function void on_packet(int link, bsn_link_pkt a);
    bsn_link_pkt e;
    string       why;
    longint      key;

    if (!exp.exists(a.id)) begin
      if (done.exists(a.id)) begin
        tb_error($sformatf("scoreboard: duplicate delivery of packet %0d at sink %0d", a.id, link));
      end else begin
        tb_error($sformatf(
                 "scoreboard: unknown packet (id %0d, corrupted head?) at sink %0d", a.id, link));
      end
      return;
    end
    e = exp[a.id];
    if (e.mcast) begin
      on_copy(link, e, a);
      return;
    end
    if (a.mcast) begin
      tb_error($sformatf(
               "scoreboard: %s arrived with a multicast head at sink %0d", e.sprint(), link));
    end
    exp.delete(a.id);
    done[a.id] = 1'b1;
    stamp(e, a, link);
    check_sink_seq(e, link);

    if (!e.compare(a, why)) begin
      tb_error($sformatf("scoreboard: %s corrupted at sink %0d: %s", e.sprint(), link, why));
    end
    if (link == e.exp_sink) begin
      if (a.arr_route != e.exp_route) begin
        tb_error($sformatf(
                 "scoreboard: %s route field %s at sink %0d, expected %s",
                 e.sprint(),
                 a.arr_route.name(),
                 link,
                 e.exp_route.name()
                 ));
      end
    end else if (e.exp_sink_alt >= 0 && link == e.exp_sink_alt) begin
      alt_del++;
      if (a.arr_route != e.exp_route_alt) begin
        tb_error($sformatf(
                 "scoreboard: %s route field %s at sink %0d, expected %s",
                 e.sprint(),
                 a.arr_route.name(),
                 link,
                 e.exp_route_alt.name()
                 ));
      end
      if (a.arr_vc != VC_RSP_ADAPTIVE) begin
        tb_error($sformatf(
                 "scoreboard: %s at its non-XY sink %0d on VC %0d, not the adaptive VC",
                 e.sprint(),
                 link,
                 a.arr_vc
                 ));
      end
    end else begin
      tb_error($sformatf(
               "scoreboard: %s delivered at sink %0d, expected %0d%s",
               e.sprint(),
               link,
               e.exp_sink,
               (e.exp_sink_alt >= 0) ? $sformatf(
                   " or %0d", e.exp_sink_alt
               ) : ""
               ));
    end
    if (!vc_allowed(e, a.arr_vc)) begin
      tb_error($sformatf("scoreboard: %s arrived on VC %0d", e.sprint(), a.arr_vc));
    end
    if (e.vnet == VNET_REQ) begin
      key = stream_key(e);
      if (check_order && order[key].size() != 0 && order[key][0] != e.id) begin
        tb_error($sformatf(
                 "scoreboard: %s out of order (packet %0d of its stream is older)",
                 e.sprint(),
                 order[key][0]
                 ));
      end
      foreach (order[key][i]) begin
        if (order[key][i] == e.id) begin
          order[key].delete(i);
          break;
        end
      end
    end
  endfunction

  // At the end of a test: everything injected has been delivered.
  function void final_check();
    int n;
    n = 0;
    foreach (exp[id]) begin
      if (n < 10 && exp[id].mcast) begin
        string miss = "";
        foreach (exp[id].mc_sink[k]) begin
          if (!mc_got[id][k]) miss = {miss, $sformatf(" %0d", exp[id].mc_sink[k])};
        end
        tb_error($sformatf(
                 "scoreboard: %s injected in cycle %0d: no copy at sinks%s",
                 exp[id].sprint(),
                 exp[id].inj_cycle,
                 miss
                 ));
      end else if (n < 10) begin
        tb_error($sformatf(
                 "scoreboard: %s injected in cycle %0d never delivered",
                 exp[id].sprint(),
                 exp[id].inj_cycle
                 ));
      end
      n++;
    end
  endfunction

  function string stats();
    return $sformatf(
        {
          "%0d packets injected, %0d delivered (%0d flits), ",
          "head latency min %0d max %0d mean %0.2f"
        },
        n_inj,
        n_del,
        flits_del,
        lat_min,
        lat_max,
        (n_del != 0) ? real'(lat_sum) / real'(n_del) : 0.0
    );
  endfunction
endclass
