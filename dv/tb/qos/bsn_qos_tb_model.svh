// bsn_qos_tb_model: reference model and scoreboard of one regulator, from the regulator
// specification (agent_clk, sampling both ports before each rising edge).
// Function, per direction (read AR/R, write AW/W/B):
// - order and payload: every request on dn is the oldest request shown on up, with every field
//   but AxQOS unchanged; W, R and B pass unchanged in the same cycle (no added cycle);
// - admission: a request is admitted in the first cycle it shows on dn; the wait is its count
//   of cycles at up before that, not counting cycles in which dn still holds the previous
//   request without READY; a disabled set admits with no wait, a set the test marks prompt with
//   at most one;
// - token bucket: an upper bound of the specification's token count K (bytes, 8 fractional
//   bits), updated as K(t+1) = min(K(t) + rate, depth) - a(t), a(t) the bytes of the address
//   handshake on dn in cycle t; an admission in cycle t needs K(t) >= min(bytes, depth). The
//   bound is set to the depth whenever the set in force is first known (after reset and when
//   the snapshots show a commit applied), when the bucket is full;
// - outstanding count from the dn address handshake to the RLAST / B handshake on up, never
//   above the limit; an AXI5 atomic (AW with AWATOP) is a write: when it returns R (AWATOP[5])
//   its R burst, told by its ID (unique while the atomic is outstanding), ends no read; AxQOS: urg_qos when the wait reached urg_bound, else ovr_qos with ovr_en,
//   else the initiator's;
// - commits: from commit_valid until the snapshots show it applied, a request may be admitted
//   under the old or the new set; every request under the old set precedes every request under
//   the new one, and the first request under the new set follows the WLAST on up of every write
//   admitted under the old set (quiet point);
// - counters: bytes at the dn address handshake, held cycles, escalations, compared with the
//   snapshots by check_counters() (exactly for bytes, within the one-cycle admission latency for
//   stalls) once traffic has stopped.
class bsn_qos_tb_model;
  qos_axi_vif_t up;
  qos_axi_vif_t dn;
  virtual bsn_qos_tb_if tif;
  bsn_qos_tb_cfg_drv drv;
  int unsigned data_w;
  bit prompt[2];  // the test's sets never limit this direction
  // per direction state
  protected bit up_busy[2];
  protected bit dn_busy[2];
  protected obs_t up_q[2][$];
  protected longint tokens[2];  // upper bound of K, 1/256 bytes
  protected longint hs_charge[2];  // bytes of this cycle's dn address handshake, 1/256 bytes
  int unsigned hs_big[2];  // largest request at a dn address handshake since clear_hs_big()
  int unsigned outst[2];
  int unsigned outst_max[2];  // highest outstanding count seen
  // IDs of atomics handshaked on dn that return R and whose RLAST has not passed on up
  protected bit amo_r_ids[bit [ID_W_MAX-1:0]];
  int unsigned n_amo_r;  // atomic R bursts seen end on up
  longint adm_bytes[2];  // bytes admitted (at admission) since reset
  longint adm_n[2];
  longint bytes_tot[2];  // bytes at dn address handshake since reset
  longint stall_lo[2];
  longint stall_hi[2];
  int unsigned wait_max[2];  // longest wait of an admitted request
  int unsigned last_wait[2];  // wait of the latest admitted request
  longint last_adm_cyc[2];
  int unsigned n_at_bound;  // escalation checked at wait == urg_bound
  int unsigned n_below_bound;  // checked at wait == urg_bound - 1
  int unsigned urg_exp;  // escalations (where the set in force is known)
  bit urg_ambig;  // an escalation under an unknown set
  int unsigned n_escalated;
  longint cyc;
  // clear bounds: totals when the clear was requested and when it was seen applied
  longint clr_lo_bytes[2];
  longint clr_hi_bytes[2];
  longint clr_lo_stall[2];
  longint clr_hi_stall[2];
  // commit windows
  protected bit was_window;
  protected int unsigned win_old;
  protected int unsigned win_new;
  protected bit win_new_seen;
  protected bit win_multi;
  int unsigned n_windows;
  int unsigned n_win_old;
  int unsigned n_win_new;
  // writes admitted and not yet through their WLAST on up: set index (-1: unknown)
  protected int wr_open_q[$];
  // response outstanding queues: reads need their RLAST, writes their B
  int unsigned n_adm_total;

  function new(qos_axi_vif_t up, qos_axi_vif_t dn, virtual bsn_qos_tb_if tif,
               bsn_qos_tb_cfg_drv drv, int unsigned data_w);
    this.up     = up;
    this.dn     = dn;
    this.tif    = tif;
    this.drv    = drv;
    this.data_w = data_w;
    reset();
  endfunction

  function void reset();
    for (int d = 0; d < 2; d++) begin
      up_busy[d] = 1'b0;
      dn_busy[d] = 1'b0;
      up_q[d].delete();
      tokens[d]       = 0;
      hs_charge[d]    = 0;
      hs_big[d]       = 0;
      outst[d]        = 0;
      outst_max[d]    = 0;
      adm_bytes[d]    = 0;
      adm_n[d]        = 0;
      bytes_tot[d]    = 0;
      stall_lo[d]     = 0;
      stall_hi[d]     = 0;
      wait_max[d]     = 0;
      clr_lo_bytes[d] = 0;
      clr_hi_bytes[d] = 0;
      clr_lo_stall[d] = 0;
      clr_hi_stall[d] = 0;
    end
    wr_open_q.delete();
    amo_r_ids.delete();
    n_amo_r      = 0;
    urg_exp      = 0;
    urg_ambig    = 1'b0;
    was_window   = 1'b0;
    win_new_seen = 1'b0;
    win_multi    = 1'b0;
  endfunction

  function void clear_hs_big();
    hs_big[0] = 0;
    hs_big[1] = 0;
  endfunction

  function void clear_begin();
    for (int d = 0; d < 2; d++) begin
      clr_lo_bytes[d] = bytes_tot[d];
      clr_lo_stall[d] = stall_lo[d];
    end
  endfunction

  function void clear_end();
    for (int d = 0; d < 2; d++) begin
      clr_hi_bytes[d] = bytes_tot[d];
      clr_hi_stall[d] = stall_hi[d];
    end
  endfunction

  static function qos_dir_cfg_t dir_cfg(qos_cfg_t s, int d);
    return (d == QOS_DIR_RD) ? s.rd : s.wr;
  endfunction

  static function bit [3:0] exp_qos(qos_cfg_t s, int d, bit [3:0] q, int unsigned w);
    qos_dir_cfg_t c;
    c = dir_cfg(s, d);
    if (s.urg_bound != 0 && w >= s.urg_bound) return s.urg_qos;
    if (c.ovr_en) return c.ovr_qos;
    return q;
  endfunction

  static function bit escalates(qos_cfg_t s, int unsigned w);
    return s.urg_bound != 0 && w >= s.urg_bound;
  endfunction

  function axi_req_t sample_req(qos_axi_vif_t v, int d);
    axi_req_t r;
    if (d == QOS_DIR_RD) begin
      r.id    = v.arid;
      r.addr  = v.araddr;
      r.len   = v.arlen;
      r.size  = v.arsize;
      r.burst = v.arburst;
      r.lock  = v.arlock;
      r.cache = v.arcache;
      r.prot  = v.arprot;
      r.qos   = v.arqos;
    end else begin
      r.id    = v.awid;
      r.addr  = v.awaddr;
      r.len   = v.awlen;
      r.size  = v.awsize;
      r.burst = v.awburst;
      r.lock  = v.awlock;
      r.cache = v.awcache;
      r.prot  = v.awprot;
      r.qos   = v.awqos;
    end
    return r;
  endfunction

  static function string dname(int d);
    return (d == QOS_DIR_RD) ? "read" : "write";
  endfunction

  task run();
    forever begin
      @(posedge tif.agent_clk);
      if (tif.agent_rst !== 1'b0) begin
        reset();
        continue;
      end
      step();
    end
  endtask

  protected function void step();
    bit       win;
    qos_cfg_t s_old;
    qos_cfg_t s_new;
    cyc++;
    win = drv.window_open();
    if (win && !was_window) begin
      win_old      = drv.applied;
      win_new      = drv.sets.size() - 1;
      win_new_seen = 1'b0;
      win_multi    = 1'b0;
      n_windows++;
    end
    if (win && drv.sets.size() - 1 != win_new) win_multi = 1'b1;
    if (!win && was_window) begin
      // The snapshots show the commit applied: the bucket was full at the new depth then.
      for (int d = 0; d < 2; d++) tokens[d] = longint'(dir_cfg(drv.applied_set(), d).depth) << 8;
    end
    was_window = win;
    s_old      = win ? drv.sets[win_old] : drv.applied_set();
    s_new      = win ? drv.sets[drv.sets.size()-1] : s_old;
    for (int d = 0; d < 2; d++) begin
      qos_dir_cfg_t c;
      c = dir_cfg(s_old, d);
      // The admission of this cycle is checked against K(t), then K(t+1) is formed.
      dir_step(d, win, s_old, s_new);
      if (!win) begin
        tokens[d] += c.rate;
        if (tokens[d] > (longint'(c.depth) << 8)) tokens[d] = longint'(c.depth) << 8;
        if (c.bucket_en) tokens[d] -= hs_charge[d];
      end
    end
    pass_checks();
  endfunction

  protected function void dir_step(int d, bit win, qos_cfg_t s_old, qos_cfg_t s_new);
    logic     uv;
    logic     ur;
    logic     dv;
    logic     dr;
    axi_req_t ureq;
    axi_req_t dreq;
    uv = (d == QOS_DIR_RD) ? up.arvalid : up.awvalid;
    ur = (d == QOS_DIR_RD) ? up.arready : up.awready;
    dv = (d == QOS_DIR_RD) ? dn.arvalid : dn.awvalid;
    dr = (d == QOS_DIR_RD) ? dn.arready : dn.awready;
    // A new request on up.
    if (uv === 1'b1 && !up_busy[d]) begin
      obs_t o;
      o.req     = sample_req(up, d);
      o.a_cyc   = cyc;
      o.waitc   = 0;
      o.crossed = win;
      up_q[d].push_back(o);
    end
    up_busy[d] = (uv === 1'b1) && (ur !== 1'b1);
    // A new request on dn: its admission.
    if (dv === 1'b1 && !dn_busy[d]) begin
      dreq = sample_req(dn, d);
      if (up_q[d].size() == 0) begin
        tb_error($sformatf("dn %s request %s without a request on up", dname(d), req_str(dreq)),
                 "dn_extra");
      end else begin
        obs_t o;
        o = up_q[d].pop_front();
        admit(d, o, dreq, win, s_old, s_new);
      end
    end
    // Address handshake on dn: outstanding count, bytes, the bucket's charge.
    hs_charge[d] = 0;
    if (dv === 1'b1 && dr === 1'b1) begin
      int unsigned lim;
      dreq = sample_req(dn, d);
      if (d == QOS_DIR_WR && dn.awatop[5] === 1'b1) begin
        if (amo_r_ids.exists(dreq.id))
          tb_error($sformatf("atomic ID %0h reused while outstanding", dreq.id), "amo_id");
        amo_r_ids[dreq.id] = 1'b1;
      end
      outst[d]++;
      if (outst[d] > outst_max[d]) outst_max[d] = outst[d];
      lim = limit(d, win, s_old, s_new);
      if (lim != 0 && outst[d] > lim)
        tb_error($sformatf("%s outstanding count %0d above the limit %0d", dname(d), outst[d], lim),
                 "outst");
      bytes_tot[d] += req_bytes(dreq);
      hs_charge[d] = longint'(req_bytes(dreq)) << 8;
      if (req_bytes(dreq) > hs_big[d]) hs_big[d] = req_bytes(dreq);
    end
    dn_busy[d] = (dv === 1'b1) && (dr !== 1'b1);
    // Held cycles of the request waiting at up (not when dn still holds the previous one).
    if (up_q[d].size() != 0 && !dn_busy[d]) begin
      up_q[d][0].waitc++;
      if (win) up_q[d][0].crossed = 1'b1;
      stall_hi[d]++;
    end
  endfunction

  protected function int unsigned limit(int d, bit win, qos_cfg_t s_old, qos_cfg_t s_new);
    int unsigned a;
    int unsigned b;
    a = dir_cfg(s_old, d).max_outst;
    b = dir_cfg(s_new, d).max_outst;
    if (!win) return a;
    if (a == 0 || b == 0) return 0;
    return (a > b) ? a : b;
  endfunction

  protected function void admit(int d, obs_t o, axi_req_t dreq, bit win, qos_cfg_t s_old,
                                qos_cfg_t s_new);
    axi_req_t           u;
    bit           [3:0] e_old;
    bit           [3:0] e_new;
    bit           [3:0] e_alt;
    int unsigned        w;
    int unsigned        by;
    qos_dir_cfg_t       c;
    int                 set_idx;
    u     = o.req;
    w     = o.waitc;
    by    = req_bytes(u);
    u.qos = dreq.qos;
    if (u !== dreq)
      tb_error($sformatf(
               "dn %s request %s, expected %s (the oldest on up, AxQOS aside)",
               dname(
                   d
               ),
               req_str(
                   dreq
               ),
               req_str(
                   u
               )
               ), "dn_payload");
    adm_bytes[d] += by;
    adm_n[d]++;
    n_adm_total++;
    if (w > wait_max[d]) wait_max[d] = w;
    last_wait[d]    = w;
    last_adm_cyc[d] = cyc;
    e_old           = exp_qos(s_old, d, o.req.qos, w);
    e_new           = exp_qos(s_new, d, o.req.qos, w);
    // A request that waited across a commit: the specification leaves open whether its wait
    // before the new set applied counts toward that set's bound; both outcomes are accepted.
    e_alt           = o.crossed ? exp_qos(s_new, d, o.req.qos, 0) : e_new;
    set_idx         = -1;
    if (!win) begin
      set_idx = drv.applied;
      if (dreq.qos !== e_old && dreq.qos !== e_alt)
        tb_error($sformatf(
                 "dn %s AxQOS %0d, expected %0d (initiator %0d, wait %0d, set %0d)",
                 dname(
                     d
                 ),
                 dreq.qos,
                 e_old,
                 o.req.qos,
                 w,
                 drv.applied
                 ), "qos");
      if (e_alt != e_old) urg_ambig = 1'b1;
      else if (escalates(s_old, w)) urg_exp++;
      if (!o.crossed && s_old.urg_bound != 0 && w == s_old.urg_bound) n_at_bound++;
      if (!o.crossed && s_old.urg_bound != 0 && w + 1 == s_old.urg_bound) n_below_bound++;
      c = dir_cfg(s_old, d);
      if (c.bucket_en) begin
        longint need;
        need = longint'((by < c.depth) ? by : c.depth) << 8;
        if (tokens[d] < need)
          tb_error($sformatf(
                   "%s of %0d bytes admitted with at most %0.2f tokens (depth %0d)",
                   dname(
                       d
                   ),
                   by,
                   real'(tokens[d]) / 256.0,
                   c.depth
                   ), "bucket");
      end
      if (s_old == '0 && w != 0)
        tb_error($sformatf("disabled regulator held a %s request %0d cycles", dname(d), w),
                 "disabled_wait");
      if (s_old != '0 && prompt[d] && w > 1)
        tb_error($sformatf("enabled regulator held an admissible %s request %0d cycles", dname(d), w
                 ), "enabled_wait");
    end else begin
      if (escalates(s_old, w) || escalates(s_new, w)) urg_ambig = 1'b1;
      if (win_multi) begin
        // several commits in flight: no set is known
      end else if (dreq.qos !== e_old && dreq.qos !== e_new && dreq.qos !== e_alt) begin
        tb_error($sformatf(
                 {
                   "dn %s AxQOS %0d matches neither set (old %0d, new %0d, wait %0d; ",
                   "sets %0d and %0d: urg_bound %0d / %0d, urg_qos %0d / %0d)"
                 },
                 dname(
                     d
                 ),
                 dreq.qos,
                 e_old,
                 e_new,
                 w,
                 win_old,
                 win_new,
                 s_old.urg_bound,
                 s_new.urg_bound,
                 s_old.urg_qos,
                 s_new.urg_qos
                 ), "qos_window");
      end else if (dreq.qos === e_old && dreq.qos !== e_new && dreq.qos !== e_alt) begin
        n_win_old++;
        set_idx = win_old;
        if (win_new_seen)
          tb_error($sformatf(
                   "dn %s admitted under the old set after one under the new set", dname(d)),
                   "commit_order");
      end else if (dreq.qos !== e_old) begin
        n_win_new++;
        set_idx = win_new;
        if (!win_new_seen) begin
          win_new_seen = 1'b1;
          foreach (wr_open_q[i]) begin
            if (wr_open_q[i] >= 0 && wr_open_q[i] < win_new)
              tb_error({
                       "first request under the new set before the WLAST of a write ",
                       "admitted under the old set"
                       }, "quiet_point");
          end
        end
      end
    end
    if (d == QOS_DIR_WR) wr_open_q.push_back(set_idx);
    // An enabled set may add one cycle before the admission that is not a held cycle.
    if (!win && s_old == '0) stall_lo[d] += w;
    else stall_lo[d] += (w == 0) ? 0 : w - 1;
  endfunction

  // W, R and B pass unchanged in the same cycle; the response ends of outstanding transactions.
  protected function void pass_checks();
    logic [DATA_W_MAX-1:0] m;
    m = (data_w >= DATA_W_MAX) ? '1 : (DATA_W_MAX'(1) << data_w) - 1;
    if (dn.wvalid !== up.wvalid || up.wready !== dn.wready ||
        (up.wvalid === 1'b1 && ((dn.wdata & m) !== (up.wdata & m) ||
         dn.wlast !== up.wlast || dn.wstrb !== (up.wstrb & STRB_W_MAX'(m)))))
      tb_error($sformatf(
               "W not passed through in the cycle: up v%b r%b last %b, dn v%b r%b last %b",
               up.wvalid,
               up.wready,
               up.wlast,
               dn.wvalid,
               dn.wready,
               dn.wlast
               ), "w_pass");
    if (up.rvalid !== dn.rvalid || dn.rready !== up.rready ||
        (dn.rvalid === 1'b1 && ((up.rdata & m) !== (dn.rdata & m) || up.rid !== dn.rid ||
         up.rresp !== dn.rresp || up.rlast !== dn.rlast)))
      tb_error($sformatf(
               "R not passed through in the cycle: dn v%b r%b, up v%b r%b",
               dn.rvalid,
               dn.rready,
               up.rvalid,
               up.rready
               ), "r_pass");
    if (up.bvalid !== dn.bvalid || dn.bready !== up.bready ||
        (dn.bvalid === 1'b1 && (up.bid !== dn.bid || up.bresp !== dn.bresp)))
      tb_error($sformatf(
               "B not passed through in the cycle: dn v%b r%b, up v%b r%b",
               dn.bvalid,
               dn.bready,
               up.bvalid,
               up.bready
               ), "b_pass");
    if (up.wvalid === 1'b1 && up.wready === 1'b1 && up.wlast === 1'b1) begin
      if (wr_open_q.size() == 0)
        tb_error("WLAST on up for a write not admitted on dn", "wlast_extra");
      else void'(wr_open_q.pop_front());
    end
    if (up.rvalid === 1'b1 && up.rready === 1'b1 && up.rlast === 1'b1) begin
      if (amo_r_ids.exists(up.rid)) begin
        amo_r_ids.delete(up.rid);
        n_amo_r++;
      end else end_txn(QOS_DIR_RD);
    end
    if (up.bvalid === 1'b1 && up.bready === 1'b1) end_txn(QOS_DIR_WR);
  endfunction

  protected function void end_txn(int d);
    if (outst[d] == 0)
      tb_error($sformatf("%s response end with none outstanding", dname(d)), "outst_neg");
    else outst[d]--;
  endfunction

  function int unsigned in_flight();
    return outst[0] + outst[1] + up_q[0].size() + up_q[1].size() + wr_open_q.size() +
        amo_r_ids.size();
  endfunction

  // Counters of the latest snapshot against the model; only with traffic stopped and the
  // snapshots refreshed since.
  function void check_counters(string ctx, bit stall_exact = 1'b0);
    qos_snap_t       s;
    longint          b_lo;
    longint          b_hi;
    longint          s_lo;
    longint          s_hi;
    longint          got;
    bit        [3:0] sat_lo;
    bit        [3:0] sat_hi;
    s = drv.snap;
    if (!drv.snap_seen) begin
      tb_error({ctx, ": no snapshot received"});
      return;
    end
    for (int d = 0; d < 2; d++) begin
      b_lo = bytes_tot[d] - clr_hi_bytes[d];
      b_hi = bytes_tot[d] - clr_lo_bytes[d];
      s_lo = stall_lo[d] - clr_hi_stall[d];
      s_hi = stall_hi[d] - clr_lo_stall[d];
      if (s_lo < 0) s_lo = 0;
      sat_lo[d]   = b_lo >= CNT_MAX;
      sat_hi[d]   = b_hi >= CNT_MAX;
      sat_lo[d+2] = s_lo >= CNT_MAX;
      sat_hi[d+2] = s_hi >= CNT_MAX;
      if (b_lo > CNT_MAX) b_lo = CNT_MAX;
      if (b_hi > CNT_MAX) b_hi = CNT_MAX;
      if (s_hi > CNT_MAX) s_hi = CNT_MAX;
      if (s_lo > CNT_MAX) s_lo = CNT_MAX;
      got = (d == QOS_DIR_RD) ? s.cnt.rd_bytes : s.cnt.wr_bytes;
      if (got < b_lo || got > b_hi)
        tb_error($sformatf(
                 "%s: %s bytes counter %0d, expected %0d..%0d", ctx, dname(d), got, b_lo, b_hi),
                 "cnt_bytes");
      got = (d == QOS_DIR_RD) ? s.cnt.rd_stall : s.cnt.wr_stall;
      if (got < s_lo || got > s_hi)
        tb_error($sformatf(
                 "%s: %s stall counter %0d, expected %0d..%0d", ctx, dname(d), got, s_lo, s_hi),
                 "cnt_stall");
    end
    for (int i = 0; i < 4; i++) begin
      if (s.sat[i] && !sat_hi[i] || !s.sat[i] && sat_lo[i])
        tb_error($sformatf(
                 "%s: saturation flag %0d is %0d, counter values give %0d..%0d",
                 ctx,
                 i,
                 s.sat[i],
                 sat_lo[i],
                 sat_hi[i]
                 ), "cnt_sat");
    end
    if (!urg_ambig && 8'(urg_exp) != s.urg_events)
      tb_error($sformatf(
               "%s: urg_events %0d, expected %0d escalations (mod 256)", ctx, s.urg_events, urg_exp
               ), "cnt_urg");
    if (s.commit_epoch != 4'(drv.n_commits))
      tb_error(
          $sformatf(
          "%s: commit_epoch %0d, expected %0d commits (mod 16)", ctx, s.commit_epoch, drv.n_commits
          ), "cnt_epoch");
    if (s.clear_epoch != 4'(drv.n_clears))
      tb_error($sformatf(
               "%s: clear_epoch %0d, expected %0d clears (mod 16)", ctx, s.clear_epoch, drv.n_clears
               ), "cnt_clear");
  endfunction
endclass
