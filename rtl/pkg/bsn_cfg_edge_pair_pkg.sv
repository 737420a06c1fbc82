// bsn_cfg_edge_pair_pkg: every parameter of the edge-pair configuration (the smallest one).
// Function: 2 x 2 mesh of three-port routers, 64-bit flits, two VCs per virtual network of two
// flits each; three initiator NIs (node 0: 64-bit on noc_clk; node 1: 128-bit on noc_clk through
// a downsizer; node 2: 32-bit in its own agent clock domain through an upsizer), one 64-bit target
// NI at node 3, 8-entry reorder buffers. Tables are checked at elaboration by bsn_cfg_check.
// Latency: none (definitions only). Handshakes: none.
package bsn_cfg_edge_pair_pkg;
  import bsn_pkg::*;

  // Tables are packed arrays written as positional patterns, highest index first (the index in
  // each trailing comment); index-keyed patterns of packed arrays are not read alike by all tools.

  localparam int unsigned MESH_X = 2;
  localparam int unsigned MESH_Y = 2;
  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam int unsigned FLIT_W = 64;
  localparam int unsigned VC_DEPTH = 2;
  localparam int unsigned NUM_INI = 3;
  localparam int unsigned NUM_TGT = 1;
  localparam int unsigned NUM_MEM = 1;
  localparam int unsigned ROB_ENTRIES = 8;
  localparam int unsigned ID_TRK_ENTRIES = 4;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned TGT_ID_W = 8;
  localparam int unsigned TGT_TRK_ENTRIES = 8;
  localparam int unsigned TGT_EXCL_ENTRIES = 4;
  localparam int unsigned TGT_HI_RESERVED = 2;
  localparam int unsigned SA_AGE_BOUND = 16;
  localparam int unsigned NUM_REGIONS = 1;
  localparam int unsigned NUM_AGENT_CLKS = 1;  // one per asynchronous initiator

  localparam node_cfg_t [NUM_NODES-1:0] NODE_TABLE = '{
      '{  // [3]
          kind: NI_TGT,
          axi_width: AXI_W64,
          sync: 1'b1,
          index: 4'd0,
          excl_mon: 1'b1,
          amo_unit: 1'b0,
          byp_dir: PORT_W
      },
      '{  // [2]
          kind: NI_INI,
          axi_width: AXI_W32,
          sync: 1'b0,
          index: 4'd2,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_S
      },
      '{  // [1]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b1,
          index: 4'd1,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_N
      },
      '{  // [0]
          kind: NI_INI,
          axi_width: AXI_W64,
          sync: 1'b1,
          index: 4'd0,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_E
      }
  };

  localparam node_id_t [NUM_INI-1:0] INI_NODES = '{
      node_id_t'(2),  // [2]
      node_id_t'(1),  // [1]
      node_id_t'(0)  // [0]
  };
  localparam node_id_t [NUM_TGT-1:0] TGT_NODES = '{node_id_t'(3)};
  localparam node_id_t [NUM_MEM-1:0] MEM_NODES = TGT_NODES;

  // Initiator index -> index of its agent_clk / agent_rst_n input (asynchronous initiators only;
  // the entry of a synchronous initiator is not used).
  localparam logic [NUM_INI-1:0][3:0] AGENT_CLK_IDX = '{4'd0, 4'd0, 4'd0};  // [2], [1], [0]

  // Address map: 1 GiB at address 0 to the one target. Everything else is unmapped (DECERR).
  localparam region_t [NUM_REGIONS-1:0] REGION_TABLE = '{
      '{  // [0]
          base: addr_t'(40'h00_0000_0000),
          size_log2: 6'd30,
          interleaved: 1'b0,
          tgt_node: node_id_t'(3)
      }
  };

  // Multicast window: MCAST_GROUPS slots of 2 ** MCAST_SLOT_LOG2 bytes; a write into slot g goes
  // to the destination set of group g (register MCAST_GROUP[g]). The window lies outside every
  // region above.
  localparam addr_t MCAST_BASE = addr_t'(40'h00_4000_0000);

  // Core-cluster tiles with an invalidation port (the three initiator tiles):
  // bit n = node id n. Invalidation port index -> node id.
  localparam mcast_mask_t INV_NODE_MASK = mcast_mask_t'(16'h0007);
  localparam int unsigned NUM_INV = 3;
  localparam node_id_t [NUM_INV-1:0] INV_NODES = '{
      node_id_t'(2),  // [2]
      node_id_t'(1),  // [1]
      node_id_t'(0)  // [0]
  };
  // Data width of the invalidation ports at the top: the widest tile of INV_NODES (a narrower
  // tile uses the low lanes).
  localparam int unsigned INV_DATA_W = 128;
  localparam int unsigned INV_POIS_W = INV_DATA_W / 64;  // poison bits of an invalidation port

endpackage
