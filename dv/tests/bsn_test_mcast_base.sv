// bsn_test_mcast_base: base of the multicast tests.
// Function: sets up the model's multicast window from the configuration (window, groups, the
// packet limit of VC_DEPTH - 1 data beats at the flit width, the nodes with an invalidation
// port), programs a group's destination mask over APB and in the model, reads it back, and
// sends single multicast writes. Needs the invalidation ports (the harness connects them).
// Handshakes: APB through the APB agent; AXI through the initiator agents.
virtual class bsn_test_mcast_base extends bsn_top_test;
  longint period;

  function new(string name, bsn_top_env env, int unsigned default_txns);
    super.new(name, env, default_txns);
  endfunction

  // Called from configure(): the window must be known before the address pools are built.
  function void mcast_setup();
    int unsigned nodes[$];
    foreach (cfg.inv_nodes[k]) nodes.push_back(cfg.inv_nodes[k]);
    env.model.mcast.set_window(cfg.mcast_base, cfg.mcast_log2, cfg.mcast_groups, cfg.vc_depth - 1,
                               cfg.flit_w / 8, nodes);
  endfunction

  function bit have_inv_ports();
    if (env.inv.size() != cfg.inv_nodes.size() || env.inv.size() == 0) begin
      bsn_tb_log::error(name, $sformatf(
                        {
                          "the top under test has %0d invalidation ports, the configuration %0d: ",
                          "the test cannot run"
                        },
                        env.inv.size(),
                        cfg.inv_nodes.size()
                        ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task measure_period();
    longint t0;
    @(posedge env.noc_cif.clk);
    t0 = $time;
    @(posedge env.noc_cif.clk);
    period = $time - t0;
  endtask

  task set_group(int unsigned g, bit [63:0] mask);
    bit e;
    env.apb.write(12'(bsn_regs_pkg::REG_MCAST_BASE + bsn_regs_pkg::REG_MCAST_STRIDE * g),
                  mask[31:0], e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on a write of group %0d", g));
    wait_groups_applied();
    env.model.mcast.set_group(g, mask);
  endtask

  // Poll MCAST_STATUS.PENDING low: the masks are in effect at every initiator NI.
  task wait_groups_applied();
    bit          [31:0] d;
    bit                 e;
    int unsigned        polls = 0;
    do begin
      env.apb.read(bsn_regs_pkg::REG_MCAST_STATUS, d, e);
      polls++;
    end while (d[bsn_regs_pkg::MCAST_STATUS_PENDING_LSB] && polls < 100);
    if (d[bsn_regs_pkg::MCAST_STATUS_PENDING_LSB])
      bsn_tb_log::error(name, "MCAST_STATUS.PENDING still high after 100 polls");
  endtask

  task read_group(int unsigned g, output bit [63:0] mask);
    bit [31:0] d;
    bit        e;
    env.apb.read(12'(bsn_regs_pkg::REG_MCAST_BASE + bsn_regs_pkg::REG_MCAST_STRIDE * g), d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on a read of group %0d", g));
    mask = 64'(d);
  endtask

  function bsn_mcast_seq mcast_traffic(int unsigned i, int unsigned n);
    bsn_mcast_seq s = new(
        $sformatf("mseq.ini%0d", i), env.ini[i], env.model, i, cfg.ini_bus_bytes(i)
    );
    s.num_txns = n;
    return s;
  endfunction

  // One multicast write of initiator i to group g, sent and waited for; returns it.
  task mcast_one(int unsigned i, int unsigned g, output bsn_axi_txn t);
    bsn_mcast_seq s = mcast_traffic(i, 0);
    bit           ok;
    t = s.make_mcast(g);
    s.place(t, ok, 1'b1);
    if (!ok) begin
      t = null;
      return;
    end
    s.send_one(t);
    s.wait_done(t);
  endtask

  // A random non-empty destination mask over the invalidation nodes.
  function bit [63:0] rand_mask();
    bit [63:0] m;
    do begin
      m = '0;
      foreach (cfg.inv_nodes[k]) m[cfg.inv_nodes[k]] = 1'($urandom_range(1));
    end while (m == 0);
    return m;
  endfunction

  task run_mseqs(bsn_mcast_seq seqs[$]);
    bsn_top_traffic_seq b[$];
    foreach (seqs[k]) b.push_back(seqs[k]);
    run_seqs(b);
  endtask
endclass
