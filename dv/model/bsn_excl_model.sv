// bsn_excl_model: the exclusive-access state of every target, from the target NI document
// (Exclusive accesses) and the AMBA AXI4 rules, for the reference model.
// A thread is (initiator, AXI ID). Each target keeps a table of EXCL_ENTRIES threads; an
// exclusive read sets its thread's entry (or takes a new one: invalid first, else the oldest set,
// at a pass-through target the oldest not busy) and its reservation (byte range).
// - Pass-through target: the reservation is the subordinate's, under the entry's slot ID; a
//   write that changes memory clears every reservation whose bytes it overlaps (the subordinate
//   agent's monitor); an exclusive write of a thread with an entry is issued and succeeds only on
//   a reservation of exactly its bytes; one without an entry is not issued (OKAY).
// - Monitor target: the target NI's reservation; every issued write clears each reservation in a
//   128-byte block it touches; an exclusive write that matches is issued (EXOKAY), else it is not
//   issued (OKAY) and changes nothing.
// Order. Writes and exclusives of one 128-byte block are admitted one at a time (the fabric model
// keeps them apart), so clears and matches are applied in the order the target sees them. Entry
// replacement depends on the order in which exclusive reads of different threads reach the
// target: the model replaces only an entry that was certainly set before every other one (its
// read completed before the others' were admitted) and, at a pass-through target, with no other
// exclusive outstanding there; a read that replaces a thread's entry and an exclusive write of
// that thread are not admitted together (blocked()), since which of them reaches the target
// first decides the write; nor are an exclusive write and the next exclusive read of its own
// thread, for the same reason. Otherwise it keeps every entry it cannot rule out (more than the
// table holds): while it holds more, an exclusive write whose thread it holds with a matching
// reservation may succeed or fail (resolved at its B, a failure removing the entry).
class bsn_excl_model;
  bsn_noc_cfg cfg;
  bit excl_en = 1'b1;  // pass-through subordinates support exclusives
  bsn_excl_entry ent[int][$];  // per target, oldest set first
  bsn_excl_entry rd_ent[int unsigned];  // entry set by an outstanding exclusive read (uid)
  int unsigned out[int];  // exclusives outstanding per target
  int unsigned wr_out[int];  // key tgt * 65536 + thread: exclusive writes outstanding
  int unsigned evict[int];  // same key: the read that replaced the thread's entry, outstanding
  int evict_of[int unsigned];  // that key, by the read's uid
  longint ev;  // event counter
  int unsigned n_ambig;  // replacements the model could not order
  localparam longint OPEN = 64'h7fff_ffff_ffff_ffff;
  localparam int unsigned BLK_SH = 7;  // 128-byte reservation granule of a monitor target

  function new(bsn_noc_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void flush();
    ent.delete();
    rd_ent.delete();
    out.delete();
    wr_out.delete();
    evict.delete();
    evict_of.delete();
  endfunction

  protected function int key_of(int tgt, bsn_axi_txn t);
    return tgt * 65536 + thread(t);
  endfunction

  protected function int thread(bsn_axi_txn t);
    return t.ini * 256 + int'(t.id);
  endfunction

  protected function int find(int tgt, int th);
    if (!ent.exists(tgt)) return -1;
    foreach (ent[tgt][k]) if (ent[tgt][k].thread == th) return k;
    return -1;
  endfunction

  // The model knows which threads hold entries at tgt.
  function bit certain(int tgt);
    return !ent.exists(tgt) || ent[tgt].size() <= cfg.excl_entries;
  endfunction

  function int unsigned entries(int tgt);
    return ent.exists(tgt) ? ent[tgt].size() : 0;
  endfunction

  protected function int unsigned outstanding(int tgt);
    return out.exists(tgt) ? out[tgt] : 0;
  endfunction

  // Index of the entry that was certainly set before every other one, or -1.
  protected function int oldest(int tgt);
    int     k0 = -1;
    longint first = OPEN;
    foreach (ent[tgt][k])
    if (ent[tgt][k].set_lo < first) begin
      first = ent[tgt][k].set_lo;
      k0    = k;
    end
    if (k0 < 0 || ent[tgt][k0].set_hi == OPEN) return -1;
    foreach (ent[tgt][k]) if (k != k0 && ent[tgt][k].set_lo < ent[tgt][k0].set_hi) return -1;
    return k0;
  endfunction

  // Entry that the exclusive read t replaces at tgt for certain, or -1 (none, or not known).
  protected function int victim(int tgt, bsn_axi_txn t);
    if (find(tgt, thread(t)) >= 0 || entries(tgt) != cfg.excl_entries) return -1;
    if (!cfg.tgt_excl_mon(tgt) && outstanding(tgt) != 0) return -1;
    return oldest(tgt);
  endfunction

  // t must wait: a read that would replace the entry of a thread with an exclusive write
  // outstanding, or a write of a thread whose entry a read still outstanding replaced.
  function bit blocked(int tgt, bsn_axi_txn t);
    int v;
    if (t.dir == AXI_WR) return evict.exists(key_of(tgt, t));
    // AXI orders no read after a write: a thread's next exclusive read can reach the target
    // before its outstanding exclusive write and move the reservation, failing that write.
    if (wr_out.exists(key_of(tgt, t))) return 1'b1;
    v = victim(tgt, t);
    return v >= 0 && wr_out.exists(tgt * 65536 + ent[tgt][v].thread);
  endfunction

  // An exclusive read t of [lo, hi] admitted to tgt.
  function void read(int tgt, bsn_axi_txn t, tb_addr_t lo, tb_addr_t hi);
    int            k = find(tgt, thread(t));
    bsn_excl_entry e;
    ev++;
    if (k >= 0) begin
      e = ent[tgt][k];
      ent[tgt].delete(k);
    end else begin
      if (entries(tgt) >= cfg.excl_entries) begin
        int v = victim(tgt, t);
        if (v >= 0) begin
          int vkey = tgt * 65536 + ent[tgt][v].thread;
          evict[vkey]     = t.uid;
          evict_of[t.uid] = vkey;
          ent[tgt].delete(v);
        end else n_ambig++;
      end
      e        = new();
      e.thread = thread(t);
    end
    e.resv   = 1'b1;
    e.lo     = lo;
    e.hi     = hi;
    e.set_lo = ev;
    e.set_hi = OPEN;
    ent[tgt].push_back(e);
    rd_ent[t.uid] = e;
    out[tgt]      = outstanding(tgt) + 1;
  endfunction

  // Completion of an exclusive read.
  function void read_done(bsn_axi_txn t);
    ev++;
    if (evict_of.exists(t.uid)) begin
      int vkey = evict_of[t.uid];
      if (evict.exists(vkey) && evict[vkey] == t.uid) evict.delete(vkey);
      evict_of.delete(t.uid);
    end
    if (rd_ent.exists(t.uid)) begin
      rd_ent[t.uid].set_hi = ev;
      rd_ent.delete(t.uid);
    end
    if (out.exists(t.tgt) && out[t.tgt] != 0) out[t.tgt]--;
  endfunction

  // A write that changes memory at tgt (monitor target: every issued write) clears reservations.
  function void clear(int tgt, tb_addr_t lo, tb_addr_t hi);
    bit mon = cfg.tgt_excl_mon(tgt);
    if (!ent.exists(tgt)) return;
    foreach (ent[tgt][k]) begin
      bsn_excl_entry e = ent[tgt][k];
      if (!e.resv) continue;
      if (mon ? ((e.lo >> BLK_SH) >= (lo >> BLK_SH) && (e.lo >> BLK_SH) <= (hi >> BLK_SH)) :
          (e.lo <= hi && lo <= e.hi))
        e.resv = 1'b0;
    end
  endfunction

  // An exclusive write t of [lo, hi] admitted to tgt: its expected response, whether it changes
  // memory and whether it reaches the subordinate.
  function void write(int tgt, bsn_axi_txn t, tb_addr_t lo, tb_addr_t hi);
    int k = find(tgt, thread(t));
    bit mon = cfg.tgt_excl_mon(tgt);
    bit match = (k >= 0) && ent[tgt][k].resv && ent[tgt][k].lo == lo && ent[tgt][k].hi == hi;
    t.exp_resp             = RESP_OKAY_C;
    out[tgt]               = outstanding(tgt) + 1;
    wr_out[key_of(tgt, t)] = (wr_out.exists(key_of(tgt, t)) ? wr_out[key_of(tgt, t)] : 0) + 1;
    if (k < 0) t.tgt_skip = 1'b1;
    else if (match && certain(tgt)) begin
      t.exp_resp    = RESP_EXOKAY_C;
      t.updates_mem = 1'b1;
      clear(tgt, lo, hi);
    end else if (match) t.exp_either = 1'b1;
    else if (mon) t.tgt_skip = 1'b1;
    else if (!certain(tgt)) t.tgt_write_opt = 1'b1;
    // An unknown outcome: the bytes may or may not reach the subordinate.
    if (t.exp_either) t.tgt_write_opt = 1'b1;
  endfunction

  // The B of an exclusive write.
  function void write_done(bsn_axi_txn t);
    tb_addr_t lo;
    tb_addr_t hi;
    if (out.exists(t.tgt) && out[t.tgt] != 0) out[t.tgt]--;
    if (wr_out.exists(key_of(t.tgt, t))) begin
      if (wr_out[key_of(t.tgt, t)] <= 1) wr_out.delete(key_of(t.tgt, t));
      else wr_out[key_of(t.tgt, t)]--;
    end
    if (!t.exp_either) return;
    t.get_footprint(lo, hi);
    t.updates_mem = (t.bresp == RESP_EXOKAY_C);
    if (t.updates_mem) clear(t.tgt, lo, hi);
    else begin
      int k = find(t.tgt, thread(t));
      if (k >= 0) ent[t.tgt].delete(k);
    end
  endfunction
endclass
