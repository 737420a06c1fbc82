// bsn_top_traffic_seq: model-aware constrained-random AXI traffic of one initiator.
// Function: num_txns transactions, each randomized once from the knobs in proto, sent to a
// random allowed target (or, with unmapped_pct, to an unmapped page): writes to the initiator's
// own pages of that target, reads to any page of it (own pages with own_read_pct). Each is
// admitted by the model before it is sent; on a conflict with outstanding traffic another page
// is tried. At most max_out transactions are outstanding. With excl_pair_pct an exclusive read
// is followed, once it has completed, by the exclusive write of the same bytes. With err_pct a
// transaction goes to one of the target's SLVERR pages. Setting stop ends body() early (reset
// under traffic); a transaction admitted but not yet sent is then withdrawn from the model.
class bsn_top_traffic_seq extends bsn_axi_seq;
  bsn_fabric_model model;
  int unsigned     ini;
  int unsigned     num_txns                                          = 20;
  int unsigned     write_pct                                         = 50;
  int unsigned     unmapped_pct                                      = 0;
  int unsigned     own_read_pct                                      = 30;
  int unsigned     excl_pair_pct                                     = 0;
  int unsigned     err_pct                                           = 0;
  bit              stop;
  int unsigned     max_out                                           = 16;
  int unsigned     gap_max                                           = 3;
  int              tgts         [$];  // allowed targets, empty: all
  bsn_axi_txn      proto;
  bsn_axi_txn      sent         [$];

  function new(string name, bsn_axi_mgr_agent agent, bsn_fabric_model model, int unsigned ini,
               int unsigned bus_bytes);
    super.new(name, agent);
    this.model      = model;
    this.ini        = ini;
    proto           = new();
    proto.bus_bytes = bus_bytes;
    proto.id_hi     = (1 << model.cfg.axi_id_w) - 1;
    if (proto.id_hi > 15) proto.id_hi = 15;
  endfunction

  // One randomize() of the generator proto (its knobs), returned as a new transaction.
  function bsn_axi_txn make(axi_dir_e dir, bit force_excl = 1'b0);
    int unsigned excl = proto.excl_pct;
    bsn_axi_txn  t;
    proto.dir = dir;
    proto.ini = int'(ini);
    if (force_excl) proto.excl_pct = 100;
    if (!proto.randomize()) bsn_tb_log::error(name, "randomize() failed");
    proto.excl_pct = excl;
    t              = proto.clone();
    if (dir == AXI_RD) begin
      t.data.delete();
      t.strb.delete();
    end
    return t;
  endfunction

  function int pick_tgt();
    if (tgts.size() != 0) return tgts[$urandom_range(tgts.size()-1)];
    return $urandom_range(model.cfg.num_tgt - 1);
  endfunction

  // Page base for t: own pages for writes and exclusive accesses.
  function tb_addr_t pick_page(bsn_axi_txn t, bit unmapped, int tgt);
    if (unmapped) return model.unmapped_page();
    if (err_pct != 0 && model.err_pages_of.exists(tgt) && $urandom_range(99) < err_pct)
      return model.err_pages_of[tgt][$urandom_range(model.err_pages_of[tgt].size()-1)];
    if (t.dir == AXI_WR || t.lock || $urandom_range(99) < own_read_pct)
      return model.own_page(ini, tgt);
    return model.any_page(tgt);
  endfunction

  // Place t in a page and admit it; waits while the model reports conflicts. Returns 0 if it
  // was not admitted (stopped, or no free address).
  task place(bsn_axi_txn t, output bit ok, input bit keep_addr = 1'b0);
    bit          unmapped = ($urandom_range(99) < unmapped_pct);
    int          tgt = pick_tgt();
    int unsigned tries = 0;
    tb_addr_t    ofs = t.addr & tb_addr_t'(12'hfff);
    ok = 1'b0;
    if (!keep_addr) t.addr = pick_page(t, unmapped, tgt) + ofs;
    // A read tries other pages; a write keeps its page, whose lines it has marked, and waits
    // for the reads there to complete.
    forever begin
      bit admitted = model.try_reserve(t);
      if (admitted) break;
      tries++;
      if (tries % 4 == 0 || t.dir == AXI_WR) wait_cycles(1);
      if (stop) begin
        model.clear_intent(t);
        return;
      end
      if (tries > 100000) begin
        bsn_tb_log::error(name, $sformatf("no conflict-free address for %s", t.sprint()));
        model.clear_intent(t);
        return;
      end
      if (!keep_addr && t.dir == AXI_RD) t.addr = pick_page(t, unmapped, tgt) + ofs;
    end
    ok = 1'b1;
  endtask

  task wait_room();
    while (model.ini_out[ini] >= max_out && !stop) wait_cycles(1);
  endtask

  // Send an admitted transaction, or withdraw it when the sequence was stopped meanwhile.
  task send_one(bsn_axi_txn t);
    if (stop) begin
      model.cancel(t);
      return;
    end
    agent.send(t);
    sent.push_back(t);
  endtask

  task excl_pair();
    bsn_axi_txn  r = make(AXI_RD, 1'b1);
    bsn_axi_txn  w = new();
    int unsigned waited = 0;
    bit          ok;
    place(r, ok);
    if (!ok) return;
    send_one(r);
    while (r.t_done == 0 && waited < 200000 && !stop) begin
      wait_cycles(1);
      waited++;
    end
    if (stop) return;
    w.copy_req(r);
    w.dir              = AXI_WR;
    w.ini              = int'(ini);
    w.partial_strb_pct = 0;
    w.fill_write_data();
    wait_room();
    place(w, ok, 1'b1);
    if (ok) send_one(w);
  endtask

  virtual task body();
    for (int unsigned k = 0; k < num_txns && !stop; k++) begin
      bsn_axi_txn t;
      bit         ok;
      wait_room();
      if (stop) break;
      if (excl_pair_pct != 0 && $urandom_range(99) < excl_pair_pct) begin
        excl_pair();
        continue;
      end
      t = make(($urandom_range(99) < write_pct) ? AXI_WR : AXI_RD);
      place(t, ok);
      if (ok) send_one(t);
      if (gap_max != 0) wait_cycles($urandom_range(gap_max));
    end
  endtask
endclass
