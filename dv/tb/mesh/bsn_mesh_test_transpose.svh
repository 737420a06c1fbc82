// transpose: node (x, y) sends to (y, x); nodes on the diagonal send to (X-1-x, Y-1-y) instead.
// All VCs, lengths 1..9, with light backpressure; every packet checked end to end and per hop.
class bsn_mesh_test_transpose extends bsn_mesh_test;
  int unsigned pkts_per_node = 80;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_pkt_cfg cfg;
    cfg         = env.new_cfg();
    cfg.len_min = 1;
    cfg.len_max = 9;
    set_backpressure(1);
    for (int unsigned s = 0; s < env.num_nodes(); s++) begin
      int unsigned x;
      int unsigned y;
      int unsigned d;
      x = s % env.mesh_x;
      y = s / env.mesh_x;
      if (x == y || x >= env.mesh_y || y >= env.mesh_x) begin
        d = env.node(env.mesh_x - 1 - x, env.mesh_y - 1 - y);
      end else begin
        d = env.node(y, x);
      end
      if (d == s) continue;
      cfg.dst_mask    = '0;
      cfg.dst_mask[d] = 1'b1;
      for (int unsigned k = 0; k < pkts_per_node; k++) env.drv[s].push(env.rand_pkt(s, cfg));
    end
    env.drain(40000);
    env.check_idle_credits();
  endtask
endclass
