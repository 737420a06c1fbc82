// bsn_cfg_check: elaboration-time checks of a configuration's node table, index maps and address
// region table. It has no logic and no ports: a failed check stops elaboration with $error.
// Checks: mesh size within the header's coordinate width; every initiator and target index used
// exactly once and its index map pointing back at its node; widths allowed (initiators 32, 64 or
// 128 bits; targets at the flit width); regions of power-of-two size with an aligned base, inside
// the address width, not overlapping; an interleaved set of power-of-two size; every tile's
// bypass neighbour an existing neighbour, no router the bypass neighbour of two tiles.
// Latency: none. Handshakes: none.
module bsn_cfg_check
  import bsn_pkg::*;
  import bsn_byp_pkg::*;
#(
    parameter int unsigned                     MESH_X       = 4,
    parameter int unsigned                     MESH_Y       = 4,
    parameter int unsigned                     FLIT_W       = 128,
    parameter int unsigned                     NUM_INI      = 12,
    parameter int unsigned                     NUM_TGT      = 4,
    parameter int unsigned                     NUM_MEM      = 4,
    parameter int unsigned                     NUM_REGIONS  = 2,
    parameter node_cfg_t   [MESH_X*MESH_Y-1:0] NODE_TABLE   = '0,
    parameter node_id_t    [      NUM_INI-1:0] INI_NODES    = '0,
    parameter node_id_t    [      NUM_TGT-1:0] TGT_NODES    = '0,
    parameter node_id_t    [      NUM_MEM-1:0] MEM_NODES    = '0,
    parameter region_t     [  NUM_REGIONS-1:0] REGION_TABLE = '0
);
  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;

  // Number of table errors of each kind, computed by constant functions.
  function automatic int unsigned count_node_errors();
    int unsigned errors = 0;
    int unsigned ini_seen = 0;
    int unsigned tgt_seen = 0;
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      if (NODE_TABLE[n].kind == NI_INI) begin
        ini_seen++;
        if (32'(NODE_TABLE[n].index) >= NUM_INI) errors++;
        else if (INI_NODES[NODE_TABLE[n].index] != node_id_t'(n)) errors++;
      end else if (NODE_TABLE[n].kind == NI_TGT) begin
        tgt_seen++;
        if (32'(NODE_TABLE[n].index) >= NUM_TGT) errors++;
        else if (TGT_NODES[NODE_TABLE[n].index] != node_id_t'(n)) errors++;
        if (axi_width_bits(NODE_TABLE[n].axi_width) != FLIT_W) errors++;
      end
      if (NODE_TABLE[n].axi_width > AXI_W128) errors++;
    end
    if (ini_seen != NUM_INI) errors++;
    if (tgt_seen != NUM_TGT) errors++;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (MEM_NODES[m] >= node_id_t'(NUM_NODES)) errors++;
      else if (NODE_TABLE[MEM_NODES[m]].kind != NI_TGT) errors++;
    end
    return errors;
  endfunction

  function automatic int unsigned count_region_errors();
    int unsigned errors = 0;
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      addr_t mask_r;
      if (32'(REGION_TABLE[r].size_log2) > ADDR_W ||
          32'(REGION_TABLE[r].size_log2) < INTERLEAVE_LSB) begin
        errors++;
        continue;
      end
      mask_r = (32'(REGION_TABLE[r].size_log2) == ADDR_W) ? '1 :
          (addr_t'(1) << REGION_TABLE[r].size_log2) - addr_t'(1);
      if ((REGION_TABLE[r].base & mask_r) != '0) errors++;
      if (!REGION_TABLE[r].interleaved) begin
        if (REGION_TABLE[r].tgt_node >= node_id_t'(NUM_NODES)) errors++;
        else if (NODE_TABLE[REGION_TABLE[r].tgt_node].kind != NI_TGT) errors++;
      end
      for (int unsigned q = 0; q < r; q++) begin
        addr_t mask_q;
        addr_t mask_big;
        if (32'(REGION_TABLE[q].size_log2) > ADDR_W) continue;
        mask_q = (32'(REGION_TABLE[q].size_log2) == ADDR_W) ? '1 :
            (addr_t'(1) << REGION_TABLE[q].size_log2) - addr_t'(1);
        mask_big = mask_q | mask_r;
        // Two aligned power-of-two regions overlap when they agree above the larger size.
        if ((REGION_TABLE[q].base & ~mask_big) == (REGION_TABLE[r].base & ~mask_big)) errors++;
      end
    end
    return errors;
  endfunction

  // Bypass-neighbour column of the node table as a table.
  function automatic byp_table_t byp_table();
    byp_table_t t;
    t = '0;
    for (int unsigned n = 0; n < NUM_NODES; n++) begin
      t[n] = NODE_TABLE[n].byp_dir;
    end
    return t;
  endfunction

  localparam int unsigned NODE_ERRORS = count_node_errors();
  localparam int unsigned BYP_ERRORS = byp_table_errors(MESH_X, MESH_Y, byp_table());
  localparam int unsigned REGION_ERRORS = count_region_errors();

  if (MESH_X < 2 || MESH_Y < 2 || MESH_X > (1 << COORD_W) || MESH_Y > (1 << COORD_W)) begin
    : g_bad_mesh
    $error("bsn_cfg_check: mesh %0d x %0d outside 2..%0d", MESH_X, MESH_Y, 1 << COORD_W);
  end
  if (FLIT_W != 64 && FLIT_W != 128) begin : g_bad_flit
    $error("bsn_cfg_check: FLIT_W %0d is neither 64 nor 128", FLIT_W);
  end
  if (NUM_MEM == 0 || (NUM_MEM & (NUM_MEM - 1)) != 0) begin : g_bad_mem
    $error("bsn_cfg_check: NUM_MEM %0d is not a power of two", NUM_MEM);
  end
  if (NODE_ERRORS != 0) begin : g_bad_nodes
    $error("bsn_cfg_check: %0d errors in the node table or index maps", NODE_ERRORS);
  end
  if (BYP_ERRORS != 0) begin : g_bad_byp
    $error(
        "bsn_cfg_check: %0d errors in the bypass-neighbour column of the node table", BYP_ERRORS
    );
  end
  if (REGION_ERRORS != 0) begin : g_bad_regions
    $error("bsn_cfg_check: %0d errors in the address region table", REGION_ERRORS);
  end

endmodule
