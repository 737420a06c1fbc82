// bsn_qos_acct: regulated-bandwidth accounting of the reference model.
// Function: per initiator and direction it counts the bytes and transactions accepted at the
// initiator port (the regulator's admission: the address handshake), with a measurement window
// that a test opens and closes, and keeps every admission, completion (last R beat, B) and
// WLAST time. The tests record each programmed set (rate 8.8, depth, outstanding limit, with
// the time its commit was written over APB) and the agent_clk period. check() then checks, from
// the regulator specification alone: over any run of admissions of a direction under one set
// (address handshakes at the port, which are the regulator's handshakes on dn in the same agent
// cycle), bytes <= depth + rate * T + max(0, B - depth) (T the agent cycles from the run's first
// handshake to its last, both counted; B its largest request), and fewer than max_outst
// transactions outstanding at every admission. A commit
// takes effect at a quiet point after its write: the earliest split of the admissions at which
// no write burst is open and that both the old set (before) and the new one (after, with a full
// bucket) satisfy; no such split is an error.
class bsn_qos_acct;
  // One programmed set of one initiator, indexed by direction (0 read, 1 write).
  typedef struct {
    longint      t_commit;      // ps, end of the APB write of the commit (0: reset set)
    bit          en[2];
    int unsigned rate_fx[2];    // bytes per agent_clk cycle, 8.8 fixed point
    int unsigned depth[2];      // bytes
    int unsigned max_outst[2];  // 0: no limit
  } qos_set_t;
  // One admission at the initiator port.
  typedef struct {
    longint      t;
    bit          wr;
    int unsigned nbytes;
    int unsigned out_before;  // transactions of its direction outstanding before it
  } adm_t;

  string name = "qos_acct";
  int unsigned num_ini;
  longint bytes[][2];  // [initiator][direction: 0 read, 1 write], whole test
  longint txns[][2];
  longint win_bytes[][2];  // inside the open window
  real rate[][2];  // programmed rate, bytes per cycle; 0: not regulated
  longint depth[][2];
  bit win_open;
  longint win_start;
  longint win_end;
  longint period_ps[];  // agent_clk period of each initiator (0: not measured)
  qos_set_t sets[int][$];  // per initiator, in commit order; [0] the reset set
  adm_t adm[int][$];  // per initiator, both directions in time order
  longint wlast_t[int][$];  // per initiator, WLAST times in write order
  int unsigned outst[][2];  // outstanding now
  int unsigned n_runs_checked;
  int unsigned split_idx[int][$];  // per initiator: admission index of each applied commit

  function new(int unsigned num_ini);
    qos_set_t s0;
    this.num_ini = num_ini;
    bytes        = new[num_ini];
    txns         = new[num_ini];
    win_bytes    = new[num_ini];
    rate         = new[num_ini];
    depth        = new[num_ini];
    period_ps    = new[num_ini];
    outst        = new[num_ini];
    s0.t_commit  = 0;
    s0.en        = '{0, 0};
    s0.rate_fx   = '{0, 0};
    s0.depth     = '{0, 0};
    s0.max_outst = '{0, 0};
    foreach (bytes[i]) begin
      bytes[i]     = '{0, 0};
      txns[i]      = '{0, 0};
      win_bytes[i] = '{0, 0};
      rate[i]      = '{0.0, 0.0};
      depth[i]     = '{0, 0};
      outst[i]     = '{0, 0};
      period_ps[i] = 0;
      sets[i].push_back(s0);
    end
  endfunction

  function void set_rate(int unsigned ini, bit is_write, real bytes_per_cycle, longint bucket);
    rate[ini][is_write]  = bytes_per_cycle;
    depth[ini][is_write] = bucket;
  endfunction

  // A set whose commit was written at time t_commit (the APB write's completing edge).
  function void add_set(int unsigned ini, qos_set_t s);
    sets[ini].push_back(s);
    for (int d = 0; d < 2; d++)
    set_rate(ini, d[0], s.en[d] ? real'(s.rate_fx[d]) / 256.0 : 0.0, longint'(s.depth[d]));
  endfunction

  // One request accepted at the initiator port.
  function void account(int unsigned ini, bit is_write, int unsigned nbytes);
    adm_t a;
    bytes[ini][is_write] += nbytes;
    txns[ini][is_write]++;
    if (win_open) win_bytes[ini][is_write] += nbytes;
    a.t          = $time;
    a.wr         = is_write;
    a.nbytes     = nbytes;
    a.out_before = outst[ini][is_write];
    adm[ini].push_back(a);
    outst[ini][is_write]++;
  endfunction

  // A transaction completed at the initiator port (last R beat or B).
  function void done(int unsigned ini, bit is_write);
    if (outst[ini][is_write] != 0) outst[ini][is_write]--;
  endfunction

  // The last W beat of the oldest open write burst of ini.
  function void wlast(int unsigned ini);
    wlast_t[ini].push_back($time);
  endfunction

  // Reset of every domain: the regulators return to their reset set.
  function void reset_flush();
    foreach (outst[i]) outst[i] = '{0, 0};
  endfunction

  function void open_window();
    foreach (win_bytes[i]) win_bytes[i] = '{0, 0};
    win_open  = 1'b1;
    win_start = $time;
  endfunction

  function void close_window();
    win_open = 1'b0;
    win_end  = $time;
  endfunction

  // Share of initiator ini among all bytes of the window in one direction.
  function real share(int unsigned ini, bit is_write);
    longint total = 0;
    foreach (win_bytes[i]) total += win_bytes[i][is_write];
    return (total == 0) ? 0.0 : real'(win_bytes[ini][is_write]) / real'(total);
  endfunction

  // Bytes per agent_clk cycle of ini in the last window.
  function real win_rate(int unsigned ini, bit is_write);
    real cyc;
    if (period_ps[ini] == 0 || win_end <= win_start) return 0.0;
    cyc = real'(win_end - win_start) / real'(period_ps[ini]);
    return real'(win_bytes[ini][is_write]) / cyc;
  endfunction

  // Agent cycles between two times of ini, rounded to the nearest cycle.
  protected function real cycles(int unsigned ini, longint t0, longint t1);
    return real'(longint'((real'(t1 - t0) / real'(period_ps[ini])) + 0.5));
  endfunction

  // Admissions [lo, hi) of ini under set s: token bucket and outstanding limit. Returns the
  // first violation as text, or "" when the run satisfies s. The bucket bound is checked on
  // every interval from admission j to admission k of a direction: its bytes at most
  // max(depth, B) + rate * T, which is depth + rate * T + max(0, B - depth), with T the agent
  // cycles from j to k, both counted, and B the largest request of the interval.
  function string check_run(int unsigned ini, int unsigned lo, int unsigned hi, qos_set_t s);
    for (int d = 0; d < 2; d++) begin
      real         r = real'(s.rate_fx[d]) / 256.0;
      real         dep = real'(s.depth[d]);
      int unsigned idx                             [$];  // admissions of direction d in [lo, hi)
      for (int unsigned k = lo; k < hi; k++) begin
        adm_t a = adm[ini][k];
        if (a.wr != d[0]) continue;
        if (s.max_outst[d] != 0 && a.out_before >= s.max_outst[d])
          return $sformatf(
              "%s admitted at %0t with %0d outstanding, limit %0d",
              d ? "write" : "read",
              a.t,
              a.out_before,
              s.max_outst[d]
          );
        idx.push_back(k);
      end
      if (!s.en[d]) continue;
      foreach (idx[kk]) begin
        adm_t ak = adm[ini][idx[kk]];
        real  sum = 0.0;
        real  big = 0.0;
        for (int jj = kk; jj >= 0; jj--) begin
          adm_t aj = adm[ini][idx[jj]];
          real  t_cyc = cycles(ini, aj.t, ak.t) + 1.0;
          real  lim;
          sum += real'(aj.nbytes);
          if (real'(aj.nbytes) > big) big = real'(aj.nbytes);
          lim = ((big > dep) ? big : dep) + r * t_cyc;
          if (sum > lim + 1e-6)
            return $sformatf(
                "%s bytes %0.1f in %0.0f cycles from %0t to %0t, above %s = %0.1f",
                d ? "write" : "read",
                sum,
                t_cyc,
                aj.t,
                ak.t,
                $sformatf(
                    "depth %0d + rate %0.4f x T + max(0, B %0.0f - depth)", s.depth[d], r, big
                ),
                lim
            );
        end
      end
    end
    n_runs_checked++;
    return "";
  endfunction

  // Latest WLAST among the first nw write bursts of ini (0 if none).
  protected function longint wlast_of(int unsigned ini, int unsigned nw);
    longint t = 0;
    for (int unsigned w = 0; w < nw && w < wlast_t[ini].size(); w++)
    if (wlast_t[ini][w] > t) t = wlast_t[ini][w];
    if (nw > wlast_t[ini].size()) t = 64'h7fff_ffff_ffff_ffff;  // a burst still open
    return t;
  endfunction

  // Check every initiator with a programmed set; returns the number of errors.
  function int unsigned check();
    int unsigned nerr = 0;
    foreach (sets[i]) begin
      int unsigned n = adm.exists(i) ? adm[i].size() : 0;
      int unsigned start = 0;
      string       why;
      if (sets[i].size() < 2) continue;
      if (period_ps[i] == 0) begin
        bsn_tb_log::error(name, $sformatf("initiator %0d: agent_clk period not measured", i));
        nerr++;
        continue;
      end
      split_idx[i].delete();
      for (int unsigned k = 1; k < sets[i].size(); k++) begin
        longint tw = sets[i][k].t_commit;
        longint tn = (k + 1 < sets[i].size()) ? sets[i][k+1].t_commit : 64'h7fff_ffff_ffff_ffff;
        int unsigned lo = start;
        int unsigned hi;
        int unsigned nw = 0;
        bit found = 1'b0;
        while (lo < n && adm[i][lo].t < tw) lo++;
        hi = lo;
        while (hi < n && adm[i][hi].t < tn) hi++;
        why = "no admission after the commit";
        for (int unsigned c = lo; c <= hi && !found; c++) begin
          string e_old;
          string e_new;
          nw = 0;
          for (int unsigned m = 0; m < c; m++) if (adm[i][m].wr) nw++;
          // Quiet point: after the commit write and after the WLAST of every earlier write.
          if (c < n && !(adm[i][c].t > tw && adm[i][c].t > wlast_of(i, nw))) begin
            why = $sformatf("no quiet point before the admission at %0t", adm[i][c].t);
            continue;
          end
          e_old = check_run(i, start, c, sets[i][k-1]);
          e_new = check_run(i, c, hi, sets[i][k]);
          if (e_old == "" && e_new == "") begin
            found = 1'b1;
            split_idx[i].push_back(c);
            start = c;
          end else why = (e_old != "") ? {"old set: ", e_old} : {"new set: ", e_new};
        end
        if (!found) begin
          bsn_tb_log::error(name, $sformatf(
                            "initiator %0d: commit %0d (written at %0t): no split of the %0d %s",
                            i,
                            k,
                            tw,
                            hi - start,
                            $sformatf(
                                "admissions fits the old and new sets; last: %s", why
                            )
                            ));
          nerr++;
          break;
        end
      end
    end
    return nerr;
  endfunction
endclass
