// bsn_link_drv: transmitter of one link (the NI side of a router input, or an upstream router).
// Function: one source queue of packets per VC; every cycle it picks one VC that has a flit
// waiting and a credit (at random among them, or round robin), sends that flit and takes the
// credit, so VCs interleave flit by flit while each packet stays contiguous on its VC. Credit
// counters start at vc_depth after reset and count returned credits (a credit seen on the link
// in cycle t is usable for a flit in cycle t+1). The head flit's send cycle is stamped in the
// packet and reported to the listeners (on_inject). Knobs: send_pct throttles injection,
// vc_hold stops chosen VCs, idle_noise drives random type, VC, data and sideband while valid is
// low. It records the interval from each flit to its credit (crd_int_min/max). Reset empties
// the queues and restores the credits. Clock gating: while pm_hold is set (the transmitter's
// hold of the sleep handshake, set by the bench) every stored credit is masked, so nothing is
// sent; flit_ready() tells whether a flit waits with a credit; sent is the last cycle's valid.
class bsn_link_drv;
  string                           name;
  int                              link_id;
  bsn_link_port_base               port;
  int unsigned                     vc_depth;
  bsn_link_listener                listeners    [      $];

  bsn_link_pkt                     q            [NUM_VCS] [$];
  int unsigned                     pos          [NUM_VCS];
  int unsigned                     credits      [NUM_VCS];

  int unsigned                     send_pct                    = 100;
  bit                              random_vc                   = 1'b1;
  bit                [NUM_VCS-1:0] vc_hold                     = '0;
  bit                              idle_noise                  = 1'b1;
  bit                              pm_hold                     = 1'b0;
  bit                              sent;

  int unsigned                     rr;
  longint unsigned                 flits_sent;
  longint unsigned                 flits_sent_vc[NUM_VCS];
  longint unsigned                 pkts_sent;
  // Flit-to-credit interval per VC (credit cycle minus flit cycle, both on the link).
  longint                          sent_at      [NUM_VCS] [$];
  longint                          crd_int_min                 = -1;
  longint                          crd_int_max                 = -1;

  function new(string name, int link_id, bsn_link_port_base port, int unsigned vc_depth);
    this.name     = name;
    this.link_id  = link_id;
    this.port     = port;
    this.vc_depth = vc_depth;
    flush();
  endfunction

  function void push(bsn_link_pkt p);
    q[p.vc].push_back(p);
  endfunction

  // Packets waiting (including one partly sent) on one VC or on all.
  function int unsigned queued(int v = -1);
    int unsigned n;
    n = 0;
    for (int i = 0; i < NUM_VCS; i++) begin
      if (v < 0 || v == i) n += q[i].size();
    end
    return n;
  endfunction

  // A flit waits to be sent on some VC that holds a credit (the hold mask aside).
  function bit flit_ready();
    for (int v = 0; v < NUM_VCS; v++) begin
      if (q[v].size() != 0 && credits[v] != 0 && !vc_hold[v]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void flush();
    for (int v = 0; v < NUM_VCS; v++) begin
      q[v].delete();
      pos[v]     = 0;
      credits[v] = vc_depth;
      sent_at[v].delete();
    end
  endfunction

  function void tick(bit rst, longint cycle);
    bit          crd_valid;
    vc_t         crd_vc;
    int          pick;
    int          elig      [$];
    link_flit_t  f;
    bsn_link_pkt p;

    sent = 1'b0;
    if (rst) begin
      flush();
      f = idle_flit();
      port.put_flit(1'b0, f);
      return;
    end
    port.get_credit(crd_valid, crd_vc);
    if (crd_valid) begin
      if (credits[crd_vc] >= vc_depth) begin
        tb_error($sformatf("%s: credit on VC %0d with all %0d credits held", name, crd_vc, vc_depth
                 ));
      end else begin
        credits[crd_vc]++;
      end
      if (sent_at[crd_vc].size() != 0) begin
        longint t;
        t = (cycle - 1) - sent_at[crd_vc].pop_front();
        if (crd_int_min < 0 || t < crd_int_min) crd_int_min = t;
        if (t > crd_int_max) crd_int_max = t;
      end
    end
    for (int i = 0; i < NUM_VCS; i++) begin
      int v;
      v = (rr + i) % NUM_VCS;
      if (q[v].size() != 0 && credits[v] != 0 && !vc_hold[v]) elig.push_back(v);
    end
    if (elig.size() == 0 || pm_hold || ($urandom_range(99) >= send_pct)) begin
      f = idle_flit();
      port.put_flit(1'b0, f);
      return;
    end
    pick    = random_vc ? elig[$urandom_range(elig.size()-1)] : elig[0];
    rr      = (pick + 1) % NUM_VCS;
    p       = q[pick][0];
    f.ftype = p.ftype_of(pos[pick]);
    f.vc    = vc_t'(pick);
    f.data  = p.data[pos[pick]];
    f.side  = p.side[pos[pick]];
    f.cycle = cycle;
    if (pos[pick] == 0) begin
      p.inj_cycle = cycle;
      p.inj_link  = link_id;
      foreach (listeners[i]) listeners[i].on_inject(link_id, p);
    end
    credits[pick]--;
    sent_at[pick].push_back(cycle);
    flits_sent++;
    flits_sent_vc[pick]++;
    if (pos[pick] == p.nflits() - 1) begin
      p.inj_tail_cycle = cycle;
      void'(q[pick].pop_front());
      pos[pick] = 0;
      pkts_sent++;
    end else begin
      pos[pick]++;
    end
    sent = 1'b1;
    port.put_flit(1'b1, f);
  endfunction

  function link_flit_t idle_flit();
    link_flit_t f;
    f.cycle = 0;
    if (idle_noise) begin
      f.ftype = flit_type_e'($urandom_range(3));
      f.vc    = vc_t'($urandom_range(NUM_VCS - 1));
      f.data  = rand_data(MAX_FLIT_W);
      f.side  = flit_side_t'(rand_data(MAX_SIDE_W));
    end else begin
      f.ftype = FLIT_BODY;
      f.vc    = '0;
      f.data  = '0;
      f.side  = '0;
    end
    return f;
  endfunction
endclass
