// bsn_route_cdg_mcast: channel-dependency check of multicast replication along the XY tree
// (multicast specification, router: deadlock freedom), with the fault map empty.
// Function: builds the request network's dependency graph from the unicast XY paths of every
// ordered pair of nodes on both request VCs (bsn_route_cdg::check_pair), then adds the branch
// dependencies of the replication tree (bsn_route_model::mcast_tree) of every source node, every
// non-empty destination set of the invalidation nodes and both request VCs: a branch that
// leaves router a on (p, v) and feeds router b, whose branch leaves on (q, v), makes (a, p, v)
// depend on (b, q, v). It fails on a cycle of the joined graph, on a multicast dependency that
// is not a unicast XY dependency, on a tree that reaches a destination twice or not at all or
// reaches a node outside its set, on a branch at a local port that carries more than its own
// node, on a branch that turns back, and on a destination whose tree path differs from its
// unicast XY path.
class bsn_route_cdg_mcast extends bsn_route_cdg;
  int unsigned n_trees;
  int unsigned n_branches;  // branch hops of all trees
  int unsigned n_mc_edges;  // distinct multicast dependencies
  int unsigned n_new_edges;  // of them, not a unicast XY dependency
  int unsigned n_uni_edges;  // unicast XY dependencies of the request network
  int unsigned max_fanout;  // most branches one router serves for one packet

  function new(string name, bsn_route_model rm);
    super.new(name, rm);
  endfunction

  // Every tree of every source over the non-empty subsets of inv_mask; returns the errors found.
  function int unsigned check_mcast(bit [63:0] inv_mask);
    int unsigned nch = rm.num_nodes * NUM_PORTS * NUM_VCS;
    int unsigned e0 = errors;
    bit          dep                                      [int unsigned] [int unsigned];
    bit          uni                                      [int unsigned] [int unsigned];
    bit          mc                                       [int unsigned] [int unsigned];
    string       pair_ports                               [int unsigned];
    rm.set_map('0);
    for (int unsigned k = 0; k < VCS_PER_VNET; k++) begin
      for (int unsigned s = 0; s < rm.num_nodes; s++) begin
        for (int unsigned d = 0; d < rm.num_nodes; d++) begin
          if (s != d) check_pair('0, s, d, vc_t'(k), dep, pair_ports);
        end
      end
    end
    uni = dep;
    foreach (uni[a]) n_uni_edges += uni[a].num();
    for (int unsigned s = 0; s < rm.num_nodes; s++) begin
      for (int unsigned k = 0; k < VCS_PER_VNET; k++) begin
        bit [63:0] sub = inv_mask;
        while (sub != '0) begin
          check_tree(s, sub, vc_t'(k), dep, uni, mc);
          sub = (sub - 64'(1)) & inv_mask;
        end
      end
    end
    foreach (mc[a]) n_mc_edges += mc[a].num();
    check_acyclic('0, 0, nch, dep);
    return errors - e0;
  endfunction

  protected function void check_tree(
      int unsigned s, bit [63:0] set, vc_t v0, ref bit dep[int unsigned][int unsigned],
      ref bit uni[int unsigned][int unsigned], ref bit mc[int unsigned][int unsigned]);
    route_hop_t         hops     [$];
    bit          [63:0] br       [$];
    int                 par      [$];
    string              why;
    bit          [63:0] got = '0;
    int                 at_node  [int unsigned];
    int unsigned        fanout   [int unsigned];
    rm.mcast_tree(s, set, v0, hops, br, par, why);
    n_trees++;
    n_branches += hops.size();
    if (why != "") begin
      err($sformatf("source %0d, set %h, VC %0d: %s", s, set, v0, why));
      return;
    end
    foreach (hops[k]) begin
      int unsigned key = hops[k].node;
      if (!fanout.exists(key)) fanout[key] = 0;
      fanout[key]++;
      if (fanout[key] > max_fanout) max_fanout = fanout[key];
      if (hops[k].out_port != PORT_L && hops[k].out_port == hops[k].in_port)
        err($sformatf(
            "source %0d, set %h: router %0d turns a branch back on %s",
            s,
            set,
            hops[k].node,
            hops[k].out_port.name()
            ));
      if (hops[k].out_port == PORT_L) begin
        if (br[k] != (64'(1) << hops[k].node))
          err($sformatf(
              "source %0d, set %h: router %0d delivers the branch %h to its NI",
              s,
              set,
              hops[k].node,
              br[k]
              ));
        if ((got & br[k]) != '0)
          err($sformatf("source %0d, set %h: node %0d reached twice", s, set, hops[k].node));
        got |= br[k];
        at_node[hops[k].node] = k;
      end
      if (par[k] >= 0) begin
        int unsigned a = chan(hops[par[k]].node, hops[par[k]].out_port, hops[par[k]].out_vc);
        int unsigned b = chan(hops[k].node, hops[k].out_port, hops[k].out_vc);
        dep[a][b] = 1'b1;
        if (!(mc.exists(a) && mc[a].exists(b))) begin
          mc[a][b] = 1'b1;
          if (!(uni.exists(a) && uni[a].exists(b))) begin
            n_new_edges++;
            err($sformatf(
                "source %0d, set %h: dependency %0d.%s -> %0d.%s is not a unicast XY one",
                s,
                set,
                hops[par[k]].node,
                hops[par[k]].out_port.name(),
                hops[k].node,
                hops[k].out_port.name()
                ));
          end
        end
      end
    end
    if (got != set) err($sformatf("source %0d, set %h: the tree reaches %h", s, set, got));
    foreach (at_node[n]) check_dest_path(s, n, v0, at_node[n], hops, par);
  endfunction

  // The tree path to destination n (from its delivery hop k up to the source) must be the
  // unicast path of the routing function with the map empty.
  protected function void check_dest_path(int unsigned s, int unsigned n, vc_t v0, int k,
                                          route_hop_t hops[$], int par[$]);
    route_hop_t tree[$];
    route_hop_t uni [$];
    string      why;
    for (int j = k; j >= 0; j = par[j]) tree.push_front(hops[j]);
    if (n == s) begin
      if (tree.size() != 1)
        err($sformatf("source %0d: its own node reached over %0d hops", s, tree.size()));
      return;
    end
    rm.path(s, n, v0, uni, why);
    if (why != "" || ports_str(tree) != ports_str(uni))
      err($sformatf(
          "source %0d to %0d: tree path %s, unicast path %s%s",
          s,
          n,
          ports_str(
              tree
          ),
          ports_str(
              uni
          ),
          why
          ));
  endfunction
endclass
