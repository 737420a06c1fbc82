// bsn_top_scoreboard: compares every AXI response at every initiator port with the model.
// Function: listens to the initiator-side monitors (address handshakes, R beats, B) and to the
// target-side monitors (forwarded to the model's target checks). Per initiator and ID it keeps
// the accepted reads and writes in acceptance order; every R beat and B must belong to the oldest
// outstanding transaction of its ID (AXI order per ID, R and B separately; different IDs in any
// order, R beats of different IDs possibly interleaved). It checks RRESP / BRESP against the
// model's expectation, read data on the active byte lanes against the model's image (for OKAY
// and EXOKAY beats), zero upper lanes of a narrow port, RLAST exactly on the last beat, and,
// when the model checks poison, RPOISON of every beat against the model.
class bsn_top_scoreboard extends bsn_axi_listener;
  string name = "scoreboard";
  bsn_fabric_model model;
  bsn_top_cov_base cov;
  bsn_axi_txn rdq[int][$];  // key initiator * 256 + ID
  bsn_axi_txn wrq[int][$];
  // Every accepted transaction per key in acceptance order, both directions (atomic ID rules).
  bsn_axi_txn idq[int][$];
  int unsigned n_rd;
  int unsigned n_wr;
  int unsigned n_r_beats;
  int unsigned n_amo;  // atomics accepted at initiator ports
  longint last_activity;
  // Latency statistics in ps per initiator: address handshake to first R beat, and to B.
  longint rd_lat_sum[];
  longint rd_lat_max[];
  int unsigned rd_lat_n[];
  // Most transactions accepted at an initiator port and not yet completed, per initiator.
  int unsigned acc_max[];
  protected int unsigned acc_now[];

  function new(bsn_fabric_model model, bsn_top_cov_base cov);
    this.model = model;
    this.cov   = cov;
    rd_lat_sum = new[model.cfg.num_ini];
    rd_lat_max = new[model.cfg.num_ini];
    rd_lat_n   = new[model.cfg.num_ini];
    acc_max    = new[model.cfg.num_ini];
    acc_now    = new[model.cfg.num_ini];
    foreach (rd_lat_sum[i]) begin
      rd_lat_sum[i] = 0;
      rd_lat_max[i] = 0;
      rd_lat_n[i]   = 0;
      acc_max[i]    = 0;
      acc_now[i]    = 0;
    end
  endfunction

  protected function void err(string msg);
    bsn_tb_log::error(name, msg);
  endfunction

  virtual function void on_aw(bsn_axi_mon m, bsn_axi_txn obs);
    bsn_axi_txn t;
    last_activity = $time;
    if (m.is_target) begin
      model.tgt_aw(m.port, obs);
      return;
    end
    t = model.match_addr(m.port, obs);
    if (t == null) return;
    if (model.is_amo(t)) begin
      int key = int'(m.port * 256 + t.id);
      n_amo++;
      if (bsn_axi_amo_alu::returns_data(t.atop)) begin
        t.beat_idx = 0;
        rdq[key].push_back(t);
      end
    end
    idq[int'(m.port*256+t.id)].push_back(t);
    wrq[int'(m.port*256+t.id)].push_back(t);
    accepted(m.port, 1);
    cov.sample_issue(t, wrq[int'(m.port*256+t.id)].size());
  endfunction

  virtual function void on_ar(bsn_axi_mon m, bsn_axi_txn obs);
    bsn_axi_txn t;
    last_activity = $time;
    if (m.is_target) begin
      model.tgt_ar(m.port, obs);
      return;
    end
    t = model.match_addr(m.port, obs);
    if (t == null) return;
    t.beat_idx = 0;
    rdq[int'(m.port*256+t.id)].push_back(t);
    idq[int'(m.port*256+t.id)].push_back(t);
    accepted(m.port, 1);
    cov.sample_issue(t, rdq[int'(m.port*256+t.id)].size());
  endfunction

  virtual function void on_w_beat(bsn_axi_mon m, bsn_axi_txn t, int unsigned beat);
    last_activity = $time;
    if (m.is_target) begin
      model.tgt_w_beat(m.port, t, beat);
      if (model.pois_chk)
        for (int unsigned g = 0; g < bsn_axi_poison::grans(t.bus_bytes); g++)
        cov.sample_poison(1'b1, m.port, g, t.wpois[beat][g]);
    end
  endfunction

  // The last W beat of a write at an initiator port: the end of its write burst for the
  // regulator's quiet point.
  virtual function void on_write(bsn_axi_mon m, bsn_axi_txn t);
    if (!m.is_target) model.qos.wlast(m.port);
  endfunction

  virtual function void on_r(bsn_axi_mon m, tb_id_t id, tb_data_t data, bit [1:0] resp, bit last);
    bsn_axi_txn  t;
    int          key = int'(m.port * 256 + id);
    int unsigned n;
    last_activity = $time;
    if (m.is_target) return;
    n_r_beats++;
    if (!rdq.exists(key) || rdq[key].size() == 0) begin
      err($sformatf(
          "initiator %0d: R beat with ID %0h and no outstanding read of that ID", m.port, id));
      return;
    end
    t = rdq[key][0];
    n = t.beat_idx;
    if (n == 0) begin
      t.rdata   = new[model.r_last(t) + 1];
      t.rresp   = new[model.r_last(t) + 1];
      t.t_first = $time;
      rd_lat_sum[m.port] += t.t_first - t.t_addr;
      rd_lat_n[m.port]++;
      if (t.t_first - t.t_addr > rd_lat_max[m.port]) rd_lat_max[m.port] = t.t_first - t.t_addr;
    end
    if (resp != t.exp_resp && !(t.exp_or_okay && resp == RESP_OKAY_C))
      err($sformatf(
          "initiator %0d: beat %0d of %s: RRESP %0d, expected %0d",
          m.port,
          n,
          t.sprint(),
          resp,
          t.exp_resp
          ));
    if ((resp == t.exp_resp || t.exp_or_okay) && (resp == RESP_OKAY_C || resp == RESP_EXOKAY_C))
    begin
      tb_strb_t mask;
      tb_data_t exp_d = model.exp_rdata(t, n, mask);
      for (int unsigned l = 0; l < t.bus_bytes; l++)
      if (mask[l] && data[l*8+:8] != exp_d[l*8+:8]) begin
        err($sformatf(
            "initiator %0d: beat %0d of %s: lane %0d = %02h, expected %02h",
            m.port,
            n,
            t.sprint(),
            l,
            data[l*8+:8],
            exp_d[l*8+:8]
            ));
        break;
      end
    end
    if (model.pois_chk && !model.is_amo(t) && n <= model.r_last(t)) begin
      bit [1:0] care;
      bit [1:0] may;
      bit [1:0] exp_p = model.exp_rpoison(t, n, resp, care, may);
      if (((m.r_poison ^ exp_p) & care) != 0 || (m.r_poison & ~care & ~may) != 0)
        err($sformatf(
            "initiator %0d: beat %0d of %s: RPOISON %02b, expected %02b (checked %02b, may %02b)",
            m.port,
            n,
            t.sprint(),
            m.r_poison,
            exp_p,
            care,
            may
            ));
      model.n_pois_r += $countones(m.r_poison);
      for (int unsigned g = 0; g < 2; g++)
      if (care[g]) cov.sample_poison(1'b0, m.port, g, exp_p[g]);
    end
    if (t.bus_bytes < TB_DATA_W / 8 && (data >> (t.bus_bytes * 8)) != 0)
      err($sformatf(
          "initiator %0d: R beat has non-zero lanes above the %0d-bit port", m.port, t.bus_bytes * 8
          ));
    // RLAST on the last R beat: len for a read, the atomic's R length for an atomic (AtomicCompare
    // returns half its outbound data).
    if (last != (n == model.r_last(t)))
      err($sformatf("initiator %0d: RLAST=%0d on beat %0d of %s", m.port, last, n, t.sprint()));
    if (n <= model.r_last(t)) begin
      t.rdata[n] = data;
      t.rresp[n] = resp;
    end
    t.beat_idx++;
    if (n == model.r_last(t) || last) begin
      void'(rdq[key].pop_front());
      if (rdq[key].size() == 0) rdq.delete(key);
      model.read_done(t);
      if (t.t_done != 0) id_done(m.port, t);
      // An atomic counts once, at its B.
      if (!model.is_amo(t)) begin
        accepted(m.port, 0);
        cov.sample_done(t, resp);
        n_rd++;
      end
    end
  endfunction

  virtual function void on_b(bsn_axi_mon m, tb_id_t id, bit [1:0] resp);
    bsn_axi_txn t;
    int         key = int'(m.port * 256 + id);
    last_activity = $time;
    if (m.is_target) return;
    if (!wrq.exists(key) || wrq[key].size() == 0) begin
      err($sformatf("initiator %0d: B with ID %0h and no outstanding write of that ID", m.port, id
          ));
      return;
    end
    t = wrq[key].pop_front();
    if (wrq[key].size() == 0) wrq.delete(key);
    if (resp != t.exp_resp && !(t.exp_either && resp inside {RESP_OKAY_C, RESP_EXOKAY_C}) &&
        !(t.exp_or_okay && resp == RESP_OKAY_C))
      err($sformatf(
          "initiator %0d: B of %s: BRESP %0d, expected %0d", m.port, t.sprint(), resp, t.exp_resp));
    t.bresp = resp;
    model.write_done(t);
    if (model.mcast.in_window(t.addr) && model.mcast.last_size != 0)
      cov.sample_mcast_set(model.mcast.last_size, model.mcast.unroll, resp);
    if (t.t_done != 0) id_done(m.port, t);
    accepted(m.port, 0);
    cov.sample_done(t, resp);
    n_wr++;
  endfunction

  // A read and an AtomicStore: no response of one can be taken for the other's, reads and
  // writes have no AXI order, and through an adapter their AR and AW cross to the NI apart.
  protected function bit store_read_pair(bsn_axi_txn a, bsn_axi_txn b);
    bsn_axi_txn amo = model.is_amo(a) ? a : b;
    bsn_axi_txn other = model.is_amo(a) ? b : a;
    return other.dir == AXI_RD && !bsn_axi_amo_alu::returns_data(amo.atop);
  endfunction

  // Transaction t of initiator ini has completed. An atomic's ID is unique among outstanding
  // transactions (AMBA AXI, atomic transactions), which the initiator NI enforces by holding the
  // atomic until every earlier transaction of its ID has completed and holding later ones of the
  // ID until the atomic has (a read and an AtomicStore are not bound): so no transaction
  // completes while one of its ID accepted before it and bound to it by that rule is outstanding.
  protected function void id_done(int unsigned ini, bsn_axi_txn t);
    int key = int'(ini * 256 + t.id);
    int pos = -1;
    if (!idq.exists(key)) return;
    foreach (idq[key][k])
    if (idq[key][k] == t) begin
      pos = k;
      break;
    end
    if (pos < 0) return;
    for (int k = 0; k < pos; k++) begin
      bsn_axi_txn e = idq[key][k];
      bit         bound = (model.is_amo(t) || model.is_amo(e)) && !store_read_pair(t, e);
      if (bound)
        err($sformatf(
            "initiator %0d: %s completed before %s of its ID, accepted earlier (atomic ID rule)",
            ini,
            t.sprint(),
            e.sprint()
            ));
    end
    idq[key].delete(pos);
    if (idq[key].size() == 0) idq.delete(key);
  endfunction

  virtual function void on_stall(bsn_axi_mon m, axi_chan_e ch, int unsigned cycles);
    cov.sample_stall(m.is_target, int'(ch), cycles);
  endfunction

  protected function void accepted(int unsigned ini, bit up);
    if (up) begin
      acc_now[ini]++;
      if (acc_now[ini] > acc_max[ini]) acc_max[ini] = acc_now[ini];
    end else if (acc_now[ini] != 0) acc_now[ini]--;
  endfunction

  function int unsigned outstanding();
    int unsigned n = 0;
    foreach (rdq[k]) n += rdq[k].size();
    foreach (wrq[k]) n += wrq[k].size();
    return n;
  endfunction

  function void flush();
    rdq.delete();
    wrq.delete();
    idq.delete();
    foreach (acc_now[i]) acc_now[i] = 0;
  endfunction

  function void final_check();
    foreach (rdq[k])
    foreach (rdq[k][j])
    err($sformatf(
        "end of test: initiator %0d read never completed: %s (%0d beats seen)",
        k / 256,
        rdq[k][j].sprint(),
        rdq[k][j].beat_idx
        ));
    foreach (wrq[k])
    foreach (wrq[k][j])
    err($sformatf("end of test: initiator %0d write never answered: %s", k / 256, wrq[k][j].sprint()
        ));
  endfunction
endclass
