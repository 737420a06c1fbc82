// mcast_narrow: narrow multicast INCR writes of several beats (multicast specification, Address
// window and groups: the slot offset aligned to 8 bytes is the address at every destination's
// invalidation port and no written byte changes its place; Initiator NI, Limit and error
// cases). Every group's set is every invalidation node. Cases: at server-mesh initiator 5
// (128-bit, the flit width) AWADDR slot 7 + 0x60, AWLEN 1, AWSIZE 2, AWCACHE 3, and initiator 0
// (64-bit, through the upsizer) non-modifiable AWADDR slot 0 + 0x08, AWLEN 2, AWSIZE 1, with
// their modifiable / non-modifiable twins; at edge-pair the same shapes from initiator 0
// (64-bit, the flit width), 2 (32-bit, upsizer) and 1 (128-bit, downsizer); then +txns random
// narrow INCR writes (random initiator, size below the flit width, 2 to 8 beats, start, strobes,
// AWCACHE[1]). Each case runs alone on a cleared error log with the MCAST_ERR interrupt
// enabled; its expected outcome comes from expected() (the document's error table):
// - written: B OKAY, every invalidation port gets one copy whose strobed bytes are exactly the
//   initiator's, each at its own slot offset (the multicast model's byte map, address, strobe
//   and data per byte; a byte at another offset or one never written fails), and the log stays
//   empty;
// - format error: B SLVERR, the error log holds the write with ERR_KIND_MCAST_FMT (address, ID,
//   direction, initiator, count 1) and the MCAST_ERR interrupt, and no invalidation port sees a
//   write.
class bsn_test_mcast_narrow extends bsn_test_mcast_base;
  typedef enum {
    NARROW_WRITTEN,
    NARROW_FMT_ERR
  } narrow_exp_e;

  // How the width adapter brings a narrow write to the initiator NI.
  typedef enum {
    PATH_FLIT,       // port at the flit width
    PATH_UP_PACKED,  // narrower port, modifiable INCR: packed into flit words
    PATH_UP_BEATS,   // narrower port, not modifiable: beat by beat
    PATH_DOWN        // wider port (downsizer)
  } narrow_path_e;

  int unsigned n_written;
  int unsigned n_refused;

  function new(bsn_top_env env);
    super.new("mcast_narrow", env, 8);
  endfunction

  virtual function void configure();
    mcast_setup();
    env.wd.max_cycles = 4000000;
  endfunction

  function narrow_path_e path_of(bsn_axi_txn t);
    int unsigned fb = cfg.flit_w / 8;
    if (t.bus_bytes == fb) return PATH_FLIT;
    if (t.bus_bytes > fb) return PATH_DOWN;
    return t.cache[1] ? PATH_UP_PACKED : PATH_UP_BEATS;
  endfunction

  // The expected outcome of narrow INCR write t (within its slot, not exclusive, not atomic),
  // from the multicast document's error table. Align this table with the document: a case the
  // table makes a format error returns NARROW_FMT_ERR.
  function narrow_exp_e expected(bsn_axi_txn t);
    int unsigned fb = cfg.flit_w / 8;
    int unsigned ni_bytes;
    // Table row: more than VC_DEPTH-1 beats at the NI (flit width, after an upsizer or
    // downsizer).
    if (env.model.mcast.ni_beats(t) > cfg.vc_depth - 1) return NARROW_FMT_ERR;
    // Table row: narrow (AWSIZE at the NI below the flit width) past one NI beat. The upsizer
    // packs a modifiable INCR write into flit words; the downsizer passes a beat no wider than
    // the flit as it is.
    case (path_of(
        t
    ))
      PATH_UP_PACKED: ni_bytes = fb;
      PATH_UP_BEATS: ni_bytes = 1 << t.size;
      default: ni_bytes = ((1 << t.size) > fb) ? fb : (1 << t.size);
    endcase
    if (ni_bytes < fb && env.model.mcast.ni_beats(t) > 1) return NARROW_FMT_ERR;
    return NARROW_WRITTEN;
  endfunction

  function string path_name(narrow_path_e p);
    case (p)
      PATH_FLIT: return "flit width";
      PATH_UP_PACKED: return "upsizer, modifiable";
      PATH_UP_BEATS: return "upsizer, not modifiable";
      default: return "downsizer";
    endcase
  endfunction

  // A narrow INCR write of initiator i at slot offset ofs of group g.
  function bsn_axi_txn make_narrow(int unsigned i, int unsigned g, tb_addr_t ofs, bit [7:0] len,
                                   bit [2:0] size, bit [3:0] cache, int unsigned strb_pct);
    bsn_mcast_seq s = mcast_traffic(i, 0);
    bsn_axi_txn   t = s.directed(AXI_WR, env.model.mcast.slot_base(g) + ofs, len, size, 1'b0, 8'd1);
    t.cache            = cache;
    t.partial_strb_pct = strb_pct;
    t.fill_write_data();
    return t;
  endfunction

  // Strobed bytes of t.
  function int unsigned strobed(bsn_axi_txn t);
    int unsigned n = 0;
    foreach (t.strb[b]) n += $countones(t.strb[b]);
    return n;
  endfunction

  function int unsigned copies_seen();
    int unsigned n = 0;
    foreach (env.mcast_sb.n_aw[k]) n += env.mcast_sb.n_aw[k];
    return n;
  endfunction

  // Run one case alone and check its outcome.
  task run_case(int unsigned i, bsn_axi_txn t, string what);
    bsn_mcast_seq s = mcast_traffic(i, 0);
    narrow_exp_e e = expected(t);
    int unsigned n_dest = cfg.inv_nodes.size();
    int unsigned c0 = copies_seen();
    longint b0 = env.model.mcast.n_bytes_chk;
    bit ok;
    bit [31:0] st;
    bit err;
    string d = $sformatf("initiator %0d (%s), %s: %s", i, path_name(path_of(t)), what, t.sprint());
    mc.clear_log();
    s.place(t, ok, 1'b1);
    if (!ok) begin
      bsn_tb_log::error(name, $sformatf("%s: not admitted by the model", d));
      return;
    end
    if (e == NARROW_FMT_ERR && t.exp_resp == RESP_OKAY_C) env.model.mcast.refuse(t);
    if (e == NARROW_WRITTEN && t.exp_resp != RESP_OKAY_C)
      bsn_tb_log::error(name, $sformatf(
                        "%s: test error: the model refuses a case the table performs", d));
    s.send_one(t);
    s.wait_done(t);
    env.wait_idle(100000, 40);
    bsn_tb_log::info(
        name, $sformatf(
        "%s: BRESP %0d, %s expected", d, t.bresp, (e == NARROW_WRITTEN) ? "written" : "format error"
        ));
    if (e == NARROW_FMT_ERR) begin
      mc.check_log(t, bsn_pkg::ERR_KIND_MCAST_FMT, d);
      if (copies_seen() != c0)
        bsn_tb_log::error(
            name, $sformatf(
            "%s: %0d writes at the invalidation ports for a refused write", d, copies_seen() - c0));
      n_refused++;
      return;
    end
    if (copies_seen() != c0 + n_dest)
      bsn_tb_log::error(name, $sformatf(
                        "%s: %0d copies at the invalidation ports, %0d destinations",
                        d,
                        copies_seen() - c0,
                        n_dest
                        ));
    if (env.model.mcast.n_bytes_chk - b0 != longint'(strobed(t) * n_dest))
      bsn_tb_log::error(name, $sformatf(
                        "%s: %0d bytes in place at the invalidation ports, %0d strobed x %0d",
                        d,
                        env.model.mcast.n_bytes_chk - b0,
                        strobed(
                            t
                        ),
                        n_dest
                        ));
    env.apb.read(bsn_regs_pkg::REG_ERR_STATUS, st, err);
    if (st[bsn_regs_pkg::ERR_STATUS_VALID_LSB])
      bsn_tb_log::error(name, $sformatf("%s: error log %08h after a performed write", d, st));
    n_written++;
  endtask

  // A random narrow INCR write: size below the flit width and at most the port, 2 to 8 beats
  // within the NI limit where the path allows it, within its slot.
  function bsn_axi_txn rand_case(output int unsigned i);
    int unsigned fb = cfg.flit_w / 8;
    int unsigned bus;
    int unsigned smax;
    int unsigned sz;
    int unsigned len;
    tb_addr_t    slot = tb_addr_t'(1) << env.model.mcast.slot_log2;
    tb_addr_t    ofs;
    bsn_axi_txn  t;
    i = $urandom_range(cfg.num_ini - 1);
    bus = cfg.ini_bus_bytes(i);
    smax = bsn_axi_txn::clog2_bytes((bus < fb) ? bus : fb / 2);
    sz = $urandom_range(smax);
    len = $urandom_range(7, 1);
    ofs = tb_addr_t'($urandom_range(int'(slot) - (len + 1) * (1 << sz)));
    ofs = ofs & ~tb_addr_t'((1 << sz) - 1);
    t = make_narrow(
        i,
        $urandom_range(
            cfg.mcast_groups - 1
        ),
        ofs,
        8'(len),
        3'(sz),
        $urandom_range(
            1
        ) ? 4'b0011 : 4'b0000,
        50
    );
    while (t.len > 1 && env.model.mcast.ni_beats(
        t
    ) > cfg.vc_depth - 1) begin
      t.len = t.len - 1;
      t.fill_write_data();
    end
    return t;
  endfunction

  virtual task body();
    bsn_axi_txn t;
    if (!have_inv_ports()) return;
    for (int unsigned g = 0; g < cfg.mcast_groups; g++) set_group(g, env.model.mcast.valid_mask());
    if (cfg.name == "server-mesh") begin
      t = make_narrow(5, 7, 'h60, 8'd1, 3'd2, 4'b0011, 0);
      run_case(5, t, "two 4-byte beats at 0x60");
      t = make_narrow(5, 7, 'h60, 8'd1, 3'd2, 4'b0000, 0);
      run_case(5, t, "two 4-byte beats at 0x60, not modifiable");
      t = make_narrow(0, 0, 'h08, 8'd2, 3'd1, 4'b0000, 0);
      run_case(0, t, "three 2-byte beats at 0x08, not modifiable");
      t = make_narrow(0, 0, 'h08, 8'd2, 3'd1, 4'b0011, 0);
      run_case(0, t, "three 2-byte beats at 0x08");
    end else begin
      t = make_narrow(0, 7, 'h60, 8'd1, 3'd2, 4'b0011, 0);
      run_case(0, t, "two 4-byte beats at 0x60");
      t = make_narrow(0, 7, 'h60, 8'd1, 3'd2, 4'b0000, 0);
      run_case(0, t, "two 4-byte beats at 0x60, not modifiable");
      t = make_narrow(2, 0, 'h08, 8'd2, 3'd1, 4'b0000, 0);
      run_case(2, t, "three 2-byte beats at 0x08, not modifiable");
      t = make_narrow(2, 0, 'h08, 8'd2, 3'd1, 4'b0011, 0);
      run_case(2, t, "three 2-byte beats at 0x08");
      t = make_narrow(2, 3, 'h60, 8'd1, 3'd2, 4'b0011, 0);
      run_case(2, t, "two 4-byte beats at 0x60");
      t = make_narrow(1, 5, 'h60, 8'd1, 3'd2, 4'b0011, 0);
      run_case(1, t, "two 4-byte beats at 0x60");
      t = make_narrow(1, 5, 'h6c, 8'd0, 3'd2, 4'b0011, 0);
      run_case(1, t, "one 4-byte beat at 0x6c");
    end
    for (int unsigned k = 0; k < txns; k++) begin
      int unsigned i;
      t = rand_case(i);
      run_case(i, t, $sformatf("random case %0d", k));
    end
  endtask

  virtual function void check();
    $display("MEASURE mcast_narrow %0d narrow writes written in place, %0d refused", n_written,
             n_refused);
    env.model.mcast.report();
  endfunction
endclass
