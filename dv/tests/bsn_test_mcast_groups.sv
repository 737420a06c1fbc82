// mcast_groups: the group registers (reset value, bits of nodes without an invalidation port
// read as zero), then every group and destination set. Each group is programmed (read back)
// with a set: group 0 a single destination, group 1 every invalidation node, the others random
// non-empty sets; every initiator writes to every group, with several writes outstanding; then
// every group is reprogrammed to another set (between writes) and written again, until every
// single destination and, where there are few invalidation nodes, every non-empty set has been
// written. The model expects exactly one copy per destination with the address and bytes
// unchanged and one B per write; the figures are the copies per port and the sets covered.
class bsn_test_mcast_groups extends bsn_test_mcast_base;
  function new(bsn_top_env env);
    super.new("mcast_groups", env, 4);
  endfunction

  virtual function void configure();
    mcast_setup();
  endfunction

  task program_all(int unsigned round);
    int unsigned ni = cfg.inv_nodes.size();
    for (int unsigned g = 0; g < cfg.mcast_groups; g++) begin
      bit          [63:0] m;
      bit          [63:0] rd;
      int unsigned        code = round * cfg.mcast_groups + g;
      if (g == 0) m = 64'(1) << cfg.inv_nodes[round%ni];
      else if (g == 1) m = env.model.mcast.valid_mask();
      else if (ni <= 6) begin
        // Small sets: walk through every non-empty subset of the invalidation nodes.
        int unsigned sub = code % ((1 << ni) - 1) + 1;
        m = '0;
        for (int unsigned k = 0; k < ni; k++) if (sub[k]) m[cfg.inv_nodes[k]] = 1'b1;
      end else m = rand_mask();
      set_group(g, m);
      read_group(g, rd);
      if (rd != m)
        bsn_tb_log::error(name, $sformatf("group %0d reads %h after a write of %h", g, rd, m));
    end
  endtask

  // Group registers: reset zero; any 16-bit mask reads back without the bits of nodes that have
  // no invalidation port.
  task check_regs();
    bit [63:0] rd;
    for (int unsigned g = 0; g < cfg.mcast_groups; g++) begin
      read_group(g, rd);
      if (rd != 0) bsn_tb_log::error(name, $sformatf("group %0d reads %h out of reset", g, rd));
    end
    for (int unsigned k = 0; k < 4; k++)
      for (int unsigned g = 0; g < cfg.mcast_groups; g++) begin
        bit [63:0] w = (k == 0) ? 64'hffff : (k == 1) ? 64'h0 : 64'($urandom_range(16'hffff));
        set_group(g, w);
        read_group(g, rd);
        if (rd != (w & env.model.mcast.valid_mask()))
          bsn_tb_log::error(name, $sformatf(
                            "group %0d reads %h after a write of %h (nodes %h)",
                            g,
                            rd,
                            w,
                            env.model.mcast.valid_mask()
                            ));
      end
  endtask

  virtual task body();
    bsn_mcast_seq seqs   [$];
    int unsigned  rounds;
    measure_period();
    // The registers first: they are checked on a top without invalidation ports too.
    check_regs();
    if (!have_inv_ports()) return;
    rounds = (cfg.inv_nodes.size() <= 6) ?
        ((1 << cfg.inv_nodes.size()) + cfg.mcast_groups - 1) / (cfg.mcast_groups - 2) + 1 : 3;
    if (rounds < cfg.inv_nodes.size()) rounds = cfg.inv_nodes.size();
    for (int unsigned r = 0; r < rounds; r++) begin
      program_all(r);
      seqs.delete();
      for (int unsigned i = 0; i < cfg.num_ini; i++) begin
        bsn_mcast_seq s = mcast_traffic(i, txns * cfg.mcast_groups);
        s.mcast_pct = 100;
        s.max_out   = 4;
        seqs.push_back(s);
      end
      run_mseqs(seqs);
      env.wait_idle();
    end
  endtask

  virtual function void check();
    foreach (env.mcast_sb.n_aw[k])
    $display(
        "MEASURE mcast_groups invalidation port %0d (node %0d): %0d copies",
        k,
        cfg.inv_nodes[k],
        env.mcast_sb.n_aw[k]
    );
    foreach (env.model.mcast.set_sizes[n])
    $display(
        "MEASURE mcast_groups %0d writes to sets of %0d destinations",
        env.model.mcast.set_sizes[n],
        n
    );
    foreach (cfg.inv_nodes[k])
    if (!env.mcast_sb.n_aw.exists(k))
      bsn_tb_log::error(name, $sformatf("invalidation port %0d received no copy", k));
  endfunction
endclass
