// bsn_cfg_server_mesh_pkg: every parameter of the server-mesh configuration (the main one).
// Function: 4 x 4 mesh of five-port routers, 128-bit flits, two VCs per virtual network of four
// flits each; 12 initiator NIs (10 at 128 bits, 2 at 64 bits) in their own agent clock domains,
// 4 memory target NIs at (1,0), (2,0), (1,3), (2,3), 4 KB interleaved; 64-entry reorder buffers.
// The node table and the address region table are checked at elaboration by bsn_cfg_check.
// Latency: none (definitions only). Handshakes: none.
package bsn_cfg_server_mesh_pkg;
  import bsn_pkg::*;

  // Tables are packed arrays written as positional patterns, highest index first (the index in
  // each trailing comment); index-keyed patterns of packed arrays are not read alike by all tools.

  localparam int unsigned MESH_X = 4;
  localparam int unsigned MESH_Y = 4;
  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam int unsigned FLIT_W = 128;
  localparam int unsigned VC_DEPTH = 4;  // flits per VC buffer
  localparam int unsigned NUM_INI = 12;
  localparam int unsigned NUM_TGT = 4;
  localparam int unsigned NUM_MEM = 4;  // interleaved memory set
  localparam int unsigned ROB_ENTRIES = 64;  // reorder buffer slots = remap table entries
  localparam int unsigned ID_TRK_ENTRIES = 16;  // distinct outstanding AXI IDs per direction
  localparam int unsigned AXI_ID_W = 8;  // initiator-side AXI ID width
  // Target-side AXI ID width (target NI's own ID space): the top bit marks the exclusive range,
  // the others hold {16 source nodes, 16 streams}.
  localparam int unsigned TGT_ID_W = 9;
  localparam int unsigned TGT_TRK_ENTRIES = 32;  // target NI request tracker entries
  localparam int unsigned TGT_EXCL_ENTRIES = 8;  // target NI exclusive threads / reservations
  localparam int unsigned TGT_HI_RESERVED = 4;  // tracker entries reserved for the high class
  localparam int unsigned SA_AGE_BOUND = 16;  // switch-allocation losses before a lift
  localparam int unsigned NUM_REGIONS = 2;
  localparam int unsigned NUM_AGENT_CLKS = 12;  // one per asynchronous initiator

  // Node table, index = node id = y * MESH_X + x.
  localparam node_cfg_t [NUM_NODES-1:0] NODE_TABLE = '{
      '{  // [15]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd11,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_W
      },
      '{  // [14]
          kind: NI_TGT,
          axi_width: AXI_W128,
          sync: 1'b1,
          index: 4'd3,
          excl_mon: 1'b1,
          amo_unit: 1'b1,
          byp_dir: PORT_W
      },
      '{  // [13]
          kind: NI_TGT,
          axi_width: AXI_W128,
          sync: 1'b1,
          index: 4'd2,
          excl_mon: 1'b0,
          amo_unit: 1'b1,
          byp_dir: PORT_W
      },
      '{  // [12]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd10,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_S
      },
      '{  // [11]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd9,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_N
      },
      '{  // [10]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd8,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_W
      },
      '{  // [9]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd7,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_S
      },
      '{  // [8]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd6,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_S
      },
      '{  // [7]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd5,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_N
      },
      '{  // [6]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd4,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_N
      },
      '{  // [5]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd3,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_E
      },
      '{  // [4]
          kind: NI_INI,
          axi_width: AXI_W128,
          sync: 1'b0,
          index: 4'd2,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_S
      },
      '{  // [3]
          kind: NI_INI,
          axi_width: AXI_W64,
          sync: 1'b0,
          index: 4'd1,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_N
      },
      '{  // [2]
          kind: NI_TGT,
          axi_width: AXI_W128,
          sync: 1'b1,
          index: 4'd1,
          excl_mon: 1'b1,
          amo_unit: 1'b1,
          byp_dir: PORT_E
      },
      '{  // [1]
          kind: NI_TGT,
          axi_width: AXI_W128,
          sync: 1'b1,
          index: 4'd0,
          excl_mon: 1'b0,
          amo_unit: 1'b1,
          byp_dir: PORT_E
      },
      '{  // [0]
          kind: NI_INI,
          axi_width: AXI_W64,
          sync: 1'b0,
          index: 4'd0,
          excl_mon: 1'b0,
          amo_unit: 1'b0,
          byp_dir: PORT_E
      }
  };

  // Initiator index -> node id, target index -> node id, memory set entry -> node id.
  localparam node_id_t [NUM_INI-1:0] INI_NODES = '{
      node_id_t'(15),  // [11]
      node_id_t'(12),  // [10]
      node_id_t'(11),  // [9]
      node_id_t'(10),  // [8]
      node_id_t'(9),  // [7]
      node_id_t'(8),  // [6]
      node_id_t'(7),  // [5]
      node_id_t'(6),  // [4]
      node_id_t'(5),  // [3]
      node_id_t'(4),  // [2]
      node_id_t'(3),  // [1]
      node_id_t'(0)  // [0]
  };
  localparam node_id_t [NUM_TGT-1:0] TGT_NODES = '{
      node_id_t'(14),  // [3]
      node_id_t'(13),  // [2]
      node_id_t'(2),  // [1]
      node_id_t'(1)  // [0]
  };
  localparam node_id_t [NUM_MEM-1:0] MEM_NODES = TGT_NODES;

  // Initiator index -> index of its agent_clk / agent_rst_n input (asynchronous initiators only;
  // the entry of a synchronous initiator is not used).
  localparam logic [NUM_INI-1:0][3:0] AGENT_CLK_IDX = '{
      4'd11,  // [11]
      4'd10,  // [10]
      4'd9,  // [9]
      4'd8,  // [8]
      4'd7,  // [7]
      4'd6,  // [6]
      4'd5,  // [5]
      4'd4,  // [4]
      4'd3,  // [3]
      4'd2,  // [2]
      4'd1,  // [1]
      4'd0  // [0]
  };

  // Address map: 64 GiB of memory interleaved in 4 KB granules across the four memory targets,
  // and a 1 GiB window that goes to memory target 3 alone. Everything else is unmapped (DECERR).
  localparam region_t [NUM_REGIONS-1:0] REGION_TABLE = '{
      '{  // [1]
          base: addr_t'(40'h10_0000_0000),
          size_log2: 6'd30,
          interleaved: 1'b0,
          tgt_node: node_id_t'(14)
      },
      '{  // [0]
          base: addr_t'(40'h00_0000_0000),
          size_log2: 6'd36,
          interleaved: 1'b1,
          tgt_node: node_id_t'(0)
      }
  };

  // Multicast window: MCAST_GROUPS slots of 2 ** MCAST_SLOT_LOG2 bytes; a write into slot g goes
  // to the destination set of group g (register MCAST_GROUP[g]). The window lies outside every
  // region above.
  localparam addr_t MCAST_BASE = addr_t'(40'h20_0000_0000);

  // Core-cluster tiles with an invalidation port (the ten 128-bit core-cluster tiles):
  // bit n = node id n. Invalidation port index -> node id.
  localparam mcast_mask_t INV_NODE_MASK = mcast_mask_t'(16'h9ff0);
  localparam int unsigned NUM_INV = 10;
  localparam node_id_t [NUM_INV-1:0] INV_NODES = '{
      node_id_t'(15),  // [9]
      node_id_t'(12),  // [8]
      node_id_t'(11),  // [7]
      node_id_t'(10),  // [6]
      node_id_t'(9),  // [5]
      node_id_t'(8),  // [4]
      node_id_t'(7),  // [3]
      node_id_t'(6),  // [2]
      node_id_t'(5),  // [1]
      node_id_t'(4)  // [0]
  };
  // Data width of the invalidation ports at the top: the widest tile of INV_NODES (a narrower
  // tile uses the low lanes).
  localparam int unsigned INV_DATA_W = 128;
  localparam int unsigned INV_POIS_W = INV_DATA_W / 64;  // poison bits of an invalidation port

endpackage
