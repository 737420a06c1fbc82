// bsn_noc_cfg: the parameters of one shipped configuration, read from its configuration package.
// Function: copies the package constants (mesh size, widths, node table, index maps, address
// map) into arrays the model and the environment can index at run time, so one environment
// serves both configurations. server_mesh() can mark nodes synchronous (the build that measures
// the zero-load latency with a synchronous initiator NI).
class bsn_noc_cfg;
  string              name;
  int unsigned        mesh_x;
  int unsigned        mesh_y;
  int unsigned        num_nodes;
  int unsigned        flit_w;
  int unsigned        vc_depth;
  int unsigned        num_ini;
  int unsigned        num_tgt;
  int unsigned        num_mem;
  int unsigned        rob_entries;
  int unsigned        id_trk_entries;
  int unsigned        axi_id_w;
  int unsigned        tgt_id_w;
  int unsigned        num_regions;
  int unsigned        num_agent_clks;
  int unsigned        sa_age_bound;
  int unsigned        excl_entries;  // entries of a target NI's exclusive table
  bsn_pkg::node_cfg_t node_table                                                [];
  int unsigned        ini_nodes                                                 [];
  int unsigned        tgt_nodes                                                 [];
  int unsigned        mem_nodes                                                 [];
  int unsigned        agent_clk_idx                                             [];
  bsn_pkg::region_t   regions                                                   [];
  // Multicast: window base (4 KB, MCAST_GROUPS slots) and the nodes with an invalidation port
  // by port index.
  tb_addr_t           mcast_base;
  int unsigned        mcast_log2;
  int unsigned        mcast_groups;
  int unsigned        inv_nodes                                                 [];

  static function bsn_noc_cfg server_mesh(bit [31:0] sync_nodes = '0);
    bsn_noc_cfg c = new();
    c.name           = "server-mesh";
    c.mesh_x         = bsn_cfg_server_mesh_pkg::MESH_X;
    c.mesh_y         = bsn_cfg_server_mesh_pkg::MESH_Y;
    c.num_nodes      = bsn_cfg_server_mesh_pkg::NUM_NODES;
    c.flit_w         = bsn_cfg_server_mesh_pkg::FLIT_W;
    c.vc_depth       = bsn_cfg_server_mesh_pkg::VC_DEPTH;
    c.num_ini        = bsn_cfg_server_mesh_pkg::NUM_INI;
    c.num_tgt        = bsn_cfg_server_mesh_pkg::NUM_TGT;
    c.num_mem        = bsn_cfg_server_mesh_pkg::NUM_MEM;
    c.rob_entries    = bsn_cfg_server_mesh_pkg::ROB_ENTRIES;
    c.id_trk_entries = bsn_cfg_server_mesh_pkg::ID_TRK_ENTRIES;
    c.axi_id_w       = bsn_cfg_server_mesh_pkg::AXI_ID_W;
    c.tgt_id_w       = bsn_cfg_server_mesh_pkg::TGT_ID_W;
    c.num_regions    = bsn_cfg_server_mesh_pkg::NUM_REGIONS;
    c.num_agent_clks = bsn_cfg_server_mesh_pkg::NUM_AGENT_CLKS;
    c.sa_age_bound   = bsn_cfg_server_mesh_pkg::SA_AGE_BOUND;
    c.excl_entries   = bsn_cfg_server_mesh_pkg::TGT_EXCL_ENTRIES;
    c.node_table     = new[c.num_nodes];
    foreach (c.node_table[n]) begin
      c.node_table[n] = bsn_cfg_server_mesh_pkg::NODE_TABLE[n];
      if (sync_nodes[n]) c.node_table[n].sync = 1'b1;
    end
    c.ini_nodes     = new[c.num_ini];
    c.agent_clk_idx = new[c.num_ini];
    foreach (c.ini_nodes[i]) begin
      c.ini_nodes[i]     = bsn_cfg_server_mesh_pkg::INI_NODES[i];
      c.agent_clk_idx[i] = bsn_cfg_server_mesh_pkg::AGENT_CLK_IDX[i];
    end
    c.tgt_nodes = new[c.num_tgt];
    foreach (c.tgt_nodes[t]) c.tgt_nodes[t] = bsn_cfg_server_mesh_pkg::TGT_NODES[t];
    c.mem_nodes = new[c.num_mem];
    foreach (c.mem_nodes[m]) c.mem_nodes[m] = bsn_cfg_server_mesh_pkg::MEM_NODES[m];
    c.regions = new[c.num_regions];
    foreach (c.regions[r]) c.regions[r] = bsn_cfg_server_mesh_pkg::REGION_TABLE[r];
    c.mcast_base   = tb_addr_t'(bsn_cfg_server_mesh_pkg::MCAST_BASE);
    c.mcast_log2   = bsn_pkg::MCAST_SLOT_LOG2 + $clog2(bsn_pkg::MCAST_GROUPS);
    c.mcast_groups = bsn_pkg::MCAST_GROUPS;
    c.inv_nodes    = new[bsn_cfg_server_mesh_pkg::NUM_INV];
    foreach (c.inv_nodes[k]) c.inv_nodes[k] = bsn_cfg_server_mesh_pkg::INV_NODES[k];
    return c;
  endfunction

  static function bsn_noc_cfg edge_pair();
    bsn_noc_cfg c = new();
    c.name           = "edge-pair";
    c.mesh_x         = bsn_cfg_edge_pair_pkg::MESH_X;
    c.mesh_y         = bsn_cfg_edge_pair_pkg::MESH_Y;
    c.num_nodes      = bsn_cfg_edge_pair_pkg::NUM_NODES;
    c.flit_w         = bsn_cfg_edge_pair_pkg::FLIT_W;
    c.vc_depth       = bsn_cfg_edge_pair_pkg::VC_DEPTH;
    c.num_ini        = bsn_cfg_edge_pair_pkg::NUM_INI;
    c.num_tgt        = bsn_cfg_edge_pair_pkg::NUM_TGT;
    c.num_mem        = bsn_cfg_edge_pair_pkg::NUM_MEM;
    c.rob_entries    = bsn_cfg_edge_pair_pkg::ROB_ENTRIES;
    c.id_trk_entries = bsn_cfg_edge_pair_pkg::ID_TRK_ENTRIES;
    c.axi_id_w       = bsn_cfg_edge_pair_pkg::AXI_ID_W;
    c.tgt_id_w       = bsn_cfg_edge_pair_pkg::TGT_ID_W;
    c.num_regions    = bsn_cfg_edge_pair_pkg::NUM_REGIONS;
    c.num_agent_clks = bsn_cfg_edge_pair_pkg::NUM_AGENT_CLKS;
    c.sa_age_bound   = bsn_cfg_edge_pair_pkg::SA_AGE_BOUND;
    c.excl_entries   = bsn_cfg_edge_pair_pkg::TGT_EXCL_ENTRIES;
    c.node_table     = new[c.num_nodes];
    foreach (c.node_table[n]) c.node_table[n] = bsn_cfg_edge_pair_pkg::NODE_TABLE[n];
    c.ini_nodes     = new[c.num_ini];
    c.agent_clk_idx = new[c.num_ini];
    foreach (c.ini_nodes[i]) begin
      c.ini_nodes[i]     = bsn_cfg_edge_pair_pkg::INI_NODES[i];
      c.agent_clk_idx[i] = bsn_cfg_edge_pair_pkg::AGENT_CLK_IDX[i];
    end
    c.tgt_nodes = new[c.num_tgt];
    foreach (c.tgt_nodes[t]) c.tgt_nodes[t] = bsn_cfg_edge_pair_pkg::TGT_NODES[t];
    c.mem_nodes = new[c.num_mem];
    foreach (c.mem_nodes[m]) c.mem_nodes[m] = bsn_cfg_edge_pair_pkg::MEM_NODES[m];
    c.regions = new[c.num_regions];
    foreach (c.regions[r]) c.regions[r] = bsn_cfg_edge_pair_pkg::REGION_TABLE[r];
    c.mcast_base   = tb_addr_t'(bsn_cfg_edge_pair_pkg::MCAST_BASE);
    c.mcast_log2   = bsn_pkg::MCAST_SLOT_LOG2 + $clog2(bsn_pkg::MCAST_GROUPS);
    c.mcast_groups = bsn_pkg::MCAST_GROUPS;
    c.inv_nodes    = new[bsn_cfg_edge_pair_pkg::NUM_INV];
    foreach (c.inv_nodes[k]) c.inv_nodes[k] = bsn_cfg_edge_pair_pkg::INV_NODES[k];
    return c;
  endfunction

  // Agent-side data width of initiator i, in bytes.
  function int unsigned ini_bus_bytes(int unsigned i);
    return bsn_pkg::axi_width_bits(node_table[ini_nodes[i]].axi_width) / 8;
  endfunction

  function bit ini_sync(int unsigned i);
    return node_table[ini_nodes[i]].sync;
  endfunction

  // Target t answers exclusive accesses with the target NI's own monitor (1) or passes them to
  // the subordinate's monitor (0).
  function bit tgt_excl_mon(int unsigned t);
    return node_table[tgt_nodes[t]].excl_mon;
  endfunction

  // Target t executes AXI5 atomics in the target NI (1) or passes them to the subordinate (0).
  function bit tgt_amo_unit(int unsigned t);
    return node_table[tgt_nodes[t]].amo_unit;
  endfunction

  function int unsigned tgt_bus_bytes();
    return flit_w / 8;
  endfunction

  // Target index of a node, -1 if the node has no target NI.
  function int tgt_index(int unsigned node);
    foreach (tgt_nodes[t]) if (tgt_nodes[t] == node) return t;
    return -1;
  endfunction

  function int ini_index(int unsigned node);
    foreach (ini_nodes[i]) if (ini_nodes[i] == node) return i;
    return -1;
  endfunction

  function int unsigned node_x(int unsigned node);
    return node % mesh_x;
  endfunction

  function int unsigned node_y(int unsigned node);
    return node / mesh_x;
  endfunction
endclass
