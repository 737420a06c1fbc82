// mcast_reprogram: a group reprogrammed between writes (multicast specification, registers).
// Group 0 is written by each initiator in turn; before each write it gets a new set (different
// from the one before, of a size that walks through 1 to the number of invalidation nodes) by
// the register sequence: write MCAST_GROUP[0], poll MCAST_STATUS.PENDING low, read it back (in
// a build with the register driver, every other time by bsn_mcast_set_group and
// bsn_mcast_get_group instead); the write that follows must reach exactly the new set.
// Meanwhile every initiator also runs multicast writes to the other groups (their sets fixed),
// so a group write that disturbed another group's set, or an initiator NI that kept an old
// mask, is seen by the model (a copy at a node outside the set, or a B before every
// destination's copy).
class bsn_test_mcast_reprogram extends bsn_test_mcast_base;
  int unsigned n_reprog;
`ifdef BSN_SW_DRIVER
  bsn_sw_bridge br;
`endif

  function new(bsn_top_env env);
    super.new("mcast_reprogram", env, 3);
  endfunction

  virtual function void configure();
    mcast_setup();
  endfunction

  virtual task body();
    bsn_mcast_seq        seqs                        [$];
    bit                  done = 1'b0;
    bit           [63:0] prev = '0;
    int unsigned         rounds = txns * cfg.num_ini;
    int unsigned         groups                      [$];
    if (!have_inv_ports()) return;
    measure_period();
`ifdef BSN_SW_DRIVER
    br = new(env.apb);
`endif
    for (int unsigned g = 1; g < cfg.mcast_groups; g++) begin
      set_group(g, rand_mask());
      groups.push_back(g);
    end
    // Background: every initiator keeps writing the other groups.
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_mcast_seq s = mcast_traffic(i, 4 * txns);
      s.mcast_pct = 100;
      s.groups    = groups;
      s.max_out   = 4;
      s.gap_max   = 40;
      seqs.push_back(s);
    end
    fork
      begin
        run_mseqs(seqs);
        done = 1'b1;
      end
    join_none
    for (int unsigned r = 0; r < rounds; r++) begin
      bit         [63:0] m;
      bit         [63:0] rd;
      bsn_axi_txn        t;
      do
      m = mc.rand_mask_of((r % cfg.inv_nodes.size()) + 1);
      while (m == prev && r != 0 && cfg.inv_nodes.size() > 1);
`ifdef BSN_SW_DRIVER
      // Every other round through the register driver.
      if (r % 2 == 1) mc.set_group_drv(br, 0, m, rd);
      else begin
        set_group(0, m);
        read_group(0, rd);
      end
`else
      set_group(0, m);
      read_group(0, rd);
`endif
      if (rd != m)
        bsn_tb_log::error(name, $sformatf("group 0 reads %h after a write of %h", rd, m));
      mcast_one(r % cfg.num_ini, 0, t);
      prev = m;
      n_reprog++;
    end
    while (!done) noc_cycles(1);
  endtask

  virtual function void check();
    env.model.mcast.report();
    mc.copy_report(name);
    $display("MEASURE mcast_reprogram %0d reprogrammings of group 0, each followed by a write",
             n_reprog);
  endfunction
endclass
