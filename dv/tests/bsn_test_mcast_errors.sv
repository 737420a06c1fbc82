// mcast_errors: the three multicast error cases from every initiator, each logged with its own
// kind. A read in the window: DECERR on every beat. A write longer than the packet limit at the
// flit width (one beat more than the limit; at a port wider than the flit, one full-width beat
// that the downsizer splits): SLVERR after its W beats. A write to a group whose set is empty:
// DECERR after its W beats. No copy reaches any invalidation port (the model flags any copy of
// an erroneous write). After each, the error log holds the access (address, ID, direction,
// initiator) with its kind, and a valid write to a programmed group still works.
class bsn_test_mcast_errors extends bsn_test_mcast_base;
  function new(bsn_top_env env);
    super.new("mcast_errors", env, 1);
  endfunction

  virtual function void configure();
    mcast_setup();
  endfunction

  // The error log after one erroneous access t: valid, its kind, direction and initiator.
  task check_log(bsn_axi_txn t, int unsigned kind, string what);
    bit [31:0] st;
    bit [31:0] lo;
    bit        e;
    env.apb.read(bsn_regs_pkg::REG_ERR_STATUS, st, e);
    env.apb.read(bsn_regs_pkg::REG_ERR_ADDR_LO, lo, e);
    if (!st[bsn_regs_pkg::ERR_STATUS_VALID_LSB] ||
        st[bsn_regs_pkg::ERR_STATUS_KIND_LSB+:bsn_regs_pkg::ERR_STATUS_KIND_W] != kind ||
        st[bsn_regs_pkg::ERR_STATUS_IS_WRITE_LSB] != (t.dir == AXI_WR) ||
        st[bsn_regs_pkg::ERR_STATUS_INI_LSB+:bsn_regs_pkg::ERR_STATUS_INI_W] != t.ini ||
        lo != t.addr[31:0])
      bsn_tb_log::error(name, $sformatf(
                        "%s: error log status %08h addr %08h after %s", what, st, lo, t.sprint()));
    env.apb.write(bsn_regs_pkg::REG_ERR_STATUS, 32'(1) << bsn_regs_pkg::ERR_STATUS_VALID_LSB, e);
  endtask

  task send_wait(int unsigned i, bsn_axi_txn t);
    bsn_mcast_seq s = mcast_traffic(i, 0);
    bit           ok;
    s.place(t, ok, 1'b1);
    if (!ok) return;
    s.send_one(t);
    s.wait_done(t);
    env.wait_idle(100000, 20);
  endtask

  virtual task body();
    int unsigned e_group = cfg.mcast_groups - 1;
    bit          e;
    if (!have_inv_ports()) return;
    measure_period();
    for (int unsigned g = 0; g < cfg.mcast_groups; g++)
      set_group(g, (g == e_group) ? 64'(0) : rand_mask());
    env.apb.write(bsn_regs_pkg::REG_ERR_STATUS, 32'(1) << bsn_regs_pkg::ERR_STATUS_VALID_LSB, e);
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_mcast_seq s = mcast_traffic(i, 0);
      bsn_axi_txn   t;
      int unsigned  bus = cfg.ini_bus_bytes(i);
      int unsigned  fb = cfg.flit_w / 8;
      // Read in the window.
      t = s.directed(
          AXI_RD,
          env.model.mcast.slot_base(
              0
          ) + 64 * i,
          8'($urandom_range(
              3
          )),
          3'(bsn_axi_txn::clog2_bytes(
              bus
          )),
          1'b0,
          8'(i)
      );
      send_wait(i, t);
      check_log(t, bsn_pkg::ERR_KIND_MCAST_RD, "read in the window");
      // Too long: one flit beat past the limit.
      t = s.directed(
          AXI_WR,
          env.model.mcast.slot_base(
              1
          ) + 256,
          8'(((cfg.vc_depth - 1) * fb) / bus),
          3'(bsn_axi_txn::clog2_bytes(
              bus
          )),
          1'b0,
          8'(i)
      );
      t.cache = 4'b0011;
      if (env.model.mcast.ni_beats(t) <= cfg.vc_depth - 1)
        bsn_tb_log::error(name, $sformatf("test error: %s is within the limit", t.sprint()));
      send_wait(i, t);
      check_log(t, bsn_pkg::ERR_KIND_MCAST_FMT, "write past the limit");
      // Empty set.
      t = s.make_mcast(e_group);
      send_wait(i, t);
      check_log(t, bsn_pkg::ERR_KIND_MCAST_EMPTY, "write to an empty group");
      // A valid multicast still works.
      t = s.make_mcast(0);
      send_wait(i, t);
    end
  endtask
endclass
