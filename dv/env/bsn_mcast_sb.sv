// bsn_mcast_sb: listener of the invalidation ports' AXI monitors for the multicast model.
// Function: forwards every address phase and W beat seen at an invalidation port (monitor port
// index k, the k-th node with an invalidation port) to bsn_mcast_model, which matches it to
// the admitted multicast write and checks address, bytes and the copy count; counts the copies
// per port for the tests' figures.
// Latency: none (called in the handshake cycle). Handshakes: observes only.
class bsn_mcast_sb extends bsn_axi_listener;
  bsn_mcast_model mcast;
  int unsigned    n_aw[int unsigned];  // copies per invalidation port index
  longint         t_last_aw[int unsigned];  // time of the last copy per port

  function new(bsn_mcast_model mcast);
    this.mcast = mcast;
  endfunction

  virtual function void on_aw(bsn_axi_mon m, bsn_axi_txn obs);
    n_aw[m.port]      = (n_aw.exists(m.port) ? n_aw[m.port] : 0) + 1;
    t_last_aw[m.port] = $time;
    mcast.inv_aw(mcast.inv_nodes[m.port], obs);
  endfunction

  virtual function void on_w_beat(bsn_axi_mon m, bsn_axi_txn t, int unsigned beat);
    mcast.inv_w_beat(mcast.inv_nodes[m.port], t, beat);
  endfunction
endclass
