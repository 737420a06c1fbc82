// bsn_route_cdg_tb: channel-dependency test of the fault-aware routing function (build
// route_cdg, no RTL but the shared and configuration packages).
// Function: +test=cdg_server checks the server-mesh 4 x 4 mesh, +test=cdg_edge the edge-pair
// 2 x 2 mesh: the fault-free map and every fault map that the specification supports (the
// model's supported(), which the register block's refusal follows), each with bsn_route_cdg.
// It also checks the router document's bypass-neighbour table and the configurations' node-table
// column (byp_dir) against the specification's assignment rule, and the specification's worked
// examples (router document, node bypass) hop by hop with their layer changes.
// +test=cdg_mcast_server and +test=cdg_mcast_edge join the multicast replication trees of every
// source and every destination set of the configuration's invalidation nodes to the unicast XY
// dependencies of the request network (bsn_route_cdg_mcast). Prints one final line, TEST PASSED
// or TEST FAILED.
module bsn_route_cdg_tb;
  import bsn_pkg::*;
  import bsn_route_model_pkg::*;
  import bsn_route_cdg_pkg::*;

  // One worked example: a request of node src for node dst under the map with node f failed;
  // exp lists "node.PORT" per hop, with "*" where the head changes layer.
  function automatic int unsigned example(bsn_route_model rm, int unsigned f, int unsigned src,
                                          int unsigned dst, string exp);
    route_hop_t hops     [$];
    string      why;
    string      got = "";
    rm.set_map(64'(1) << f);
    rm.path(src, dst, VC_REQ_NORMAL, hops, why);
    foreach (hops[k]) begin
      port_e p = hops[k].out_port;
      got = {
        got,
        (k == 0) ? "" : " ",
        $sformatf("%0d.%s", hops[k].node, p.name()),
        (hops[k].out_vc != hops[k].in_vc) ? "*" : ""
      };
    end
    if (why == "" && got == exp) return 0;
    $display("ERROR example, failed node %0d, %0d -> %0d: path %s%s, the specification gives %s",
             f, src, dst, got, why == "" ? "" : {" (", why, ")"}, exp);
    return 1;
  endfunction

  task automatic run_mesh(string name, bsn_route_model rm, uint_arr_t nbr, uint_arr_t cfg_nbr,
                          ref int unsigned errors);
    bsn_route_cdg cdg = new(name, rm);
    int unsigned  n_sup = 0;
    errors += rm.check_nbr_rule({name, " (router document table)"}, nbr);
    errors += rm.check_nbr_rule({name, " (configuration node table)"}, cfg_nbr);
    if (rm.num_nodes == 16) begin
      errors += example(rm, 5, 4, 7, "4.PORT_N 8.PORT_E* 9.PORT_E 10.PORT_E 11.PORT_S 7.PORT_L");
      errors += example(rm, 5, 13, 1, "13.PORT_E 14.PORT_S 10.PORT_S 6.PORT_S 2.PORT_W* 1.PORT_L");
      errors += example(rm, 5, 12, 1, "12.PORT_S 8.PORT_S 4.PORT_S 0.PORT_E* 1.PORT_L");
      errors += example(rm, 5, 15, 5, "15.PORT_W 14.PORT_S 10.PORT_S 6.PORT_W");
      errors += example(rm, 5, 5, 13, "6.PORT_N 10.PORT_W* 9.PORT_N 13.PORT_L");
    end else begin
      errors += example(rm, 1, 0, 3, "0.PORT_N 2.PORT_E* 3.PORT_L");
    end
    for (longint unsigned m = 0; m < (longint'(1) << rm.num_nodes); m++) begin
      if (!rm.supported(64'(m))) continue;
      n_sup++;
      void'(cdg.check_map(64'(m)));
    end
    if (n_sup < rm.num_nodes + 1) begin
      errors++;
      $display("ERROR %s: only %0d fault maps supported, the specification supports at least %0d",
               name, n_sup, rm.num_nodes + 1);
    end
    errors += cdg.errors;
    $display("%s", $sformatf(
                       {"MEASURE %s %0d fault maps (%0d nodes), %0d paths, %0d dependencies; ",
                        "longest path %0d hops, at most %0d beyond the minimal path"}, name,
                         cdg.n_maps, rm.num_nodes, cdg.n_paths, cdg.n_edges, cdg.max_hops,
                         cdg.max_extra));
  endtask

  // Multicast trees over the invalidation nodes inv (multicast specification, deadlock freedom).
  task automatic run_mcast(string name, bsn_route_model rm, bit [63:0] inv,
                           ref int unsigned errors);
    bsn_route_cdg_mcast cdg = new(name, rm);
    errors += cdg.check_mcast(inv);
    if (cdg.n_trees == 0) begin
      errors++;
      $display("ERROR %s: no multicast tree checked", name);
    end
    $display("%s", $sformatf(
                       {"MEASURE %s multicast %0d trees (%0d sources, %0d invalidation nodes, ",
                        "both request VCs), %0d branches, at most %0d at one router; ",
                        "%0d multicast dependencies, %0d not unicast XY ones, of %0d; %s"}, name,
                         cdg.n_trees, rm.num_nodes, $countones(inv), cdg.n_branches,
                         cdg.max_fanout, cdg.n_mc_edges, cdg.n_new_edges, cdg.n_uni_edges,
                         (cdg.errors == 0) ? "acyclic" : "FAILED"));
  endtask

  // The bypass neighbour of every node as the router document's table lists it (node bypass):
  // the model's circle-topology rule must reproduce it.
  function automatic bsn_route_model_pkg::uint_arr_t server_nbr();
    server_nbr = '{1, 2, 3, 7, 0, 6, 10, 11, 4, 5, 9, 15, 8, 12, 13, 14};
  endfunction

  function automatic bsn_route_model_pkg::uint_arr_t edge_nbr();
    edge_nbr = '{1, 3, 0, 2};
  endfunction

  // The bypass neighbour of node n in direction p (the node table's byp_dir column).
  function automatic int unsigned step(int unsigned mx, int unsigned n, port_e p);
    case (p)
      PORT_E:  return n + 1;
      PORT_W:  return n - 1;
      PORT_N:  return n + mx;
      PORT_S:  return n - mx;
      default: return n;
    endcase
  endfunction

  // The bypass neighbours of the configurations' node tables.
  function automatic bsn_route_model_pkg::uint_arr_t server_cfg_nbr();
    server_cfg_nbr = new[bsn_cfg_server_mesh_pkg::NUM_NODES];
    foreach (server_cfg_nbr[n])
    server_cfg_nbr[n] =
        step(bsn_cfg_server_mesh_pkg::MESH_X, n, bsn_cfg_server_mesh_pkg::NODE_TABLE[n].byp_dir);
  endfunction

  function automatic bsn_route_model_pkg::uint_arr_t edge_cfg_nbr();
    edge_cfg_nbr = new[bsn_cfg_edge_pair_pkg::NUM_NODES];
    foreach (edge_cfg_nbr[n])
    edge_cfg_nbr[n] =
        step(bsn_cfg_edge_pair_pkg::MESH_X, n, bsn_cfg_edge_pair_pkg::NODE_TABLE[n].byp_dir);
  endfunction

  initial begin
    string                 test;
    automatic int unsigned errors = 0;
    if (!$value$plusargs("test=%s", test)) test = "cdg_server";
    case (test)
      "cdg_server":
      run_mesh("server-mesh", bsn_route_model::server_mesh(), server_nbr(), server_cfg_nbr(),
               errors);
      "cdg_edge":
      run_mesh("edge-pair", bsn_route_model::edge_pair(), edge_nbr(), edge_cfg_nbr(), errors);
      "cdg_mcast_server":
      run_mcast("server-mesh", bsn_route_model::server_mesh(),
                64'(bsn_cfg_server_mesh_pkg::INV_NODE_MASK), errors);
      "cdg_mcast_edge":
      run_mcast("edge-pair", bsn_route_model::edge_pair(),
                64'(bsn_cfg_edge_pair_pkg::INV_NODE_MASK), errors);
      default: begin
        $display("ERROR unknown test %s", test);
        errors++;
      end
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
