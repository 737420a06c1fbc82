// tgt_ni_rsp_lane_model: the target NI document's response lanes as a cycle model, independent
// of the design. Inputs: the R and B handshakes at the AXI port, the flits on net_out and the
// credits returned to it. Per NI cycle it applies the document's rules: beat steering (own open
// lane with room, else an idle lane, not last_vc first, else wait), closings (RLAST; hold time:
// RSP_HOLD_MAX cycles open, header sent, only the held beat, no beat entering; a new ARID or a
// waiting B with both lanes open closes the older lane), the flit a lane may send (header, a
// body beat that is not the held one, the tail when closing), the B's VC (no read packet on the
// link, with a credit, not last_vc first) and last_vc. So it decides for every beat its lane
// (VC) and whether it starts a packet, and checks every response flit: VC, kind, read and beat,
// beat offset. The link's timing is an input (which flit went in which cycle); the output
// arbitration's stage 1 is checked against the document (the lanes alternate). Timing taken from
// the document: the R and B skid buffers add one cycle (common cells, bsn_skid_buf), the B
// register one more (B handshake to its flit on net_out: 3 cycles), a flit on net_out was
// selected in the cycle before. Where the document leaves the order open (a B sent and a lane
// opened in the same cycle set last_vc) the next choice between two idle lanes is bound by the
// first flit of the opened lane. A new packet on the other VC than the rules give is reported
// and then followed; after any other flit against the rules the model stops deciding (the beats
// in flight count as undecided) and starts again once nothing is in flight.
class tgt_ni_rsp_lane_model;
  typedef struct {
    int          arid;
    int          req;
    int unsigned k;
    bit          last;
    int unsigned qos;
    longint      t;
  } beat_t;
  typedef enum {
    OBS_HEAD,
    OBS_BODY,
    OBS_TAIL,
    OBS_B
  } obs_e;
  typedef struct {
    obs_e        kind;
    int          lane;
    int          req;
    int unsigned beat;
  } obs_t;
  typedef enum {
    L_IDLE,
    L_OPEN,
    L_CLOSING
  } lane_st_e;
  typedef enum {
    F_NONE,
    F_HEAD,
    F_BODY,
    F_TAIL
  } flit_e;

  int unsigned hold_max;
  int unsigned lane_beats;
  int unsigned vc_depth;
  int unsigned hi_burst;
  bit dbg;  // trace the NI cycles dbg_from to dbg_to
  longint dbg_from;
  longint dbg_to;

  // Inputs not yet used, by the cycle they belong to
  beat_t skid[$];  // R beats handshaken, not yet in a lane
  longint b_hs_t[$];  // B handshakes not yet in the B register
  obs_t obs[longint];  // flit on net_out by its link cycle
  int crd_arr[longint];  // credits arriving, bit per lane
  // Lanes (lane 0: VC 2, lane 1: VC 3)
  lane_st_e st[2];
  int id[2];
  int req[2];
  int unsigned qos[2];
  bit hdr_sent[2];
  int unsigned ofs[2];
  beat_t buff[2][$];
  int unsigned hold[2];
  longint t_open[2];
  bit close_nx[2];
  string close_why[2];
  int last_vc;  // lane of the last new packet
  bit last_vc_known;
  // A lane opened with both lanes idle, its header not yet on the link (unconf): the design's
  // VC for it is seen with its header. free: last_vc was unknown, so either VC is right.
  bit unconf[2];
  bit free_vc[2];
  string open_note[2];  // the rule's inputs when it opened
  string wc_pend;  // a work-conservation finding held until the unconfirmed VCs are seen
  longint t_open_last[2];  // the lane's last packet: cycle opened, header sent, its read
  longint t_hdr_last[2];
  int req_last[2];
  bit last_is_lane;  // the last new packet was a lane opening (not a B)
  int unsigned crd[2];
  bit breg;  // B register full
  // Output arbitration, stage 1: flits of the other lane sent while the lane's flit could go
  // (in a row), and the lane sent in the last cycle both lanes could go (alt_known: since the
  // model last started).
  int unsigned wait_lane[2];
  int alt_last;
  bit alt_known;
  // Resynchronisation after a flit against the rules
  bit lost;
  int unsigned obs_open[2];
  longint n_hs;
  longint n_obs_beats;
  longint n_b_hs;
  longint n_b_obs;
  // Results
  int unsigned n_beats;  // beats handshaken
  int unsigned n_new;  // beats the model decided to start a packet
  int unsigned n_cont;  // beats the model decided to continue one
  int unsigned n_either;  // beats the model did not decide
  int unsigned n_close_last;
  int unsigned n_close_hold;
  int unsigned n_close3;  // closings for a new ARID or a B, both lanes open
  int unsigned n_close3_b;  // of them for a B
  int unsigned n_err;
  int unsigned n_arb_checked;  // cycles in which both lanes could send and an R flit went
  int unsigned n_vc_order;  // choices between two idle lanes after headers left out of order
  int unsigned n_vc_err;  // new packets on another VC than the rules give
  string msgs[$];  // findings
  string notes[$];

  function new(int unsigned hold_max, int unsigned lane_beats, int unsigned vc_depth,
               int unsigned hi_burst);
    this.hold_max   = hold_max;
    this.lane_beats = lane_beats;
    this.vc_depth   = vc_depth;
    this.hi_burst   = hi_burst;
    dbg             = 1'b0;
    dbg_from        = 0;
    dbg_to          = 0;
    n_beats         = 0;
    n_new           = 0;
    n_cont          = 0;
    n_either        = 0;
    n_close_last    = 0;
    n_close_hold    = 0;
    n_close3        = 0;
    n_close3_b      = 0;
    n_err           = 0;
    n_arb_checked   = 0;
    n_vc_order      = 0;
    n_vc_err        = 0;
    reset();
  endfunction

  protected function void idle_lanes();
    for (int l = 0; l < 2; l++) begin
      st[l]        = L_IDLE;
      id[l]        = -1;
      req[l]       = -1;
      hdr_sent[l]  = 1'b0;
      hold[l]      = 0;
      close_nx[l]  = 1'b0;
      wait_lane[l] = 0;
      buff[l].delete();
    end
    skid.delete();
    b_hs_t.delete();
    breg = 1'b0;
    for (int l = 0; l < 2; l++) begin
      unconf[l]      = 1'b0;
      free_vc[l]     = 1'b0;
      t_open_last[l] = -1;
      t_hdr_last[l]  = -1;
      req_last[l]    = -1;
    end
    wc_pend      = "";
    last_is_lane = 1'b0;
    alt_last     = 0;
    alt_known    = 1'b0;
  endfunction

  // Reset of the NI: lanes idle, last_vc = VC 2, credits VC_DEPTH.
  function void reset();
    idle_lanes();
    obs.delete();
    crd_arr.delete();
    last_vc       = 0;
    last_vc_known = 1'b1;
    lost          = 1'b0;
    n_hs          = 0;
    n_obs_beats   = 0;
    n_b_hs        = 0;
    n_b_obs       = 0;
    for (int l = 0; l < 2; l++) begin
      crd[l]      = vc_depth;
      obs_open[l] = 0;
    end
  endfunction

  // ---- inputs, each with the cycle it was seen in ----
  function void r_hs(longint t, int arid, int rq, int unsigned k, bit last, int unsigned q);
    beat_t b;
    b.arid = arid;
    b.req  = rq;
    b.k    = k;
    b.last = last;
    b.qos  = q;
    b.t    = t;
    skid.push_back(b);
    n_hs++;
    n_beats++;
    if (lost) n_either++;
  endfunction

  function void b_hs(longint t);
    b_hs_t.push_back(t);
    n_b_hs++;
  endfunction

  // A response flit on net_out in cycle t on VC vc: a read head (rq, beat = its beat_ofs), a
  // body or tail beat (rq, beat index), or a B.
  function void link(longint t, int vc, obs_e kind, int rq, int unsigned beat);
    obs_t o;
    o.kind = kind;
    o.lane = vc - 2;
    o.req  = rq;
    o.beat = beat;
    obs[t] = o;
    if (kind == OBS_B) n_b_obs++;
    if (kind == OBS_HEAD) obs_open[o.lane] = 1;
    if (kind == OBS_BODY || kind == OBS_TAIL) n_obs_beats++;
    if (kind == OBS_TAIL) obs_open[o.lane] = 0;
  endfunction

  function void credit(longint t, int vc);
    if (!crd_arr.exists(t)) crd_arr[t] = 0;
    crd_arr[t] |= 1 << (vc - 2);
  endfunction

  // ---- queries for the stimulus ----
  function bit is_open(int arid);
    if (lost) return 1'b0;
    for (int l = 0; l < 2; l++) if (st[l] == L_OPEN && id[l] == arid) return 1'b1;
    return 1'b0;
  endfunction

  // Both lanes open with their headers on the link, no closing decided, the hold counts at most
  // max_hold, and every beat waiting at the skid one of the open lanes' non-RLAST beats: a B
  // handed over now finds the same state when it reaches the B register.
  function bit b_window_ok(int unsigned max_hold);
    if (lost || unconf[0] || unconf[1] || breg || b_hs_t.size() != 0) return 1'b0;
    for (int l = 0; l < 2; l++) begin
      if (st[l] != L_OPEN || !hdr_sent[l] || close_nx[l] || hold[l] > max_hold) return 1'b0;
    end
    foreach (skid[i]) if (skid[i].last || !is_open(skid[i].arid)) return 1'b0;
    return 1'b1;
  endfunction

  // ARID of the lane that a B closes when both lanes are open (the older), else -1.
  function int older_open_id();
    return both_open() ? id[older()] : -1;
  endfunction

  function bit both_open();
    return !lost && st[0] == L_OPEN && st[1] == L_OPEN;
  endfunction

  // ---- the cycle model ----
  protected function string lane_str(int l);
    return $sformatf(
        "lane %0d (VC %0d) %s ARID %0d read %0d, header %0s, %0d beats buffered",
        l,
        l + 2,
        st[l].name(),
        id[l],
        req[l],
        hdr_sent[l] ? "sent" : "not sent",
        buff[l].size()
    );
  endfunction

  // A finding; with lose the model's lanes no longer follow the design's (a flit of a lane
  // other than the rules give), and it stops deciding until nothing is in flight.
  protected function void err(longint x, string m, bit lose = 1'b1);
    n_err++;
    msgs.push_back($sformatf("lane model, NI cycle %0d: %s", x, m));
    if (lose && !lost) begin
      lost = 1'b1;
      n_either += skid.size();
    end
  endfunction

  protected function int older();
    return (t_open[0] < t_open[1]) ? 0 : 1;
  endfunction

  protected function void swap_lanes();
    lane_st_e    s;
    int          i;
    int unsigned u;
    bit          b;
    longint      t;
    string       w;
    beat_t       q [$];
    s              = st[0];
    st[0]          = st[1];
    st[1]          = s;
    i              = id[0];
    id[0]          = id[1];
    id[1]          = i;
    i              = req[0];
    req[0]         = req[1];
    req[1]         = i;
    u              = qos[0];
    qos[0]         = qos[1];
    qos[1]         = u;
    b              = hdr_sent[0];
    hdr_sent[0]    = hdr_sent[1];
    hdr_sent[1]    = b;
    u              = ofs[0];
    ofs[0]         = ofs[1];
    ofs[1]         = u;
    q              = buff[0];
    buff[0]        = buff[1];
    buff[1]        = q;
    u              = hold[0];
    hold[0]        = hold[1];
    hold[1]        = u;
    t              = t_open[0];
    t_open[0]      = t_open[1];
    t_open[1]      = t;
    b              = close_nx[0];
    close_nx[0]    = close_nx[1];
    close_nx[1]    = b;
    w              = close_why[0];
    close_why[0]   = close_why[1];
    close_why[1]   = w;
    b              = unconf[0];
    unconf[0]      = unconf[1];
    unconf[1]      = b;
    b              = free_vc[0];
    free_vc[0]     = free_vc[1];
    free_vc[1]     = b;
    w              = open_note[0];
    open_note[0]   = open_note[1];
    open_note[1]   = w;
    t              = t_open_last[0];
    t_open_last[0] = t_open_last[1];
    t_open_last[1] = t;
    t              = t_hdr_last[0];
    t_hdr_last[0]  = t_hdr_last[1];
    t_hdr_last[1]  = t;
    i              = req_last[0];
    req_last[0]    = req_last[1];
    req_last[1]    = i;
    last_vc        = 1 - last_vc;
  endfunction

  // NI cycle x: every input of cycles up to x + 1 must have been given.
  function void step(longint x);
    obs_t        o;
    bit          have_o;
    int          arr;
    int unsigned occ            [2];
    bit          hdr0           [2];
    bit          enter          [2];
    flit_e       fl             [2];
    bit          can_crd        [2];
    bit          go             [2];
    bit          elig           [2];
    bit          breg0;
    int          last_vc0;
    bit          last_vc_known0;
    bit          opened;
    int          sent_l;
    int          l;
    beat_t       b;
    have_o = obs.exists(x + 1);
    if (have_o) begin
      o = obs[x+1];
      obs.delete(x + 1);
    end
    arr = crd_arr.exists(x) ? crd_arr[x] : 0;
    crd_arr.delete(x);
    for (int j = 0; j < 2; j++) can_crd[j] = crd[j] != 0 || arr[j];
    // Credits move by the credit returned less the flit sent.
    for (int j = 0; j < 2; j++) begin
      crd[j] += arr[j];
      // A flit without a credit is the response checker's error; the count stays at zero.
      if (have_o && o.lane == j && crd[j] != 0) crd[j]--;
    end
    if (lost) begin
      // Start again once every beat taken has been seen, no packet is open on the link and
      // every B has gone; last_vc is then unknown.
      if (n_hs == n_obs_beats && obs_open[0] == 0 && obs_open[1] == 0 && n_b_hs == n_b_obs) begin
        idle_lanes();
        lost          = 1'b0;
        last_vc_known = 1'b0;
        notes.push_back($sformatf("lane model, NI cycle %0d: nothing in flight, restarts", x));
      end
      return;
    end
    // 1. Closings decided in the cycle before.
    for (int j = 0; j < 2; j++) begin
      if (close_nx[j] && st[j] == L_OPEN) st[j] = L_CLOSING;
      close_nx[j] = 1'b0;
      occ[j]      = buff[j].size();
      hdr0[j]     = hdr_sent[j];
      enter[j]    = 1'b0;
    end
    breg0          = breg;
    last_vc0       = last_vc;
    last_vc_known0 = last_vc_known;
    opened         = 1'b0;
    // 2. Beat steering: the beat at the R skid output (taken one cycle before or earlier).
    if (skid.size() != 0 && skid[0].t < x) begin
      b = skid[0];
      l = -1;
      for (int j = 0; j < 2; j++) if (st[j] == L_OPEN && id[j] == b.arid) l = j;
      if (l >= 0) begin
        if (occ[l] >= lane_beats) l = -1;  // its lane is full: the beat waits
      end else begin
        if (st[1-last_vc] == L_IDLE) l = 1 - last_vc;
        else if (st[last_vc] == L_IDLE) l = last_vc;
        if (l < 0 && st[0] == L_OPEN && st[1] == L_OPEN && !close_nx[older()]) begin
          close_nx[older()]  = 1'b1;
          close_why[older()] = $sformatf("ARID %0d needs the VC (closing 3)", b.arid);
          n_close3++;
        end
        if (l >= 0) begin
          if (st[1-l] == L_IDLE) begin
            unconf[l] = 1'b1;
            free_vc[l] = !last_vc_known;
            open_note[l] = $sformatf(
                "both lanes idle in NI cycle %0d, last_vc VC %0d (%s)",
                x,
                last_vc + 2,
                last_is_lane ? $sformatf(
                    "last lane opened: lane %0d, read %0d, NI cycle %0d, header sent %0d; %s",
                    last_vc,
                    req_last[last_vc],
                    t_open_last[last_vc],
                    t_hdr_last[last_vc],
                    $sformatf(
                        "lane %0d: read %0d opened %0d, header sent %0d",
                        1 - last_vc,
                        req_last[1-last_vc],
                        t_open_last[1-last_vc],
                        t_hdr_last[1-last_vc]
                    )
                ) : "the last new packet was a B"
            );
            if (last_vc_known && last_is_lane && t_open_last[1-last_vc] < t_open_last[last_vc] &&
                t_hdr_last[1-last_vc] > t_hdr_last[last_vc])
              n_vc_order++;
          end
          t_open_last[l] = x;
          req_last[l]    = b.req;
          last_is_lane   = 1'b1;
          st[l]          = L_OPEN;
          id[l]          = b.arid;
          req[l]         = b.req;
          qos[l]         = b.qos;
          hdr_sent[l]    = 1'b0;
          hdr0[l]        = 1'b0;
          ofs[l]         = b.k;
          hold[l]        = 0;
          t_open[l]      = x;
          close_why[l]   = "";
          last_vc        = l;
          last_vc_known  = 1'b1;
          opened         = 1'b1;
          n_new++;
        end else begin
          l = -1;
        end
      end
      if (l >= 0) begin
        void'(skid.pop_front());
        buff[l].push_back(b);
        enter[l] = 1'b1;
        if (!opened) n_cont++;
        if (unconf[l] && free_vc[l]) n_either++;
        if (dbg && x >= dbg_from && x <= dbg_to)
          $display(
              "lane model %0d: read %0d beat %0d (ARID %0d) %s lane %0d",
              x,
              b.req,
              b.k,
              b.arid,
              opened ? "opens" : "enters",
              l
          );
        // RLAST: the lane closes as the beat enters.
        if (b.last) begin
          st[l]        = L_CLOSING;
          close_why[l] = "its RLAST beat entered (closing 1)";
          n_close_last++;
        end
      end
    end
    // 3. What each lane may send in this cycle, the B's VCs, and the flit that went.
    for (int j = 0; j < 2; j++) begin
      fl[j] = F_NONE;
      if (st[j] != L_IDLE) begin
        if (!hdr0[j]) fl[j] = F_HEAD;
        else if (occ[j] >= 2 || (occ[j] == 1 && enter[j])) fl[j] = F_BODY;
        else if (occ[j] == 1 && st[j] == L_CLOSING) fl[j] = F_TAIL;
      end
      go[j]   = fl[j] != F_NONE && can_crd[j];
      elig[j] = can_crd[j] && (st[j] == L_IDLE || !hdr0[j]);
    end
    // A header on the VC of the other lane while neither lane has sent anything since a lane
    // opened with both lanes idle (unconf): the design put that packet, and a packet opened after
    // it in the other lane, on the other VCs. Reported unless last_vc was unknown; the model
    // then follows the design's VCs.
    if (have_o && o.kind == OBS_HEAD) begin
      int v;
      int w;
      int c;
      bit cand;
      v = o.lane;
      w = 1 - v;
      cand = !(fl[v] == F_HEAD && req[v] == o.req && ofs[v] == o.beat) && st[w] != L_IDLE &&
          !hdr0[w] && req[w] == o.req && ofs[w] == o.beat;
      if (st[v] == L_IDLE) cand = cand && unconf[w];
      else cand = cand && !hdr0[v] && (unconf[v] || unconf[w]);
      c = unconf[w] ? w : v;
      if (cand) begin
        bit          tb;
        int unsigned tu;
        flit_e       tf;
        if (!free_vc[c]) begin
          err(x, $sformatf(
              "new packet of read %0d (beat_ofs %0d) on VC %0d, the lane rules give VC %0d: %s%s",
              req[c],
              ofs[c],
              3 - c,
              c + 2,
              open_note[c],
              $sformatf(
                  "; seen: the header of read %0d on VC %0d", o.req, v + 2
              )
              ), 1'b0);
          n_vc_err++;
        end
        wc_pend = "";
        swap_lanes();
        tb       = enter[0];
        enter[0] = enter[1];
        enter[1] = tb;
        tb       = hdr0[0];
        hdr0[0]  = hdr0[1];
        hdr0[1]  = tb;
        tu       = occ[0];
        occ[0]   = occ[1];
        occ[1]   = tu;
        tf       = fl[0];
        fl[0]    = fl[1];
        fl[1]    = tf;
        for (int j = 0; j < 2; j++) begin
          go[j]   = fl[j] != F_NONE && can_crd[j];
          elig[j] = can_crd[j] && (st[j] == L_IDLE || !hdr0[j]);
        end
      end
    end
    if (dbg && x >= dbg_from && x <= dbg_to) begin
      $display("lane model %0d: may send %s/%s go %0d%0d crd %0d%0d B %0d, sent %s; %s; %s", x,
               fl[0].name(), fl[1].name(), go[0], go[1], crd[0], crd[1], breg0, have_o ? $sformatf
               ("%s VC %0d read %0d beat %0d", o.kind.name(), o.lane + 2, o.req, o.beat) : "none",
               lane_str(0), lane_str(1));
    end
    sent_l = -1;
    if (have_o && o.kind == OBS_B) begin
      if (!breg0) begin
        err(x, $sformatf("B flit on VC %0d with no B in the B register", o.lane + 2), 1'b0);
      end else if (!elig[o.lane]) begin
        err(x, $sformatf(
            "B flit on VC %0d, which carries a read packet: %s", o.lane + 2, lane_str(o.lane)),
            1'b0);
      end else if (!unconf[0] && !unconf[1] && last_vc_known0 && o.lane == last_vc0 &&
                   elig[1-last_vc0]) begin
        err(x, $sformatf(
            "B flit on last_vc (VC %0d) while VC %0d could take it", o.lane + 2, 3 - o.lane), 1'b0);
      end
      breg = 1'b0;
      if (opened && last_vc != o.lane) last_vc_known = 1'b0;
      else begin
        last_vc      = o.lane;
        last_is_lane = 1'b0;
      end
    end else if (have_o) begin
      l      = o.lane;
      sent_l = l;
      case (fl[l])
        F_HEAD: begin
          if (o.kind != OBS_HEAD || o.req != req[l] || o.beat != ofs[l]) begin
            err(x, $sformatf(
                "%s flit of read %0d beat %0d on VC %0d where the lane rules send the header %s",
                o.kind.name(),
                o.req,
                o.beat,
                l + 2,
                $sformatf(
                    "of read %0d, beat_ofs %0d (%s)", req[l], ofs[l], lane_str(l)
                )
                ));
          end
          hdr_sent[l]   = 1'b1;
          t_hdr_last[l] = x;
          // The VCs are confirmed (the lanes opened after a choice are tied to it).
          if (wc_pend != "") err(x, wc_pend, 1'b0);
          unconf[0] = 1'b0;
          unconf[1] = 1'b0;
          wc_pend   = "";
        end
        F_BODY, F_TAIL: begin
          obs_e k;
          k = (fl[l] == F_TAIL) ? OBS_TAIL : OBS_BODY;
          if (o.kind != k || o.req != buff[l][0].req || o.beat != buff[l][0].k) begin
            err(x, $sformatf(
                "%s flit of read %0d beat %0d on VC %0d where the lane rules send %s of read %0d%s",
                o.kind.name(),
                o.req,
                o.beat,
                l + 2,
                k.name(),
                buff[l][0].req,
                $sformatf(
                    " beat %0d (%s%s)",
                    buff[l][0].k,
                    lane_str(
                        l
                    ),
                    (close_why[l] != "") ? {", closed: ", close_why[l]} : ""
                )
                ));
          end
          void'(buff[l].pop_front());
          if (fl[l] == F_TAIL) st[l] = L_IDLE;
        end
        default: begin
          err(x, $sformatf(
              "%s flit of read %0d beat %0d on VC %0d where the lane has nothing to send (%s%s)",
              o.kind.name(),
              o.req,
              o.beat,
              l + 2,
              lane_str(
                  l
              ),
              (buff[l].size() == 1 && st[l] == L_OPEN) ? ": the beat is held, the lane open" : ""
              ));
        end
      endcase
    end else if (go[0] || go[1] || (breg0 && (elig[0] || elig[1]))) begin
      string m;
      m = $sformatf(
          "no flit sent while one could go: %s; %s; B register %0s",
          lane_str(
              0
          ),
          lane_str(
              1
          ),
          breg0 ? "full" : "empty"
      );
      // Only headers could go, one of them on a VC not yet confirmed: held until the VCs are
      // seen (on the other VCs the VC choice is the finding).
      if ((unconf[0] || unconf[1]) && (!go[0] || !hdr0[0]) && (!go[1] || !hdr0[1]) &&
          !(breg0 && (elig[0] || elig[1]))) begin
        if (wc_pend == "") wc_pend = $sformatf("%s (from NI cycle %0d)", m, x);
      end else begin
        err(x, m, 1'b0);
      end
    end
    if (lost) return;
    // Output arbitration, stage 1: the lanes alternate whatever the QoS levels of their packets.
    // The alternation register changes whenever both lanes can go and an R flit is sent, so in
    // two such cycles in a row the other lane goes; a lane's flit that can go is passed by at
    // most one flit of the other lane (a flit that can go keeps that state until it is sent,
    // unless its VC runs out of credits).
    for (int j = 0; j < 2; j++) begin
      if (!go[j] || sent_l == j) wait_lane[j] = 0;
    end
    if (sent_l >= 0 && go[0] && go[1]) begin
      int w;
      w = 1 - sent_l;
      n_arb_checked++;
      wait_lane[w]++;
      if (wait_lane[w] > 1) begin
        err(x, $sformatf(
            "lane %0d (QoS %0d) passed %0d times in a row by lane %0d (QoS %0d)%s",
            w,
            qos[w],
            wait_lane[w],
            sent_l,
            qos[sent_l],
            " while it could go: stage 1 lets at most one flit of the other lane pass"
            ), 1'b0);
      end else if (alt_known && sent_l == alt_last) begin
        err(x, $sformatf(
            "lane %0d (QoS %0d) sent again with lane %0d (QoS %0d) able to go, %s",
            sent_l,
            qos[sent_l],
            w,
            qos[w],
            "as in the last cycle both lanes could go: stage 1 alternates"
            ), 1'b0);
      end
      alt_last  = sent_l;
      alt_known = 1'b1;
    end
    if (lost) return;
    // 4. A B waiting while both lanes are open with their headers on the link closes the older.
    if (breg0 && st[0] == L_OPEN && hdr0[0] && st[1] == L_OPEN && hdr0[1] && !close_nx[older()])
    begin
      close_nx[older()]  = 1'b1;
      close_why[older()] = "a B needs the VC (closing 3)";
      n_close3++;
      n_close3_b++;
    end
    // 5. Hold time.
    for (int j = 0; j < 2; j++) begin
      if (st[j] == L_OPEN && hdr0[j] && occ[j] == 1 && !enter[j]) begin
        hold[j]++;
        if (hold[j] >= hold_max && !close_nx[j]) begin
          close_nx[j]  = 1'b1;
          close_why[j] = $sformatf("hold time of %0d cycles ran out (closing 2)", hold_max);
          n_close_hold++;
        end
      end else begin
        hold[j] = 0;
      end
    end
    // 6. The B register takes the next B from its skid buffer when it is empty.
    if (!breg0 && b_hs_t.size() != 0 && b_hs_t[0] < x) begin
      void'(b_hs_t.pop_front());
      breg = 1'b1;
    end
  endfunction

endclass
