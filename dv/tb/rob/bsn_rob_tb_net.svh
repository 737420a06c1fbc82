// bsn_rob_tb_net: the response network as the reorder buffer sees it. For every allocated slot
// that is not a local DECERR it creates the responses: a write response as one HEAD_TAIL flit
// with a random code (a part with bcnt > 1: bcnt such flits, each with its own code, each
// released on its own delay); a read response as one or several packets cut at random beats, each with
// its beat_ofs, random data and RRESP per beat. Each packet gets its own release delay, so the
// packets of one slot and of different slots arrive in random order. A packet takes VC 2 or 3
// (whichever is idle) and the flits of the two VCs interleave; idle gaps are random. The ingress
// never backpressures, so no credit limit is applied; instead every flit must give exactly one
// credit on its VC in the next cycle, and no credit may come without a flit.
class bsn_rob_tb_net;
  bsn_rob_tb_cfg cfg;
  bsn_rob_tb_port_base port;
  bsn_rob_tb_pkt pool[$];  // packets not started, in creation order
  bsn_rob_tb_pkt cur[RSP_VC_NUM];  // packet in progress per VC
  int unsigned cur_flit[RSP_VC_NUM];
  int unsigned seq = 0;
  int unsigned last_vc = 0;
  bit enable = 1'b1;  // 0: send nothing (tests)
  // Flit driven for the next cycle, and the link of the cycle before the observed one
  bit drv_valid = 1'b0;
  bsn_rob_tb_pkt drv_pkt;
  int unsigned drv_flit;
  bit prev_valid = 1'b0;
  vc_t prev_vc;
  bit prev_rst = 1'b1;
  // Statistics
  longint flits = 0;
  longint credits = 0;
  longint first_flit_cycle = -1;
  longint last_flit_cycle = -1;
  longint vc_flits[RSP_VC_NUM];
  longint pkts_multi = 0;  // read slots answered by more than one packet
  longint vc_interleaved = 0;  // flits sent while a packet of the other VC was in progress

  function new(bsn_rob_tb_cfg cfg, bsn_rob_tb_port_base port);
    this.cfg  = cfg;
    this.port = port;
  endfunction

  function void flush();
    pool.delete();
    foreach (cur[i]) cur[i] = null;
    drv_valid  = 1'b0;
    drv_pkt    = null;
    prev_valid = 1'b0;
  endfunction

  function bit idle();
    return pool.size() == 0 && cur[0] == null && cur[1] == null;
  endfunction

  function longint pick_delay(longint c);
    return c + longint'($urandom_range(cfg.rsp_delay_max, cfg.rsp_delay_min));
  endfunction

  // Responses of a slot allocated in cycle c.
  function void on_alloc(bsn_rob_tb_part p, longint c);
    int unsigned   n;
    int unsigned   npk;
    int unsigned   cuts[$];
    int unsigned   pts [$];
    int unsigned   ofs;
    bsn_rob_tb_pkt k;
    if (p.decerr) return;
    if (p.write) begin
      p.wresps.delete();
      for (int unsigned i = 0; i < p.bcnt; i++) begin
        if (p.wresps.size() < p.forced_wresps.size()) p.wresps.push_back(p.forced_wresps[i]);
        else p.wresps.push_back(pick_resp(cfg.wresp_w));
        k       = new(p, 0, 0, p.txn.hold ? NEVER : pick_delay(c), seq++);
        k.wresp = p.wresps[i];
        pool.push_back(k);
      end
      p.wresp = p.wresps[0];
      return;
    end
    n = p.beats();
    for (int unsigned i = 0; i < n; i++) begin
      p.data[i]  = {$urandom(), $urandom(), $urandom(), $urandom()};
      p.rresp[i] = pick_resp(cfg.rresp_w);
    end
    if (p.cuts.size() > 0) begin
      // cut points given by the test
      cuts = p.cuts;
      npk  = cuts.size() + 1;
    end else begin
      // npk - 1 distinct cut points among beats 1 .. n-1
      npk = $urandom_range((cfg.max_pkts < n) ? cfg.max_pkts : n, 1);
      for (int unsigned i = 1; i < n; i++) pts.push_back(i);
      pts.shuffle();
      for (int unsigned i = 0; i + 1 < npk; i++) cuts.push_back(pts[i]);
    end
    cuts.push_back(n);
    cuts.sort();
    ofs = 0;
    foreach (cuts[i]) begin
      k = new(p, ofs, cuts[i] - ofs, p.txn.hold ? NEVER : pick_delay(c), seq++);
      pool.push_back(k);
      ofs = cuts[i];
    end
    if (npk > 1) pkts_multi++;
  endfunction

  // Let the held responses of t go, from cycle c, spread over up to spread cycles.
  function void release_txn(bsn_rob_tb_txn t, longint c, int unsigned spread = 0);
    t.hold = 1'b0;
    foreach (pool[i]) begin
      if (pool[i].part.txn == t) pool[i].rel_cycle = c + longint'($urandom_range(spread, 0));
    end
  endfunction

  // Let the held packet of part p that starts at beat ofs go, from cycle c.
  function void release_pkt(bsn_rob_tb_part p, int unsigned ofs, longint c);
    foreach (pool[i]) if (pool[i].part == p && pool[i].beat_ofs == ofs) pool[i].rel_cycle = c;
  endfunction

  // All responses of t are on the link.
  function bit txn_sent(bsn_rob_tb_txn t);
    foreach (pool[i]) if (pool[i].part.txn == t) return 1'b0;
    foreach (cur[i]) if (cur[i] != null && cur[i].part.txn == t) return 1'b0;
    return 1'b1;
  endfunction

  function void observe(const ref rob_smp_t s, input longint c);
    int unsigned k;
    if (!s.rst && !prev_rst) begin
      if (s.crd_valid && !prev_valid) begin
        tb_error($sformatf(
                 "credit on VC %0d in cycle %0d without a flit in the cycle before", s.crd_vc, c),
                 "crd_extra");
      end else if (!s.crd_valid && prev_valid) begin
        tb_error($sformatf(
                 "no credit in cycle %0d for the flit on VC %0d in cycle %0d", c, prev_vc, c - 1),
                 "crd_missing");
      end else if (s.crd_valid && s.crd_vc != prev_vc) begin
        tb_error($sformatf(
                 "credit on VC %0d in cycle %0d for the flit on VC %0d in cycle %0d",
                 s.crd_vc,
                 c,
                 prev_vc,
                 c - 1
                 ), "crd_vc");
      end
      if (s.crd_valid) credits++;
    end
    if (s.in_valid != drv_valid) tb_error("net_in valid differs from the driven value");
    if (s.in_valid && drv_pkt != null) begin
      flits++;
      vc_flits[s.in_vc[0]]++;
      if (cur[1-s.in_vc[0]] != null) vc_interleaved++;
      if (first_flit_cycle < 0) first_flit_cycle = c;
      last_flit_cycle = c;
      if (drv_flit == 0) drv_pkt.head_cycle = c;
      if (drv_flit == 0 && !drv_pkt.part.write && drv_pkt.beat_ofs == 0) begin
        drv_pkt.part.head0_cycle = c;
      end
      if (drv_flit + 1 == drv_pkt.num_flits()) drv_pkt.tail_cycle = c;
      if (drv_pkt.part.write) begin
        // The slot completes with its last gathered response.
        drv_pkt.part.wresp_seen++;
        if (drv_pkt.part.wresp_seen >= drv_pkt.part.bcnt) drv_pkt.part.done_cycle = c;
      end else if (drv_flit > 0) begin
        k = drv_pkt.beat_ofs + drv_flit - 1;
        if (drv_pkt.part.beat_cycle[k] >= 0) tb_error("network model sent a beat twice");
        drv_pkt.part.beat_cycle[k] = c;
      end
    end
    prev_valid = s.in_valid;
    prev_vc    = s.in_vc;
    prev_rst   = s.rst;
  endfunction

  function int pick_packet(longint c);
    int idx[$];
    foreach (pool[i]) begin
      if (pool[i].rel_cycle <= c) begin
        if (cfg.net_fifo) return i;
        idx.push_back(i);
      end
    end
    if (idx.size() == 0) return -1;
    return idx[$urandom_range(idx.size()-1, 0)];
  endfunction

  // Flit of cycle c + 1.
  function void drive(longint c);
    bit            cand[RSP_VC_NUM];
    int            pi;
    int unsigned   v;
    rsp_hdr_t      h;
    data_t         d;
    side_t         sd;
    flit_type_e    ft;
    bsn_rob_tb_pkt k;
    int unsigned   f;
    drv_valid = 1'b0;
    drv_pkt   = null;
    pi        = -1;
    if (enable && !chance(cfg.net_gap_pct)) begin
      pi = pick_packet(c + 1);
      for (int i = 0; i < RSP_VC_NUM; i++) cand[i] = (cur[i] != null) || (pi >= 0);
      if (cand[0] || cand[1]) begin
        if (cand[0] && cand[1]) v = chance(cfg.vc_switch_pct) ? 1 - last_vc : last_vc;
        else v = cand[0] ? 0 : 1;
        if (cur[v] == null) begin
          cur[v] = pool[pi];
          pool.delete(pi);
          cur_flit[v] = 0;
        end
        k = cur[v];
        f = cur_flit[v];
        if (f == 0) begin
          h                     = '0;
          h.rt.pkt_type         = k.part.write ? PKT_WR_RSP : PKT_RD_RSP;
          h.rt.vnet             = VNET_RSP;
          h.rt.route            = PORT_L;
          h.rt.qos              = QOS_LEVEL_W'($urandom());
          h.rt.src_x            = coord_t'($urandom());
          h.rt.src_y            = coord_t'($urandom());
          h.rt.dst_x            = coord_t'($urandom());
          h.rt.dst_y            = coord_t'($urandom());
          h.txn.tag             = TAG_W'(k.part.slot);
          h.txn.gen             = k.part.gen;
          h.txn.stream          = STREAM_W'($urandom());  // not used by the unit
          h.beat_ofs            = BEAT_OFS_W'(k.beat_ofs);
          h.resp                = k.part.write ? axi_resp_e'(k.wresp) : RESP_OKAY;
          d                     = '0;
          d[RSP_HDR_USED_W-1:0] = h[RSP_HDR_USED_W-1:0];
          sd                    = '0;
          ft                    = k.part.write ? FLIT_HEAD_TAIL : FLIT_HEAD;
        end else begin
          d       = k.part.data[k.beat_ofs+f-1];
          sd      = '0;
          sd[1:0] = k.part.rresp[k.beat_ofs+f-1];
          ft      = (f == k.nbeats) ? FLIT_TAIL : FLIT_BODY;
        end
        drv_valid = 1'b1;
        drv_pkt   = k;
        drv_flit  = f;
        cur_flit[v]++;
        if (cur_flit[v] == k.num_flits()) cur[v] = null;
        last_vc = v;
        port.put_flit(1'b1, ft, vc_t'(VC_RSP_ESCAPE + v), d, sd);
      end
    end
    if (!drv_valid) port.put_flit(1'b0, FLIT_BODY, VC_RSP_ESCAPE, '0, '0);
  endfunction
endclass
