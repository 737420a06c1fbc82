// bsn_mcast_model: reference model of multicast writes for cache invalidation.
// Function (from the multicast specification): a window of the address map is divided into
// num_groups slots of 2**slot_log2 bytes; an access into slot g addresses group g, whose
// destination set is its programmed node mask over the nodes with an invalidation port.
// - A write into slot g with a non-empty set is delivered once to every destination's
//   invalidation port at the slot offset aligned down to 8 bytes (the address there), each
//   strobed byte at its own slot offset, with AWBURST INCR, AWCACHE 0, AWPROT 0 and AWQOS of the
//   initiator's QoS level; its one B carries the worst destination response (DECERR over SLVERR
//   over OKAY).
// - Errors, nothing reaching any invalidation port: a read in the window DECERR on every beat;
//   SLVERR after the W beats for a write of more than max_ni_beats beats at the flit width, a
//   non-INCR write of more than one beat, one that runs past its slot, an exclusive or an
//   atomic; DECERR after the W beats for a write to a group whose set is empty.
// - The model admits at most one outstanding multicast per 8-byte granule of slot offset (the
//   invalidation ports see slot offsets only), so every copy at a port belongs to exactly one
//   admitted write; copies are matched by destination and offset, data byte by byte; a second
//   copy at one destination is an error, and so is the initiator's B before every destination
//   has had its whole copy.
// Per-ID order of the B against the initiator's other writes is the scoreboard's check (the
// fabric model queues multicast writes with the others). The group masks follow the register
// writes of the test (set_group) at the moment the write is admitted: a test reprograms a group
// only while no write to it is outstanding.
class bsn_mcast_model;
  string name = "mcast_model";
  bit enabled;  // the configuration has a multicast window (set_window)
  tb_addr_t win_base;
  int unsigned win_log2;  // window size, log2 bytes
  int unsigned slot_log2;  // slot size, log2 bytes
  int unsigned num_groups;
  int unsigned max_ni_beats;  // data beats of one multicast packet at the flit width
  int unsigned flit_bytes;
  int unsigned inv_nodes[$];  // nodes with an invalidation port, by port index
  bit [63:0] group_mask[int unsigned];
  // Destination nodes whose invalidation port answers SLVERR (every copy: the ports see slot
  // offsets only, all in one 4 KB page of their subordinate).
  bit dest_err[int unsigned];
  bsn_mcast_rec recs[int unsigned];  // outstanding, by transaction uid
  bsn_mcast_rec gran_rec[tb_addr_t];  // outstanding, by 8-byte granule of slot offset
  // Counts for the report and the tests.
  int unsigned n_admitted;
  int unsigned n_err_read;
  int unsigned n_err_long;
  int unsigned n_err_empty;
  int unsigned n_copies;
  int unsigned n_done;
  longint n_bytes_chk;
  int unsigned copies_per_node[int unsigned];
  int unsigned set_sizes[int unsigned];  // completed multicasts per destination-set size
  int unsigned owed[int unsigned];  // copies the completed writes owed each destination node
  int unsigned last_size;  // destinations of the write b_done last took (0: a refused one)
  bit unroll;  // a fault map is applied: the initiator NIs unroll (for the coverage only)

  localparam int unsigned GRAN_SH = 3;

  protected function void err(string msg);
    bsn_tb_log::error(name, msg);
  endfunction

  // The configuration's multicast window and limits, from the specification.
  function void set_window(tb_addr_t base, int unsigned win_log2, int unsigned num_groups,
                           int unsigned max_ni_beats, int unsigned flit_bytes,
                           int unsigned inv_nodes[$]);
    this.enabled      = 1'b1;
    this.win_base     = base;
    this.win_log2     = win_log2;
    this.num_groups   = num_groups;
    this.slot_log2    = win_log2 - $clog2(num_groups);
    this.max_ni_beats = max_ni_beats;
    this.flit_bytes   = flit_bytes;
    this.inv_nodes    = inv_nodes;
    for (int unsigned g = 0; g < num_groups; g++) group_mask[g] = '0;
  endfunction

  function void set_group(int unsigned g, bit [63:0] mask);
    group_mask[g] = mask;
  endfunction

  // The destination mask a group may hold: only nodes with an invalidation port.
  function bit [63:0] valid_mask();
    bit [63:0] m = '0;
    foreach (inv_nodes[k]) m[inv_nodes[k]] = 1'b1;
    return m;
  endfunction

  function int inv_index(int unsigned node);
    foreach (inv_nodes[k]) if (inv_nodes[k] == node) return k;
    return -1;
  endfunction

  function bit in_window(tb_addr_t a);
    return enabled && (a >> win_log2) == (win_base >> win_log2);
  endfunction

  function int unsigned group_of(tb_addr_t a);
    return int'((a - win_base) >> slot_log2);
  endfunction

  // Slot offset of a window address: the address at an invalidation port.
  function tb_addr_t slot_ofs(tb_addr_t a);
    return a & ((tb_addr_t'(1) << slot_log2) - 1);
  endfunction

  // Base address of slot g.
  function tb_addr_t slot_base(int unsigned g);
    return win_base + (tb_addr_t'(g) << slot_log2);
  endfunction

  function void dest_set(int unsigned g, output int unsigned nodes[$]);
    bit [63:0] m = group_mask[g] & valid_mask();
    nodes.delete();
    for (int unsigned n = 0; n < 64; n++) if (m[n]) nodes.push_back(n);
  endfunction

  // Data beats of t at the flit width, as the width adapter delivers it to the initiator NI:
  // a port at the flit width keeps its beats; a wider port's beats each become as many flit
  // beats as the bytes of the transfer size need (a downsizer); a narrower port packs a
  // modifiable INCR burst into the flit words it spans and passes any other burst beat by beat
  // (an upsizer).
  function int unsigned ni_beats(bsn_axi_txn t);
    int unsigned sz = 1 << t.size;
    if (t.bus_bytes == flit_bytes) return int'(t.len) + 1;
    if (t.bus_bytes > flit_bytes) begin
      int unsigned per = (sz > flit_bytes) ? sz / flit_bytes : 1;
      return (int'(t.len) + 1) * per;
    end
    if (t.burst == BURST_INCR_C && t.cache[1]) begin
      tb_addr_t lo;
      tb_addr_t hi;
      t.get_footprint(lo, hi);
      return int'((hi / flit_bytes) - (lo / flit_bytes)) + 1;
    end
    return int'(t.len) + 1;
  endfunction

  // The write reaches the initiator NI with AWSIZE below the flit width: a port at the flit
  // width with a narrow size, a wider port's narrow beats through the downsizer, or a narrower
  // port's write that the upsizer does not pack (not a modifiable INCR).
  function bit ni_narrow(bsn_axi_txn t);
    int unsigned sz = 1 << t.size;
    if (t.bus_bytes >= flit_bytes) return sz < flit_bytes;
    return !(t.burst == BURST_INCR_C && t.cache[1]);
  endfunction

  function bit dest_errs(int unsigned node, tb_addr_t a);
    return dest_err.exists(node);
  endfunction

  // Admit t (address in the window): its expected response and, for a delivered write, its
  // per-destination bytes. Returns 0 while another multicast write of one of its lines is
  // outstanding (t is not recorded).
  function bit admit(bsn_axi_txn t);
    int unsigned  g = group_of(t.addr);
    int unsigned  nodes                [$];
    tb_addr_t     lo;
    tb_addr_t     hi;
    bsn_mcast_rec r;
    t.tgt         = -1;
    t.updates_mem = 1'b0;
    t.exp_either  = 1'b0;
    t.exp_clear();
    if (t.dir == AXI_RD) begin
      t.exp_resp = RESP_DECERR_C;
      n_err_read++;
      return 1'b1;
    end
    t.get_footprint(lo, hi);
    if (ni_beats(
            t
        ) > max_ni_beats || (t.burst != BURST_INCR_C && t.len != 0) || (ni_narrow(
            t
        ) && ni_beats(
            t
        ) > 1) || group_of(
            hi
        ) != g || !in_window(
            hi
        ) || t.lock || t.atop != 0) begin
      t.exp_resp = RESP_SLVERR_C;
      n_err_long++;
      return 1'b1;
    end
    dest_set(g, nodes);
    if (nodes.size() == 0) begin
      t.exp_resp = RESP_DECERR_C;
      n_err_empty++;
      return 1'b1;
    end
    for (tb_addr_t q = slot_ofs(lo) >> GRAN_SH; q <= slot_ofs(hi) >> GRAN_SH; q++)
    if (gran_rec.exists(q)) return 1'b0;
    r          = new();
    r.txn      = t;
    r.group    = g;
    r.dests    = nodes;
    t.exp_resp = RESP_OKAY_C;
    foreach (nodes[k]) begin
      r.copies[nodes[k]]    = 0;
      r.left[nodes[k]]      = 0;
      r.dest_resp[nodes[k]] = dest_errs(nodes[k], t.addr) ? RESP_SLVERR_C : RESP_OKAY_C;
      if (r.dest_resp[nodes[k]] == RESP_SLVERR_C) t.exp_resp = RESP_SLVERR_C;
    end
    for (int unsigned n = 0; n <= t.len; n++) begin
      tb_addr_t ba = bsn_axi_txn::beat_addr(t.addr, t.len, t.size, t.burst, n);
      for (int unsigned l = 0; l < t.bus_bytes; l++)
      if (t.strb[n][l])
        foreach (nodes[k]) begin
          bit [47:0] key = bsn_mcast_rec::key(
              nodes[k], slot_ofs(bsn_axi_txn::lane_addr(ba, l, t.bus_bytes))
          );
          if (!r.exp_bytes.exists(key)) r.left[nodes[k]]++;
          r.exp_bytes[key] = t.data[n][l*8+:8];
        end
    end
    for (tb_addr_t q = slot_ofs(lo) >> GRAN_SH; q <= slot_ofs(hi) >> GRAN_SH; q++) gran_rec[q] = r;
    recs[t.uid] = r;
    n_admitted++;
    return 1'b1;
  endfunction

  // A test whose document table refuses t as a format error where admit() delivered it: t
  // expects SLVERR, and nothing may reach any invalidation port (a copy then has no record).
  function void refuse(bsn_axi_txn t);
    if (!recs.exists(t.uid)) return;
    drop(recs[t.uid]);
    n_admitted--;
    n_err_long++;
    t.exp_resp = RESP_SLVERR_C;
  endfunction

  // A multicast admitted but never sent.
  function void cancel(bsn_axi_txn t);
    if (recs.exists(t.uid)) drop(recs[t.uid]);
  endfunction

  protected function void drop(bsn_mcast_rec r);
    foreach (gran_rec[q]) if (gran_rec[q] == r) gran_rec.delete(q);
    recs.delete(r.txn.uid);
  endfunction

  // The outstanding record that covers invalidation-port address a (a slot offset).
  protected function bsn_mcast_rec rec_at(tb_addr_t a);
    tb_addr_t q = a >> GRAN_SH;
    return gran_rec.exists(q) ? gran_rec[q] : null;
  endfunction

  // Address phase of a copy at the invalidation port of node.
  function void inv_aw(int unsigned node, bsn_axi_txn obs);
    bsn_mcast_rec r = rec_at(obs.addr);
    n_copies++;
    copies_per_node[node] = (copies_per_node.exists(node) ? copies_per_node[node] : 0) + 1;
    if ((obs.addr >> slot_log2) != 0) begin
      err($sformatf("node %0d: invalidation write %s beyond a slot offset", node, obs.sprint()));
      return;
    end
    if (r == null) begin
      err($sformatf(
          "node %0d: invalidation write %s belongs to no outstanding multicast", node, obs.sprint()
          ));
      return;
    end
    if (!r.has_dest(node)) begin
      err($sformatf(
          "node %0d: copy of %s, but the node is not in group %0d's set",
          node,
          r.txn.sprint(),
          r.group
          ));
      return;
    end
    r.copies[node]++;
    if (r.copies[node] > 1)
      err($sformatf("node %0d: %0d copies of %s", node, r.copies[node], r.txn.sprint()));
    if (obs.addr != (slot_ofs(r.txn.addr) & ~tb_addr_t'(7)))
      err($sformatf(
          "node %0d: copy at %010h of %s, expected its slot offset %03h",
          node,
          obs.addr,
          r.txn.sprint(),
          slot_ofs(
              r.txn.addr
          ) & ~tb_addr_t'(7)
          ));
    if (obs.burst != BURST_INCR_C || obs.cache != 4'd0 || obs.prot != 3'd0 || obs.lock ||
        obs.qos[3:2] != r.txn.qos[3:2])
      err($sformatf(
          "node %0d: copy %s of %s: AWBURST/AWCACHE/AWPROT/AWLOCK/AWQOS not INCR/0/0/0/%0d",
          node,
          obs.sprint(),
          r.txn.sprint(),
          r.txn.qos[3:2] << 2
          ));
  endfunction

  // W beat n of copy aw at the invalidation port of node: every strobed byte must be the one
  // the initiator strobed there, once.
  function void inv_w_beat(int unsigned node, bsn_axi_txn aw, int unsigned n);
    bsn_mcast_rec r = rec_at(aw.addr);
    tb_addr_t     ba = bsn_axi_txn::beat_addr(aw.addr, aw.len, aw.size, aw.burst, n);
    if (r == null || !r.has_dest(node)) return;
    for (int unsigned l = 0; l < aw.bus_bytes; l++) begin
      tb_addr_t        a;
      bit       [47:0] key;
      if (!aw.strb[n][l]) continue;
      a   = bsn_axi_txn::lane_addr(ba, l, aw.bus_bytes);
      key = bsn_mcast_rec::key(node, a);
      if (!r.exp_bytes.exists(key)) begin
        err($sformatf(
            "node %0d: byte %010h written but not strobed (or written twice) by %s",
            node,
            a,
            r.txn.sprint()
            ));
        continue;
      end
      if (r.exp_bytes[key] != aw.data[n][l*8+:8])
        err($sformatf(
            "node %0d: byte %010h = %02h, initiator %0d wrote %02h (%s)",
            node,
            a,
            aw.data[n][l*8+:8],
            r.txn.ini,
            r.exp_bytes[key],
            r.txn.sprint()
            ));
      r.exp_bytes.delete(key);
      r.left[node]--;
      n_bytes_chk++;
    end
  endfunction

  // The response this destination gives for the copy at address a (the invalidation port's
  // subordinate agent asks).
  function bit [1:0] inv_resp(int unsigned node, tb_addr_t a);
    return dest_errs(node, a) ? RESP_SLVERR_C : RESP_OKAY_C;
  endfunction

  // The initiator's B for t (the scoreboard has checked BRESP against t.exp_resp): every
  // destination has had exactly one whole copy.
  function void b_done(bsn_axi_txn t);
    bsn_mcast_rec r;
    last_size = 0;
    if (!recs.exists(t.uid)) return;
    r         = recs[t.uid];
    last_size = r.dests.size();
    foreach (r.dests[k]) begin
      int unsigned d = r.dests[k];
      owed[d] = (owed.exists(d) ? owed[d] : 0) + 1;
      if (r.copies[d] != 1)
        err($sformatf(
            "B of %s with %0d copies at node %0d (one expected)", t.sprint(), r.copies[d], d));
      else if (r.left[d] != 0)
        err($sformatf("B of %s while %0d bytes never reached node %0d", t.sprint(), r.left[d], d));
    end
    set_sizes[r.dests.size()] = (set_sizes.exists(r.dests.size()) ? set_sizes[r.dests.size()] : 0) +
        1;
    n_done++;
    drop(r);
  endfunction

  function void flush();
    recs.delete();
    gran_rec.delete();
  endfunction

  function int unsigned outstanding();
    return recs.num();
  endfunction

  function void final_check();
    foreach (recs[u])
    err($sformatf("end of test: multicast %s never answered", recs[u].txn.sprint()));
  endfunction

  function void report();
    bsn_tb_log::info(name, $sformatf(
                     {
                       "%0d multicast writes completed, %0d copies, %0d bytes checked; ",
                       "errors: %0d reads, %0d refused writes, %0d empty sets"
                     },
                     n_done,
                     n_copies,
                     n_bytes_chk,
                     n_err_read,
                     n_err_long,
                     n_err_empty
                     ));
  endfunction
endclass
