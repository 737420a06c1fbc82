// bsn_tgt_rd_bytes: listener of a target port's AXI monitor that counts, while enabled, the bytes
// that the target's R beats carry for each initiator: the bytes of a beat's active byte lanes
// (AMBA AXI4 address and lane rules, from the target-side AR) that lie inside the byte range of
// the initiator read the target read belongs to. A width converter may pack an initiator's narrow
// burst into fewer, wider target beats, some of them partly used; the count is what each beat
// delivers to its initiator, not the target bus width.
// Function: at a target AR it takes the initiator read from the reference model's outstanding
// reads of that target whose footprint, widened to whole target bus words, equals the AR's (the
// earliest address handshake first), else one that covers it, with the same QoS, protection, lock
// and cache; a read matched by equal footprint is not matched so again (a read split into parts
// matches by covering). An AR that matches no read is counted and its beats are not.
// Latency: none (called from the monitor).
class bsn_tgt_rd_bytes extends bsn_axi_listener;
  bsn_fabric_model model;
  int unsigned tgt;
  bit enabled;
  longint bytes[int unsigned];  // by initiator index, while enabled
  longint beats[int unsigned];  // target R beats by initiator index, while enabled
  int unsigned n_unmatched;  // target ARs that match no initiator read
  int unsigned n_ambiguous;  // target ARs with more than one equal candidate
  protected bsn_axi_txn ar_of[int unsigned];  // target AR by ARID
  protected bsn_axi_txn ini_of[int unsigned];  // its initiator read by ARID
  protected int unsigned beat_of[int unsigned];  // next beat index by ARID
  protected bit taken[int unsigned];  // initiator reads already matched, by uid

  function new(bsn_fabric_model model, int unsigned tgt);
    this.model = model;
    this.tgt   = tgt;
  endfunction

  function void clear();
    bytes.delete();
    beats.delete();
  endfunction

  function longint bytes_of(int unsigned ini);
    return bytes.exists(ini) ? bytes[ini] : 0;
  endfunction

  function longint beats_of(int unsigned ini);
    return beats.exists(ini) ? beats[ini] : 0;
  endfunction

  protected function void widen(ref tb_addr_t lo, ref tb_addr_t hi, input int unsigned bus_bytes);
    lo = lo & ~tb_addr_t'(bus_bytes - 1);
    hi = hi | tb_addr_t'(bus_bytes - 1);
  endfunction

  protected function bit attr_eq(bsn_axi_txn a, bsn_axi_txn b);
    return a.qos == b.qos && a.prot == b.prot && a.lock == b.lock && a.cache == b.cache;
  endfunction

  // The initiator read that target read obs belongs to, or null.
  protected function bsn_axi_txn find_ini(bsn_axi_txn obs);
    tb_addr_t    lo;
    tb_addr_t    hi;
    bsn_axi_txn  eq;
    bsn_axi_txn  covering;
    int unsigned n_eq = 0;
    obs.get_footprint(lo, hi);
    widen(lo, hi, obs.bus_bytes);
    if (!model.out_rd.exists(int'(tgt))) return null;
    foreach (model.out_rd[tgt][k]) begin
      bsn_axi_txn c = model.out_rd[tgt][k];
      tb_addr_t   clo;
      tb_addr_t   chi;
      if (c.t_addr == 0 || !attr_eq(c, obs)) continue;
      c.get_footprint(clo, chi);
      widen(clo, chi, obs.bus_bytes);
      if (clo == lo && chi == hi && !taken.exists(c.uid)) begin
        n_eq++;
        if (eq == null || c.t_addr < eq.t_addr) eq = c;
      end else if (clo <= lo && hi <= chi && covering == null) begin
        covering = c;
      end
    end
    if (n_eq > 1) n_ambiguous++;
    if (eq != null) begin
      taken[eq.uid] = 1'b1;
      return eq;
    end
    return covering;
  endfunction

  virtual function void on_ar(bsn_axi_mon m, bsn_axi_txn t);
    bsn_axi_txn i = find_ini(t);
    if (i == null) begin
      n_unmatched++;
      ar_of.delete(int'(t.id));
      return;
    end
    ar_of[int'(t.id)]   = t;
    ini_of[int'(t.id)]  = i;
    beat_of[int'(t.id)] = 0;
  endfunction

  virtual function void on_r(bsn_axi_mon m, tb_id_t id, tb_data_t data, bit [1:0] resp, bit last);
    bsn_axi_txn  a;
    bsn_axi_txn  i;
    tb_addr_t    ba;
    tb_addr_t    ilo;
    tb_addr_t    ihi;
    tb_strb_t    lanes;
    int unsigned n;
    int unsigned used = 0;
    if (!ar_of.exists(int'(id))) return;
    a = ar_of[int'(id)];
    i = ini_of[int'(id)];
    n = beat_of[int'(id)];
    i.get_footprint(ilo, ihi);
    ba    = bsn_axi_txn::beat_addr(a.addr, a.len, a.size, a.burst, n);
    lanes = bsn_axi_txn::lane_mask(a.addr, a.len, a.size, a.burst, n, a.bus_bytes);
    for (int unsigned l = 0; l < a.bus_bytes; l++) begin
      tb_addr_t b = bsn_axi_txn::lane_addr(ba, l, a.bus_bytes);
      if (lanes[l] && b >= ilo && b <= ihi) used++;
    end
    if (enabled) begin
      int unsigned k = int'(i.ini);
      if (!bytes.exists(k)) bytes[k] = 0;
      if (!beats.exists(k)) beats[k] = 0;
      bytes[k] += used;
      beats[k]++;
    end
    beat_of[int'(id)] = n + 1;
    if (last) begin
      ar_of.delete(int'(id));
      ini_of.delete(int'(id));
      beat_of.delete(int'(id));
    end
  endfunction
endclass
