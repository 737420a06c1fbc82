// Address decode of the initiator NI: region match and target coordinates.
//
// Function: compares the request address with every region of REGION_TABLE (constant-mask
// equality of addr[ADDR_W-1:size_log2] with the region base) and returns the hit flag, the
// target node's coordinates and the first-hop XY route from this node (node_x, node_y). An
// interleaved region's target is MEM_NODES[addr[12 +: log2(NUM_MEM)]]. Target coordinates are
// elaboration constants (x = id mod MESH_X on constants only); the route of each target is a
// compare of those constants with this node's coordinate straps, which are constant too, so the
// address path is the region compare and a selection; regions are checked at elaboration not to
// overlap, so at most one hits. No hit is a decode error: hit is low and the coordinates are zero.
// Node bypass: with a fault map applied the route is the fault-aware first-hop route (fault_cfg
// is a register that changes only while the fabric is drained, so it is off the address path).
// Latency: combinational; the caller registers the result with the packet header.
// Handshakes: none.
module bsn_ini_decode #(
    parameter int unsigned                         MESH_X       = 4,
    parameter int unsigned                         NUM_REGIONS  = 2,
    parameter bsn_pkg::region_t  [NUM_REGIONS-1:0] REGION_TABLE = '0,
    parameter int unsigned                         NUM_MEM      = 4,
    parameter bsn_pkg::node_id_t [    NUM_MEM-1:0] MEM_NODES    = '0
) (
    // This node's coordinates (straps, constant)
    input  bsn_pkg::coord_t   node_x,
    input  bsn_pkg::coord_t   node_y,
    // Applied node-bypass fault configuration (static while traffic flows)
    input  bsn_pkg::byp_cfg_t fault_cfg,
    // Request address
    input  bsn_pkg::addr_t    addr,
    // Decode result
    output logic              hit,
    output bsn_pkg::coord_t   dst_x,
    output bsn_pkg::coord_t   dst_y,
    output bsn_pkg::port_e    route
);
  import bsn_pkg::*;

  localparam int unsigned MemSelW = (NUM_MEM > 1) ? $clog2(NUM_MEM) : 1;
  localparam int unsigned MaxCoord = (1 << COORD_W);

  // Decoded target: coordinates and the route at this node's router.
  typedef struct packed {
    coord_t x;
    coord_t y;
    port_e  route;
  } dst_t;

  localparam int unsigned DstW = $bits(dst_t);

  if (NUM_REGIONS < 1) begin : g_bad_regions
    $error("bsn_ini_decode: NUM_REGIONS must be at least 1");
  end
  if (NUM_MEM < 1 || (NUM_MEM & (NUM_MEM - 1)) != 0) begin : g_bad_mem
    $error("bsn_ini_decode: NUM_MEM must be a power of two");
  end
  if (MESH_X < 1 || MESH_X > MaxCoord) begin : g_bad_mesh_x
    $error("bsn_ini_decode: MESH_X must be between 1 and 2**COORD_W");
  end

  // Target coordinates of every memory set entry (constants) and the route toward it.
  dst_t [NUM_MEM-1:0] mem_dst;

  for (genvar m = 0; m < NUM_MEM; m++) begin : g_mem
    localparam int unsigned MemX = int'(MEM_NODES[m]) % MESH_X;
    localparam int unsigned MemY = int'(MEM_NODES[m]) / MESH_X;
    if (MemY >= MaxCoord) begin : g_bad_mem_node
      $error("bsn_ini_decode: MEM_NODES entry outside the mesh");
    end
    assign mem_dst[m].x = coord_t'(MemX);
    assign mem_dst[m].y = coord_t'(MemY);
    assign mem_dst[m].route = bsn_byp_pkg::first_hop_route(
        node_x, node_y, coord_t'(MemX), coord_t'(MemY), fault_cfg
    );
  end

  // Interleaved target: the memory set entry selected by the 4 KB granule index.
  dst_t mem_sel;

  if (NUM_MEM > 1) begin : g_mem_sel
    logic [MemSelW-1:0] mem_idx;
    assign mem_idx = addr[INTERLEAVE_LSB+:MemSelW];
    assign mem_sel = mem_dst[mem_idx];
  end else begin : g_mem_one
    assign mem_sel = mem_dst[0];
  end

  // Region compare and selection. Regions do not overlap (checked below), so the hit vector is
  // one-hot or zero and the selection is an AND-OR of constants.
  logic [NUM_REGIONS-1:0]           region_hit;
  logic [NUM_REGIONS-1:0][DstW-1:0] region_dst_masked;

  for (genvar r = 0; r < NUM_REGIONS; r++) begin : g_region
    localparam int unsigned SizeLog2 = int'(REGION_TABLE[r].size_log2);
    localparam logic [63:0] SizeMask = (64'd1 << SizeLog2) - 64'd1;
    localparam addr_t Mask = ~addr_t'(SizeMask);
    localparam addr_t Base = REGION_TABLE[r].base;
    localparam int unsigned TgtX = int'(REGION_TABLE[r].tgt_node) % MESH_X;
    localparam int unsigned TgtY = int'(REGION_TABLE[r].tgt_node) / MESH_X;

    if (SizeLog2 < INTERLEAVE_LSB || SizeLog2 > ADDR_W) begin : g_bad_size
      $error("bsn_ini_decode: region size_log2 must be between 12 and ADDR_W");
    end
    if ((Base & ~Mask) != '0) begin : g_bad_base
      $error("bsn_ini_decode: region base not aligned to its size");
    end
    if (!REGION_TABLE[r].interleaved && TgtY >= MaxCoord) begin : g_bad_tgt
      $error("bsn_ini_decode: region target node outside the mesh");
    end
    for (genvar o = 0; o < r; o++) begin : g_overlap
      localparam int unsigned OtherLog2 = int'(REGION_TABLE[o].size_log2);
      localparam logic [63:0] OtherSizeMask = (64'd1 << OtherLog2) - 64'd1;
      localparam addr_t OtherMask = ~addr_t'(OtherSizeMask);
      if (((Base ^ REGION_TABLE[o].base) & Mask & OtherMask) == '0) begin : g_bad_overlap
        $error("bsn_ini_decode: address regions overlap");
      end
    end

    dst_t region_dst;

    assign region_hit[r] = ((addr ^ Base) & Mask) == '0;

    if (REGION_TABLE[r].interleaved) begin : g_interleaved
      assign region_dst = mem_sel;
    end else begin : g_single
      assign region_dst.x = coord_t'(TgtX);
      assign region_dst.y = coord_t'(TgtY);
      assign region_dst.route = bsn_byp_pkg::first_hop_route(
          node_x, node_y, coord_t'(TgtX), coord_t'(TgtY), fault_cfg
      );
    end

    assign region_dst_masked[r] = region_hit[r] ? region_dst : '0;
  end

  // Without an interleaved region the memory set selection is not used.
  logic unused_mem_sel;
  assign unused_mem_sel = ^mem_sel;

  dst_t dst;

  always_comb begin
    dst = '0;
    for (int unsigned r = 0; r < NUM_REGIONS; r++) begin
      dst = dst | dst_t'(region_dst_masked[r]);
    end
  end

  assign hit   = |region_hit;
  assign dst_x = dst.x;
  assign dst_y = dst.y;
  assign route = dst.route;

endmodule
