// bsn_top_mcast_cov: listener of the routers' multicast checker (bsn_link_mcast_chk) that
// samples the top-level multicast coverage: branches per router and port, copies per
// invalidation port (node numbers mapped to port indices of the configuration).
// Latency and handshakes: none (called in the flit's cycle).
class bsn_top_mcast_cov extends bsn_link_pkg::bsn_link_mcast_listener;
  bsn_top_cov_base cov;
  bsn_noc_cfg      cfg;

  function new(bsn_top_cov_base cov, bsn_noc_cfg cfg);
    this.cov = cov;
    this.cfg = cfg;
  endfunction

  virtual function void on_branches(int unsigned node, logic [bsn_pkg::NUM_PORTS-1:0] ports);
    cov.sample_mcast_branch(node, 5'(ports));
  endfunction

  virtual function void on_delivery(int unsigned node, bit unicast);
    foreach (cfg.inv_nodes[k]) if (cfg.inv_nodes[k] == node) cov.sample_mcast_copy(k, unicast);
  endfunction
endclass
