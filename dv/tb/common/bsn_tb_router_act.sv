// bsn_tb_router_act: link activity of every router for the clock-gating tests; one instance for
// the whole simulation (get()), fed by the router probes.
// Function: a router is active in a cycle in which a flit arrives on or leaves from any of its
// links or a credit passes in either direction. For each router it keeps the idle gaps between
// activity (times in ps) longer than one noc_clk cycle. gateable() bounds from above the cycles
// a router can have spent gated in a time interval with an idle time of t_idle cycles: in each
// gap of L cycles at most L - t_idle (a router gates only after t_idle idle cycles, and its
// input VCs and credits are never idle for longer than its links are).
// Latency and handshakes: none (a recorder).
class bsn_tb_router_act;
  static bsn_tb_router_act inst;
  longint last_ps[int];  // per node: the last active cycle's time
  longint gap_lo[int][$];  // per node: idle gaps, start and end times
  longint gap_hi[int][$];
  longint n_active[int];  // per node: active cycles
  // Gaps up to this length (ps) are not kept: no gated cycle fits in them at any idle time.
  longint gap_min = 2000;

  static function bsn_tb_router_act get();
    if (inst == null) inst = new();
    return inst;
  endfunction

  function void touch(int node, longint t);
    if (last_ps.exists(node) && last_ps[node] == t) return;
    if (last_ps.exists(node) && t - last_ps[node] > gap_min) begin
      gap_lo[node].push_back(last_ps[node]);
      gap_hi[node].push_back(t);
    end
    last_ps[node]  = t;
    n_active[node] = n_active.exists(node) ? n_active[node] + 1 : 1;
  endfunction

  function void reset_router(int node);
    last_ps.delete(node);
  endfunction

  // Upper bound of the gated cycles of node in [t0, t1] (ps) with an idle time of t_idle cycles
  // of period ps; gaps are clipped to the interval and a gap open at t1 counts up to t1.
  function longint gateable(int node, longint t0, longint t1, int unsigned t_idle, longint period);
    longint sum = 0;
    if (gap_lo.exists(node))
      foreach (gap_lo[node][k])
      sum += clipped(gap_lo[node][k], gap_hi[node][k], t0, t1, t_idle, period);
    if (last_ps.exists(node)) sum += clipped(last_ps[node], t1, t0, t1, t_idle, period);
    else sum += (t1 - t0) / period;
    return sum;
  endfunction

  // Gated cycles a gap [lo, hi] allows inside [t0, t1]: the whole gap's excess over t_idle,
  // limited to the part of it that lies in the interval.
  protected function longint clipped(longint lo, longint hi, longint t0, longint t1,
                                     int unsigned t_idle, longint period);
    longint l = (hi - lo) / period - longint'(t_idle);
    longint in_lo = (lo > t0) ? lo : t0;
    longint in_hi = (hi < t1) ? hi : t1;
    longint in_len;
    if (l <= 0 || in_hi <= in_lo) return 0;
    in_len = (in_hi - in_lo) / period + 1;
    return (l < in_len) ? l : in_len;
  endfunction
endclass
