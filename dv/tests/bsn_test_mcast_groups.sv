// mcast_groups: the group registers (reset value, bits of nodes without an invalidation port
// read as zero), then every group and destination set. Each group is programmed (register
// sequence with the PENDING poll, read back) with a set: group 0 a single destination, group 1
// every invalidation node, the others non-empty sets (with at most six invalidation nodes every
// non-empty subset in turn, else random sets whose sizes walk through 1 to the number of
// nodes); every initiator writes to every group, with several writes outstanding; then every
// group is reprogrammed to another set (between writes) and written again, until every single
// destination has been written. The model expects exactly one copy per destination with the
// address and bytes unchanged and one B per write; the router flit monitors' deliveries per
// node must equal the copies at AXI. The figures are the copies per port and the set sizes.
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
      end else m = mc.rand_mask_of((code % ni) + 1);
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
    mc.copy_report(name);
    foreach (cfg.inv_nodes[k])
    if (!env.mcast_sb.n_aw.exists(k))
      bsn_tb_log::error(name, $sformatf("invalidation port %0d received no copy", k));
    for (int unsigned n = 1; n <= cfg.inv_nodes.size(); n++)
    if (!env.model.mcast.set_sizes.exists(n))
      bsn_tb_log::error(name, $sformatf("no write to a set of %0d destinations completed", n));
  endfunction
endclass
