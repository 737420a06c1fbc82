// bsn_fabric_model: transaction-level reference model of the fabric, from the specification.
// - Decode from the configuration's region table: region r hits when addr[39:size_log2] ==
//   base[39:size_log2]; an interleaved region selects MEM_NODES[addr[12 +: log2(NUM_MEM)]]; no
//   hit is a decode error (DECERR, nothing reaches a target).
// - Expected responses: DECERR (unmapped), SLVERR (error page), EXOKAY / OKAY for exclusive
//   accesses (bsn_excl_model: the target NI's exclusive table, pass-through and monitor targets),
//   else OKAY; an exclusive that is not one packet and one 128-byte aligned block is refused by
//   the initiator NI (SLVERR, nothing reaches a target).
// - Expected read data from its own memory image. Exact scheme: every initiator writes only its
//   own 4 KB pages; a transaction is admitted (try_reserve) only if no outstanding write touches
//   its 64-byte lines and, for a write, no outstanding read does either (a waiting write marks
//   its lines and new reads of them wait behind it). The bytes a read returns cannot change while
//   it is outstanding; the image is updated when a write completes at its initiator (B).
// - Target-side checks: decode to this target, AXI legality (no 4 KB crossing, WRAP lengths),
//   attributes (QoS, protection, lock, cache) of an outstanding initiator transaction that covers
//   the access (to whole target bus words, as a width converter may pack a burst), every written
//   byte equal to the byte its initiator strobed there, in beat order; at B, all have arrived.
// - AXI5 poison (pois_chk): every target W granule carries the OR of the WPOISON of the
//   initiator granules whose strobed bytes it holds (plus an injected parity error on the first
//   NI beat), and every initiator R granule the poison the subordinates gave its bytes.
// - End of test: nothing outstanding, and every subordinate memory equal to the image.
// - Regulated bandwidth and outstanding limits per initiator: bsn_qos_acct, at the end.
// - Multicast: an access in the multicast window is admitted by bsn_mcast_model (destination
//   set of its group, one copy per destination, the worst response, the error cases); it
//   reaches no memory target and leaves the image unchanged.
// Per-ID order is checked by the scoreboard against the order of admission and acceptance.
class bsn_fabric_model;
  string name = "model";
  bsn_noc_cfg cfg;
  bsn_axi_mem image;
  bsn_axi_mem tgt_mem[];  // the subordinates' memories (end-of-test comparison)
  bsn_qos_acct qos;
  bit excl_en = 1'b1;
  bit err_page[bit [27:0]];  // SLVERR pages, as held by the subordinates
  tb_addr_t err_pages_of[int][$];  // SLVERR pages per target index

  tb_addr_t tgt_pages[int][$];  // mapped 4 KB pages per target index
  tb_addr_t own_pages[int][$];  // key ini * 64 + target: pages the initiator writes
  tb_addr_t unmapped_pages[$];

  int unsigned line_rd[tb_addr_t];  // outstanding reads per 64-byte line
  int unsigned line_intent[tb_addr_t];  // uid of a write waiting for the line's reads
  bsn_axi_txn line_wr[tb_addr_t];  // the outstanding write of a line
  bsn_axi_txn pend_rd[int][$];  // admitted, address phase not yet seen, per initiator
  bsn_axi_txn pend_wr[int][$];
  bsn_axi_txn out_rd[int][$];  // outstanding mapped reads per target
  bsn_axi_txn out_all[int unsigned];  // every admitted, uncompleted txn by uid
  int unsigned ini_out[];  // admitted and uncompleted per initiator
  bsn_excl_model excl;
  bsn_mcast_model mcast;
  // Outstanding exclusive accesses to monitor targets per 128-byte block: a write and an
  // exclusive of one block are never outstanding together (their order decides the outcome).
  int unsigned blk_ex[tb_addr_t];
  int unsigned blk_wr[tb_addr_t];

  // AXI5 poison checks (error-protection specification): WPOISON at the target ports against
  // the poison of the initiator beats whose bytes they carry, RPOISON at the initiator ports
  // (scoreboard, exp_rpoison). Off in tests that do not drive poison.
  bit pois_chk;
  int unsigned tgt_w_seen[int unsigned];  // target W beats seen per initiator write (uid)
  int unsigned n_pois_w;  // poisoned granules seen at target W
  int unsigned n_pois_r;  // poisoned granules seen at initiator R

  int unsigned n_tgt_rd;
  int unsigned n_tgt_wr;
  longint n_bytes_chk;
  int unsigned n_resync;

  localparam int unsigned LINE_SH = 6;

  function new(bsn_noc_cfg cfg);
    this.cfg = cfg;
    image    = new();
    qos      = new(cfg.num_ini);
    tgt_mem  = new[cfg.num_tgt];
    ini_out  = new[cfg.num_ini];
    excl     = new(cfg);
    mcast    = new();
    foreach (ini_out[i]) ini_out[i] = 0;
    qos.reset_flush();
  endfunction

  protected function void err(string msg);
    bsn_tb_log::error(name, msg);
  endfunction

  // ---- Address decode ---------------------------------------------------------------------------
  function int decode_node(tb_addr_t a);
    foreach (cfg.regions[r]) begin
      bsn_pkg::region_t rg = cfg.regions[r];
      int unsigned      s = rg.size_log2;
      if ((a >> s) == (tb_addr_t'(rg.base) >> s)) begin
        if (rg.interleaved) begin
          int unsigned sel_w = bsn_axi_txn::clog2_bytes(cfg.num_mem);
          int unsigned sel = int'((a >> bsn_pkg::INTERLEAVE_LSB) & ((tb_addr_t'(1) << sel_w) - 1));
          if (sel >= cfg.num_mem) return -1;
          return cfg.mem_nodes[sel];
        end
        return int'(rg.tgt_node);
      end
    end
    return -1;
  endfunction

  // Target index of an address, -1 for a decode error.
  function int decode(tb_addr_t a);
    int node = decode_node(a);
    return (node < 0) ? -1 : cfg.tgt_index(node);
  endfunction

  // ---- Address pools ----------------------------------------------------------------------------
  // Mapped pages spread over every region (first, last and random pages), sorted by target, and
  // each target's pages dealt out round robin as the initiators' own pages.
  function void build_pools(int unsigned pages_per_pair);
    int unsigned need = pages_per_pair * cfg.num_ini;
    int unsigned tries = 0;
    bit          seen                                [tb_addr_t];
    foreach (cfg.regions[r]) begin
      tb_addr_t base = tb_addr_t'(cfg.regions[r].base);
      tb_addr_t top = base + (tb_addr_t'(1) << cfg.regions[r].size_log2) - 4096;
      add_page(base, seen);
      add_page(top, seen);
      if (cfg.regions[r].size_log2 > 12) begin
        // Just outside the region: unmapped unless another region covers it.
        if (decode(top + 4096) < 0 && !in_mcast_space(top + 4096))
          unmapped_pages.push_back(top + 4096);
        if (base != 0 && decode(base - 4096) < 0 && !in_mcast_space(base - 4096))
          unmapped_pages.push_back(base - 4096);
      end
    end
    while (tries < 100000) begin
      bit done = 1'b1;
      tries++;
      for (int unsigned t = 0; t < cfg.num_tgt; t++)
      if (!tgt_pages.exists(t) || tgt_pages[t].size() < need) done = 1'b0;
      if (done) break;
      begin
        int unsigned r = $urandom_range(cfg.num_regions - 1);
        int unsigned s = cfg.regions[r].size_log2;
        tb_addr_t    span = (s > 12) ? (tb_addr_t'(1) << (s - 12)) : 1;
        tb_addr_t    pg = tb_addr_t'({$urandom(), $urandom()}) % span;
        add_page(tb_addr_t'(cfg.regions[r].base) + (pg << 12), seen);
      end
    end
    for (int unsigned t = 0; t < cfg.num_tgt; t++) begin
      if (!tgt_pages.exists(t)) begin
        err($sformatf("no mapped page found for target %0d", t));
        continue;
      end
      foreach (tgt_pages[t][k]) own_pages[int'((k%cfg.num_ini)*64+t)].push_back(tgt_pages[t][k]);
    end
    while (unmapped_pages.size() < 16) begin
      tb_addr_t a = tb_addr_t'({$urandom(), $urandom()}) & ~tb_addr_t'(12'hfff);
      if (decode(a) < 0 && !in_mcast_space(a)) unmapped_pages.push_back(a);
    end
  endfunction

  protected function void add_page(tb_addr_t pg, ref bit seen[tb_addr_t]);
    int t = decode(pg);
    if (t < 0 || seen.exists(pg) || mcast.in_window(pg)) return;
    seen[pg] = 1'b1;
    tgt_pages[t].push_back(pg);
  endfunction

  function tb_addr_t own_page(int unsigned ini, int unsigned tgt);
    int key = int'(ini * 64 + tgt);
    return own_pages[key][$urandom_range(own_pages[key].size()-1)];
  endfunction

  function tb_addr_t any_page(int unsigned tgt);
    return tgt_pages[tgt][$urandom_range(tgt_pages[tgt].size()-1)];
  endfunction

  // The configuration's multicast window (multicast document): the initiator NI decodes it in
  // every test, whether or not the test drives multicast, so it is never an unmapped page.
  function bit in_mcast_space(tb_addr_t a);
    return (a >> cfg.mcast_log2) == (cfg.mcast_base >> cfg.mcast_log2);
  endfunction

  function tb_addr_t unmapped_page();
    return unmapped_pages[$urandom_range(unmapped_pages.size()-1)];
  endfunction

  function void add_err_page(tb_addr_t pg);
    err_page[pg[39:12]] = 1'b1;
    err_pages_of[decode(pg)].push_back(pg);
  endfunction

  // Withdraw an admitted transaction that was never sent.
  function void cancel(bsn_axi_txn t);
    mcast.cancel(t);
    if (t.dir == AXI_WR && pend_wr.exists(t.ini))
      foreach (pend_wr[t.ini][k])
      if (pend_wr[t.ini][k] == t) begin
        pend_wr[t.ini].delete(k);
        break;
      end
    if (t.dir == AXI_RD && pend_rd.exists(t.ini))
      foreach (pend_rd[t.ini][k])
      if (pend_rd[t.ini][k] == t) begin
        pend_rd[t.ini].delete(k);
        break;
      end
    retire(t);
  endfunction

  function bit is_err(tb_addr_t a);
    return err_page.exists(a[39:12]);
  endfunction

  // ---- Exclusive accesses ----------------------------------------------------------------------
  // An exclusive the initiator NI carries: at most 16 beats, a power-of-two number of bytes of at
  // most 128, its address aligned to that number.
  function bit excl_carried(bsn_axi_txn t);
    int unsigned tot = t.total_bytes();
    return t.len <= 15 && tot <= 128 && (tot & (tot - 1)) == 0 &&
        (t.addr & tb_addr_t'(tot - 1)) == 0;
  endfunction

  function int unsigned n_excl_ambig();
    return excl.n_ambig;
  endfunction

  // 128-byte blocks of t at a monitor target: a write or an exclusive there waits for the other.
  protected function bit blk_busy(bsn_axi_txn t, tb_addr_t lo, tb_addr_t hi);
    if (!t.excl_mon_tgt) return 1'b0;
    for (tb_addr_t b = lo >> 7; b <= hi >> 7; b++) begin
      if (t.lock && blk_wr.exists(b)) return 1'b1;
      if (t.dir == AXI_WR && blk_ex.exists(b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  protected function void blk_count(bsn_axi_txn t, int d);
    tb_addr_t lo;
    tb_addr_t hi;
    if (!t.excl_mon_tgt || t.tgt < 0) return;
    t.get_footprint(lo, hi);
    for (tb_addr_t b = lo >> 7; b <= hi >> 7; b++) begin
      if (t.lock) begin
        blk_ex[b] = (blk_ex.exists(b) ? blk_ex[b] : 0) + d;
        if (blk_ex[b] == 0) blk_ex.delete(b);
      end
      if (t.dir == AXI_WR) begin
        blk_wr[b] = (blk_wr.exists(b) ? blk_wr[b] : 0) + d;
        if (blk_wr[b] == 0) blk_wr.delete(b);
      end
    end
  endfunction

  // ---- Atomic transactions ---------------------------------------------------------------------
  function bit is_amo(bsn_axi_txn t);
    return t.dir == AXI_WR && bsn_axi_amo_alu::is_atomic(t.atop);
  endfunction

  // Outbound data byte of atomic t at address a (zero if no beat carries it).
  protected function bit [7:0] amo_out_byte(bsn_axi_txn t, tb_addr_t a);
    for (int unsigned n = 0; n <= t.len; n++) begin
      tb_addr_t ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, n);
      for (int unsigned l = 0; l < t.bus_bytes; l++)
      if (t.strb[n][l] && bsn_axi_txn::lane_addr(ba, l, t.bus_bytes) == a) return t.data[n][l*8+:8];
    end
    return 8'h00;
  endfunction

  // Atomic t admitted (no outstanding access to its lines, so the image holds the bytes it
  // will find at the subordinate): its original bytes (the R data it returns), the bytes it
  // leaves (the image at B) and what the subordinate sees: a pass-through target gets the
  // outbound data as written; a target NI with an atomic unit reads the bytes and writes the
  // result (an AtomicCompare that does not match may leave the write out).
  protected function void amo_admit(bsn_axi_txn t);
    int unsigned       n = bsn_axi_amo_alu::data_bytes(t.atop, t.len, t.size);
    bit          [7:0] old                                                    [] = new[n];
    bit          [7:0] opnd                                                   [] = new[n];
    bit          [7:0] swap                                                   [] = new[n];
    bit          [7:0] res                                                    [];
    tb_addr_t          a0 = t.addr;
    bit                unit;
    t.rsp_left = bsn_axi_amo_alu::returns_data(t.atop) ? 2 : 1;
    if (t.tgt < 0 || is_err(t.addr)) return;
    unit           = cfg.tgt_amo_unit(t.tgt);
    t.amo_unit_tgt = unit;
    for (int unsigned k = 0; k < n; k++) begin
      old[k]  = image.read(a0 + tb_addr_t'(k));
      opnd[k] = amo_out_byte(t, a0 + tb_addr_t'(k));
      swap[k] = amo_out_byte(t, (a0 ^ tb_addr_t'(n)) + tb_addr_t'(k));
    end
    bsn_axi_amo_alu::result(t.atop, old, opnd, swap, res);
    t.updates_mem = 1'b1;
    for (int unsigned k = 0; k < n; k++) begin
      tb_addr_t a = a0 + tb_addr_t'(k);
      t.amo_old[a]   = old[k];
      t.fin_bytes[a] = res[k];
      if (unit) t.exp_push(a, res[k]);
    end
    if (unit) t.tgt_write_opt = bsn_axi_amo_alu::is_compare(t.atop) && res == old;
    else
      for (int unsigned b = 0; b <= t.len; b++) begin
        tb_addr_t ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, b);
        for (int unsigned l = 0; l < t.bus_bytes; l++)
        if (t.strb[b][l]) t.exp_push(bsn_axi_txn::lane_addr(ba, l, t.bus_bytes), t.data[b][l*8+:8]);
      end
  endfunction

  // Index of the last R beat of read or atomic t.
  function int unsigned r_last(bsn_axi_txn t);
    return is_amo(t) ? bsn_axi_amo_alu::r_beats(t.atop, t.len) - 1 : int'(t.len);
  endfunction

  // One response of atomic t has arrived (R complete or B): it retires with the second.
  protected function bit amo_part_done(bsn_axi_txn t);
    if (t.rsp_left != 0) t.rsp_left--;
    return t.rsp_left == 0;
  endfunction

  // ---- Admission -------------------------------------------------------------------------------
  // Admit t (addr, data and knobs final) if it conflicts with no outstanding transaction; attach
  // its expected response and bytes. Returns 0 (nothing recorded) on a conflict.
  function bit try_reserve(bsn_axi_txn t);
    tb_addr_t lo;
    tb_addr_t hi;
    if (mcast.in_window(t.addr)) return mcast_reserve(t);
    t.get_footprint(lo, hi);
    t.tgt          = decode(t.addr);
    t.excl_mon_tgt = (t.tgt >= 0) ? cfg.tgt_excl_mon(t.tgt) : 1'b0;
    // A refused exclusive never reaches a target. Every atomic within the port limits reaches
    // its target: a downsizer carries a wide one as one burst of NI beats, never answering it.
    if (t.lock && !excl_carried(t)) t.tgt = -1;
    if (t.tgt >= 0) begin
      bit busy = blk_busy(t, lo, hi);
      if (t.lock && (excl_en || t.excl_mon_tgt) && !is_err(t.addr) && excl.blocked(t.tgt, t))
        busy = 1'b1;
      for (tb_addr_t l = lo >> LINE_SH; l <= hi >> LINE_SH; l++) begin
        if (line_wr.exists(l)) busy = 1'b1;
        if (t.dir == AXI_WR && line_rd.exists(l)) busy = 1'b1;
        // A write waiting for these lines holds off new reads, so writes do not starve.
        if (t.dir == AXI_RD && line_intent.exists(l) && line_intent[l] != t.uid) busy = 1'b1;
      end
      if (busy) begin
        if (t.dir == AXI_WR)
          for (tb_addr_t l = lo >> LINE_SH; l <= hi >> LINE_SH; l++)
          if (!line_intent.exists(l)) line_intent[l] = t.uid;
        return 1'b0;
      end
      clear_intent(t);
      for (tb_addr_t l = lo >> LINE_SH; l <= hi >> LINE_SH; l++) begin
        if (t.dir == AXI_WR) line_wr[l] = t;
        else if (line_rd.exists(l)) line_rd[l]++;
        else line_rd[l] = 1;
      end
    end
    t.updates_mem   = 1'b0;
    t.tgt_skip      = 1'b0;
    t.exp_either    = 1'b0;
    t.tgt_write_opt = 1'b0;
    if (t.tgt < 0)
      t.exp_resp = (decode(t.addr) >= 0 && (t.lock || is_amo(t))) ? RESP_SLVERR_C : RESP_DECERR_C;
    else if (is_err(t.addr)) begin
      t.exp_resp = RESP_SLVERR_C;
      // A monitor target issues the write, which clears reservations in its blocks.
      if (t.dir == AXI_WR && t.excl_mon_tgt) excl.clear(t.tgt, lo, hi);
    end else if (t.lock && (excl_en || t.excl_mon_tgt)) begin
      if (t.dir == AXI_RD) begin
        t.exp_resp = RESP_EXOKAY_C;
        excl.read(t.tgt, t, lo, hi);
      end else excl.write(t.tgt, t, lo, hi);
    end else begin
      t.exp_resp = RESP_OKAY_C;
      if (t.dir == AXI_WR) begin
        t.updates_mem = 1'b1;
        excl.clear(t.tgt, lo, hi);
      end
    end
    blk_count(t, 1);
    t.exp_clear();
    t.fin_bytes.delete();
    t.amo_old.delete();
    t.amo_unit_tgt = 1'b0;
    t.rsp_left     = 0;
    if (is_amo(t)) amo_admit(t);
    else if (t.dir == AXI_WR && t.tgt >= 0) begin
      for (int unsigned n = 0; n <= t.len; n++) begin
        tb_addr_t ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, n);
        for (int unsigned l = 0; l < t.bus_bytes; l++)
        if (t.strb[n][l]) begin
          tb_addr_t a = bsn_axi_txn::lane_addr(ba, l, t.bus_bytes);
          t.exp_push(a, t.data[n][l*8+:8], n < t.wpois.size() && t.wpois[n][ini_gran(t, l)]);
          t.fin_bytes[a] = t.data[n][l*8+:8];
        end
      end
    end
    t.t_gen  = $time;
    t.t_done = 0;
    if (t.dir == AXI_WR) pend_wr[t.ini].push_back(t);
    else pend_rd[t.ini].push_back(t);
    if (t.dir == AXI_RD && t.tgt >= 0) out_rd[t.tgt].push_back(t);
    out_all[t.uid] = t;
    ini_out[t.ini]++;
    return 1'b1;
  endfunction

  // Admission of an access in the multicast window: no memory target, no line of the image.
  protected function bit mcast_reserve(bsn_axi_txn t);
    t.excl_mon_tgt = 1'b0;
    t.fin_bytes.delete();
    t.amo_old.delete();
    t.amo_unit_tgt  = 1'b0;
    t.rsp_left      = 0;
    t.tgt_skip      = 1'b0;
    t.tgt_write_opt = 1'b0;
    if (!mcast.admit(t)) return 1'b0;
    t.t_gen  = $time;
    t.t_done = 0;
    if (t.dir == AXI_WR) pend_wr[t.ini].push_back(t);
    else pend_rd[t.ini].push_back(t);
    out_all[t.uid] = t;
    ini_out[t.ini]++;
    return 1'b1;
  endfunction

  // Drop the waiting-write marks of t (admitted, or given up).
  function void clear_intent(bsn_axi_txn t);
    tb_addr_t lo;
    tb_addr_t hi;
    if (t.dir != AXI_WR || t.tgt < 0) return;
    t.get_footprint(lo, hi);
    for (tb_addr_t l = lo >> LINE_SH; l <= hi >> LINE_SH; l++)
    if (line_intent.exists(l) && line_intent[l] == t.uid) line_intent.delete(l);
  endfunction

  protected function void release_lines(bsn_axi_txn t);
    tb_addr_t lo;
    tb_addr_t hi;
    if (t.tgt < 0) return;
    t.get_footprint(lo, hi);
    for (tb_addr_t l = lo >> LINE_SH; l <= hi >> LINE_SH; l++) begin
      if (t.dir == AXI_WR) begin
        if (line_wr.exists(l) && line_wr[l] == t) line_wr.delete(l);
      end else if (line_rd.exists(l)) begin
        if (line_rd[l] <= 1) line_rd.delete(l);
        else line_rd[l]--;
      end
    end
  endfunction

  protected function void retire(bsn_axi_txn t);
    release_lines(t);
    blk_count(t, -1);
    if (t.dir == AXI_RD && t.tgt >= 0)
      foreach (out_rd[t.tgt][k])
      if (out_rd[t.tgt][k] == t) begin
        out_rd[t.tgt].delete(k);
        break;
      end
    out_all.delete(t.uid);
    tgt_w_seen.delete(t.uid);
    if (ini_out[t.ini] != 0) ini_out[t.ini]--;
    t.t_done = $time;
  endfunction

  // ---- Initiator port events (from the scoreboard) ---------------------------------------------
  // The k-th address handshake of a direction at initiator ini is the k-th admitted transaction.
  function bsn_axi_txn match_addr(int unsigned ini, bsn_axi_txn obs);
    bsn_axi_txn t;
    if (obs.dir == AXI_WR) begin
      if (!pend_wr.exists(ini) || pend_wr[ini].size() == 0) begin
        err($sformatf("initiator %0d: AW handshake with no admitted write: %s", ini, obs.sprint()));
        return null;
      end
      t = pend_wr[ini].pop_front();
    end else begin
      if (!pend_rd.exists(ini) || pend_rd[ini].size() == 0) begin
        err($sformatf("initiator %0d: AR handshake with no admitted read: %s", ini, obs.sprint()));
        return null;
      end
      t = pend_rd[ini].pop_front();
    end
    if (!t.same_req(obs))
      err($sformatf(
          "initiator %0d: address phase %s differs from the admitted %s",
          ini,
          obs.sprint(),
          t.sprint()
          ));
    t.t_addr = $time;
    qos.account(ini, obs.dir == AXI_WR, t.total_bytes());
    return t;
  endfunction

  function void read_done(bsn_axi_txn t);
    if (t.lock && t.tgt >= 0) excl.read_done(t);
    if (is_amo(t)) begin
      if (amo_part_done(t)) retire(t);
      return;
    end
    qos.done(t.ini, 1'b0);
    retire(t);
  endfunction

  function void write_done(bsn_axi_txn t);
    int unsigned left = 0;
    if (t.tgt >= 0) begin
      if (t.lock) excl.write_done(t);
      left = (t.tgt_skip || t.tgt_write_opt || t.exp_resp != RESP_OKAY_C && is_amo(t)) ? 0 :
          t.exp_left();
      if (left != 0)
        err($sformatf(
            "initiator %0d: B for %s while %0d strobed bytes never reached target %0d",
            t.ini,
            t.sprint(),
            left,
            t.tgt
            ));
      if (t.updates_mem) foreach (t.fin_bytes[a]) image.write(a, t.fin_bytes[a]);
    end else mcast.b_done(t);
    qos.done(t.ini, 1'b1);
    if (!is_amo(t) || amo_part_done(t)) retire(t);
  endfunction

  // Expected data and active lanes of beat n of read t.
  // An atomic returns its original bytes: the n data bytes at its address, at its size (a
  // single-beat AtomicCompare at half its size), from its address upwards.
  function tb_data_t exp_rdata(bsn_axi_txn t, int unsigned n, output tb_strb_t mask);
    tb_data_t d = '0;
    tb_addr_t ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, n);
    mask = bsn_axi_txn::lane_mask(t.addr, t.len, t.size, t.burst, n, t.bus_bytes);
    if (is_amo(t)) begin
      bit [2:0] rsize = (bsn_axi_amo_alu::is_compare(t.atop) && t.len == 0) ? t.size - 1 : t.size;
      bit [7:0] rlen = 8'(r_last(t));
      ba   = bsn_axi_txn::beat_addr(t.addr, rlen, rsize, BURST_INCR_C, n);
      mask = bsn_axi_txn::lane_mask(t.addr, rlen, rsize, BURST_INCR_C, n, t.bus_bytes);
      for (int unsigned l = 0; l < t.bus_bytes; l++)
      if (mask[l]) begin
        tb_addr_t a = bsn_axi_txn::lane_addr(ba, l, t.bus_bytes);
        d[l*8+:8] = t.amo_old.exists(a) ? t.amo_old[a] : image.read(a);
      end
      return d;
    end
    for (int unsigned l = 0; l < t.bus_bytes; l++)
    if (mask[l]) d[l*8+:8] = image.read(bsn_axi_txn::lane_addr(ba, l, t.bus_bytes));
    return d;
  endfunction

  // ---- Poison ---------------------------------------------------------------------------------
  // Granule of byte lane l of initiator t's port (a 32-bit or 64-bit port has one).
  function int unsigned ini_gran(bsn_axi_txn t, int unsigned l);
    return (t.bus_bytes <= 8) ? 0 : l / 8;
  endfunction

  // Expected RPOISON of beat n of read t at its initiator port, with the RRESP seen: every
  // granule of the port with an active lane takes the poison that the subordinate gave the
  // 64-bit granule of memory those lanes lie in, plus an injected error on the bytes
  // inj_lo..inj_hi; a beat that is not OKAY or EXOKAY, and a granule with no active lane on a
  // 32-bit or 64-bit port, carries none. care: the granules whose value is specified. may: the
  // granules with no active lane on a 128-bit port that may carry poison (their memory granule
  // is poisoned); with no poison in, every RPOISON output is zero.
  function bit [1:0] exp_rpoison(bsn_axi_txn t, int unsigned n, bit [1:0] resp,
                                 output bit [1:0] care, output bit [1:0] may);
    bit       [1:0] p = '0;
    tb_strb_t       mask;
    tb_addr_t       ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, n);
    void'(exp_rdata(t, n, mask));
    care = (t.bus_bytes <= 8) ? 2'b11 : 2'b00;
    may  = 2'b00;
    if (t.bus_bytes > 8 && (resp inside {RESP_OKAY_C, RESP_EXOKAY_C}))
      for (int unsigned g = 0; g < 2; g++) begin
        tb_addr_t a = (ba & ~tb_addr_t'(t.bus_bytes - 1)) + tb_addr_t'(8 * g);
        may[g] = bsn_axi_poison::r_hit(a) || (a + 7 >= t.inj_lo && a <= t.inj_hi);
      end
    for (int unsigned l = 0; l < t.bus_bytes; l++)
    if (mask[l]) begin
      tb_addr_t    a = bsn_axi_txn::lane_addr(ba, l, t.bus_bytes);
      int unsigned g = ini_gran(t, l);
      care[g] = 1'b1;
      if (!(resp inside {RESP_OKAY_C, RESP_EXOKAY_C})) continue;
      if (bsn_axi_poison::r_hit(a) || (a >= t.inj_lo && a <= t.inj_hi)) p[g] = 1'b1;
    end
    return p;
  endfunction

  // ---- Target port events -----------------------------------------------------------------------
  protected function string legal(bsn_axi_txn obs);
    tb_addr_t lo;
    tb_addr_t hi;
    obs.get_footprint(lo, hi);
    if (obs.burst == 2'b11) return "reserved AxBURST";
    if ((1 << obs.size) > obs.bus_bytes) return "AxSIZE wider than the bus";
    if (obs.burst == BURST_WRAP_C && !(obs.len inside {1, 3, 7, 15}))
      return "WRAP length not 2, 4, 8 or 16";
    if (obs.burst == BURST_WRAP_C && (obs.addr & ((tb_addr_t'(1) << obs.size) - 1)) != 0)
      return "WRAP start not aligned to the size";
    if (obs.burst == BURST_FIXED_C && obs.len > 15) return "FIXED burst over 16 beats";
    if ((lo >> 12) != (hi >> 12)) return "burst crosses a 4 KB boundary";
    if (obs.lock && obs.len > 15) return "exclusive burst over 16 beats";
    return "";
  endfunction

  // A width converter may pack a burst into wider beats: the target access may then cover the
  // whole bus words at both ends of the initiator's byte range (strobes stay exact).
  protected function void widen(ref tb_addr_t lo, ref tb_addr_t hi, input int unsigned bus_bytes);
    lo = lo & ~tb_addr_t'(bus_bytes - 1);
    hi = hi | tb_addr_t'(bus_bytes - 1);
  endfunction

  // Attributes of initiator transaction a as issued at target tgt (obs): a monitor target
  // issues exclusive accesses as ordinary ones.
  protected function bit attr_eq(bsn_axi_txn a, bsn_axi_txn obs, int unsigned tgt);
    bit lock = a.lock && !cfg.tgt_excl_mon(tgt);
    return a.qos == obs.qos && a.prot == obs.prot && lock == obs.lock && a.cache == obs.cache;
  endfunction

  function void tgt_ar(int unsigned tgt, bsn_axi_txn obs);
    tb_addr_t lo;
    tb_addr_t hi;
    string    why = legal(obs);
    bit       covered = 1'b0;
    bit       attr_ok = 1'b0;
    n_tgt_rd++;
    obs.get_footprint(lo, hi);
    if (decode(obs.addr) != int'(tgt))
      err($sformatf("target %0d: read %s decodes to target %0d", tgt, obs.sprint(), decode(obs.addr)
          ));
    if (why != "") err($sformatf("target %0d: illegal read %s: %s", tgt, obs.sprint(), why));
    if (out_rd.exists(tgt))
      foreach (out_rd[tgt][k]) begin
        tb_addr_t rlo;
        tb_addr_t rhi;
        out_rd[tgt][k].get_footprint(rlo, rhi);
        widen(rlo, rhi, obs.bus_bytes);
        if (rlo <= lo && hi <= rhi) begin
          covered = 1'b1;
          if (attr_eq(out_rd[tgt][k], obs, tgt)) begin
            attr_ok = 1'b1;
            break;
          end
        end
      end
    // The read of an atomic that the target NI's atomic unit executes.
    if (!covered && line_wr.exists(
            lo >> LINE_SH
        ) && is_amo(
            line_wr[lo>>LINE_SH]
        ) && cfg.tgt_amo_unit(
            tgt
        )) begin
      bsn_axi_txn a = line_wr[lo>>LINE_SH];
      tb_addr_t   alo;
      tb_addr_t   ahi;
      a.get_footprint(alo, ahi);
      widen(alo, ahi, obs.bus_bytes);
      covered = (alo <= lo && hi <= ahi);
      attr_ok = a.qos == obs.qos && a.prot == obs.prot && !obs.lock;
    end
    if (!covered)
      err($sformatf(
          "target %0d: read %s is part of no outstanding initiator read", tgt, obs.sprint()));
    else if (!attr_ok)
      err($sformatf(
          "target %0d: read %s: QoS/prot/lock/cache match no covering initiator read",
          tgt,
          obs.sprint()
          ));
  endfunction

  function void tgt_aw(int unsigned tgt, bsn_axi_txn obs);
    tb_addr_t   lo;
    tb_addr_t   hi;
    tb_addr_t   olo;
    tb_addr_t   ohi;
    bsn_axi_txn o;
    string      why = legal(obs);
    n_tgt_wr++;
    obs.get_footprint(lo, hi);
    if (decode(obs.addr) != int'(tgt))
      err($sformatf(
          "target %0d: write %s decodes to target %0d", tgt, obs.sprint(), decode(obs.addr)));
    if (why != "") err($sformatf("target %0d: illegal write %s: %s", tgt, obs.sprint(), why));
    if (!line_wr.exists(lo >> LINE_SH)) begin
      err($sformatf(
          "target %0d: write %s is part of no outstanding initiator write", tgt, obs.sprint()));
      return;
    end
    o = line_wr[lo>>LINE_SH];
    o.get_footprint(olo, ohi);
    widen(olo, ohi, obs.bus_bytes);
    if (lo < olo || hi > ohi)
      err($sformatf(
          "target %0d: write %s exceeds the initiator write %s", tgt, obs.sprint(), o.sprint()));
    if (o.tgt_skip)
      err($sformatf(
          "target %0d: write %s issued for the failed exclusive write %s",
          tgt,
          obs.sprint(),
          o.sprint()
          ));
    if (is_amo(o)) begin
      bit [5:0] atop = cfg.tgt_amo_unit(tgt) ? 6'd0 : o.atop;
      if (obs.atop != atop || obs.lock || o.qos != obs.qos || o.prot != obs.prot)
        err($sformatf(
            "target %0d: write %s: AWATOP/QoS/prot/lock differ from atomic %s",
            tgt,
            obs.sprint(),
            o.sprint()
            ));
    end else if (obs.atop != 0)
      err($sformatf("target %0d: write %s carries AWATOP for %s", tgt, obs.sprint(), o.sprint()));
    else if (!attr_eq(o, obs, tgt))
      err($sformatf(
          "target %0d: write %s: QoS/prot/lock/cache differ from initiator write %s",
          tgt,
          obs.sprint(),
          o.sprint()
          ));
  endfunction

  function void tgt_w_beat(int unsigned tgt, bsn_axi_txn aw, int unsigned n);
    tb_addr_t ba = bsn_axi_txn::beat_addr(aw.addr, aw.len, aw.size, aw.burst, n);
    tb_strb_t lanes = bsn_axi_txn::lane_mask(aw.addr, aw.len, aw.size, aw.burst, n, aw.bus_bytes);
    bit [1:0] exp_p = '0;
    bsn_axi_txn owner = null;
    // A one-transfer AtomicCompare strobes its whole container, below its address too.
    if (bsn_axi_amo_alu::is_compare(aw.atop) && aw.len == 0) begin
      tb_addr_t cont = aw.addr & ~((tb_addr_t'(1) << aw.size) - 1);
      lanes = bsn_axi_txn::lane_mask(cont, 0, aw.size, BURST_INCR_C, 0, aw.bus_bytes);
    end
    if ((aw.strb[n] & ~lanes) != 0)
      err($sformatf(
          "target %0d: W beat %0d of %s strobes %h outside its byte lanes %h",
          tgt,
          n,
          aw.sprint(),
          aw.strb[n],
          lanes
          ));
    for (int unsigned l = 0; l < aw.bus_bytes; l++) begin
      tb_addr_t         a;
      bsn_axi_txn       o;
      bit         [7:0] v;
      bit         [7:0] e;
      bit               p;
      if (!aw.strb[n][l]) continue;
      a = bsn_axi_txn::lane_addr(ba, l, aw.bus_bytes);
      v = aw.data[n][l*8+:8];
      if (!line_wr.exists(a >> LINE_SH)) begin
        err($sformatf("target %0d: byte %010h written, no initiator write outstanding there", tgt, a
            ));
        continue;
      end
      o = line_wr[a>>LINE_SH];
      if (owner == null) owner = o;
      if (!o.exp_pop(a, e, p)) begin
        err($sformatf(
            "target %0d: byte %010h written but not strobed (or written twice) by %s",
            tgt,
            a,
            o.sprint()
            ));
        continue;
      end
      if (e != v)
        err($sformatf(
            "target %0d: byte %010h = %02h, initiator %0d wrote %02h (%s)",
            tgt,
            a,
            v,
            o.ini,
            e,
            o.sprint()
            ));
      n_bytes_chk++;
      // The target bus granule of this byte carries the poison of the initiator granule.
      if (p) exp_p[l/8] = 1'b1;
    end
    if (owner != null) begin
      int unsigned k = tgt_w_seen.exists(owner.uid) ? tgt_w_seen[owner.uid] : 0;
      if (k == 0 && owner.inj_gran >= 0) exp_p[owner.inj_gran] = 1'b1;
      tgt_w_seen[owner.uid] = k + 1;
    end
    if (pois_chk) begin
      for (int unsigned g = 0; g < bsn_axi_poison::grans(aw.bus_bytes); g++) begin
        if (aw.wpois[n][g]) n_pois_w++;
        if (aw.wpois[n][g] != exp_p[g])
          err($sformatf(
              "target %0d: W beat %0d of %s: WPOISON[%0d] = %0d, expected %0d (%s)",
              tgt,
              n,
              aw.sprint(),
              g,
              aw.wpois[n][g],
              exp_p[g],
              owner == null ? "no strobed byte" : owner.sprint()
              ));
      end
      if (aw.bus_bytes <= 8 && aw.wpois[n][1])
        err($sformatf(
            "target %0d: W beat %0d of %s: WPOISON[1] set on a 64-bit port", tgt, n, aw.sprint()));
    end
  endfunction

  // ---- Reset and end of test --------------------------------------------------------------------
  // A reset drops every outstanding transaction. A write that was on its way may have landed in
  // part: its bytes are taken from the subordinate memory; every other byte must still match.
  function void reset_flush();
    foreach (out_all[u]) begin
      bsn_axi_txn t = out_all[u];
      if (t.dir == AXI_WR && t.tgt >= 0) begin
        foreach (t.fin_bytes[a]) image.write(a, tgt_mem[t.tgt].read(a));
        n_resync++;
      end
    end
    out_all.delete();
    pend_rd.delete();
    pend_wr.delete();
    out_rd.delete();
    line_rd.delete();
    line_intent.delete();
    line_wr.delete();
    excl.flush();
    mcast.flush();
    blk_ex.delete();
    blk_wr.delete();
    foreach (ini_out[i]) ini_out[i] = 0;
    qos.reset_flush();
  endfunction

  function int unsigned outstanding();
    return out_all.num();
  endfunction

  function void dump_outstanding(int unsigned max_lines = 20);
    int unsigned k = 0;
    foreach (out_all[u]) begin
      if (k++ >= max_lines) break;
      $display("  outstanding: ini %0d tgt %0d %s addr-phase %0s", out_all[u].ini, out_all[u].tgt,
               out_all[u].sprint(), out_all[u].t_addr != 0 ? "done" : "not done");
    end
  endfunction

  function void final_check();
    int unsigned bad = 0;
    if (out_all.num() != 0) begin
      err($sformatf("%0d transactions never completed", out_all.num()));
      dump_outstanding();
    end
    foreach (image.bytes[a]) begin
      int t = decode(a);
      if (t < 0) continue;
      if (tgt_mem[t].read(a) != image.bytes[a]) begin
        if (bad++ < 10)
          err($sformatf(
              "end of test: target %0d memory %010h = %02h, expected %02h",
              t,
              a,
              tgt_mem[t].read(
                  a
              ),
              image.bytes[a]
              ));
      end
    end
    foreach (tgt_mem[t])
    foreach (tgt_mem[t].bytes[a]) begin
      if (decode(a) != t) begin
        if (bad++ < 10) err($sformatf("end of test: target %0d holds foreign byte %010h", t, a));
      end else if (tgt_mem[t].bytes[a] != image.read(a)) begin
        if (bad++ < 10)
          err($sformatf(
              "end of test: target %0d byte %010h = %02h, expected %02h",
              t,
              a,
              tgt_mem[t].bytes[a],
              image.read(
                  a
              )
              ));
      end
    end
    if (bad != 0) err($sformatf("end of test: %0d memory bytes differ from the model", bad));
    mcast.final_check();
    // Regulated bandwidth and outstanding limits of every initiator with a programmed set.
    void'(qos.check());
  endfunction
endclass
