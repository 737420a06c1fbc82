// bsn_ep_inv_adapter_sync_top: flat-port wrapper of one synchronous invalidation-port
// bsn_axi_adapter for its layout and timing.
// Function: the adapter as the tops use it at an invalidation port of a synchronous tile
// (manager-to-tile direction, SYNC = 1): its agent side takes the invalidation NI's write-only
// AXI4 manager port at the flit width, its NI side is the tile's port at the tile's width, both
// on noc_clk. The write channels come out to flat ports; the read channels are tied as in the
// tops (the NI issues no read: AR held idle, R taken; the tile side answers no read), and AWID,
// AWLOCK and AWATOP are 0, as the invalidation NI drives them. Parameters: edge-pair
// (bsn_cfg_edge_pair_pkg), AXI ID 1 bit; FLIT_W 64 to TILE_W 128 (upsizer, the 128-bit tile).
// Latency: that of bsn_axi_adapter. Handshakes: AXI4 valid/ready on both ports.
module bsn_ep_inv_adapter_sync_top
  import bsn_pkg::*;
  import bsn_cfg_edge_pair_pkg::*;
#(
    parameter int unsigned AGENT_W = FLIT_W,
    parameter int unsigned TILE_W  = 128,
    parameter int unsigned ID_W    = 1
) (
    // Clock and synchronous reset (noc_clk, both sides)
    input  logic                                   clk,
    input  logic                                   rst,
    // Invalidation NI's manager port: write address
    input  logic [                     ADDR_W-1:0] ni_awaddr,
    input  logic [                            7:0] ni_awlen,
    input  logic [                            2:0] ni_awsize,
    input  logic [                            1:0] ni_awburst,
    input  logic [                            3:0] ni_awcache,
    input  logic [                            2:0] ni_awprot,
    input  logic [                            3:0] ni_awqos,
    input  logic                                   ni_awvalid,
    output logic                                   ni_awready,
    // Invalidation NI's manager port: write data
    input  logic [                    AGENT_W-1:0] ni_wdata,
    input  logic [                  AGENT_W/8-1:0] ni_wstrb,
    input  logic [bsn_ras_pkg::grans(AGENT_W)-1:0] ni_wpoison,
    input  logic                                   ni_wlast,
    input  logic                                   ni_wvalid,
    output logic                                   ni_wready,
    // Invalidation NI's manager port: write response
    output logic [                       ID_W-1:0] ni_bid,
    output logic [                            1:0] ni_bresp,
    output logic                                   ni_bvalid,
    input  logic                                   ni_bready,
    // Tile port: write address
    output logic [                       ID_W-1:0] tile_awid,
    output logic [                     ADDR_W-1:0] tile_awaddr,
    output logic [                            7:0] tile_awlen,
    output logic [                            2:0] tile_awsize,
    output logic [                            1:0] tile_awburst,
    output logic [                            3:0] tile_awcache,
    output logic [                            2:0] tile_awprot,
    output logic [                            3:0] tile_awqos,
    output logic                                   tile_awvalid,
    input  logic                                   tile_awready,
    // Tile port: write data
    output logic [                     TILE_W-1:0] tile_wdata,
    output logic [                   TILE_W/8-1:0] tile_wstrb,
    output logic [ bsn_ras_pkg::grans(TILE_W)-1:0] tile_wpoison,
    output logic                                   tile_wlast,
    output logic                                   tile_wvalid,
    input  logic                                   tile_wready,
    // Tile port: write response
    input  logic [                       ID_W-1:0] tile_bid,
    input  logic [                            1:0] tile_bresp,
    input  logic                                   tile_bvalid,
    output logic                                   tile_bready
);

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(AGENT_W),
      .ID_W  (ID_W)
  ) ni ();

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(TILE_W),
      .ID_W  (ID_W)
  ) tile ();

  // Invalidation NI write address: ID, lock and atomic fields 0 as the NI drives them
  assign ni.awid      = '0;
  assign ni.awaddr    = ni_awaddr;
  assign ni.awlen     = ni_awlen;
  assign ni.awsize    = ni_awsize;
  assign ni.awburst   = ni_awburst;
  assign ni.awlock    = 1'b0;
  assign ni.awcache   = ni_awcache;
  assign ni.awprot    = ni_awprot;
  assign ni.awqos     = ni_awqos;
  assign ni.awatop    = '0;
  assign ni.awvalid   = ni_awvalid;
  assign ni_awready   = ni.awready;
  // Invalidation NI write data and response
  assign ni.wdata     = ni_wdata;
  assign ni.wstrb     = ni_wstrb;
  assign ni.wpoison   = ni_wpoison;
  assign ni.wlast     = ni_wlast;
  assign ni.wvalid    = ni_wvalid;
  assign ni_wready    = ni.wready;
  assign ni_bid       = ni.bid;
  assign ni_bresp     = ni.bresp;
  assign ni_bvalid    = ni.bvalid;
  assign ni.bready    = ni_bready;
  // Invalidation NI read channels: no read is issued
  assign ni.arid      = '0;
  assign ni.araddr    = '0;
  assign ni.arlen     = '0;
  assign ni.arsize    = '0;
  assign ni.arburst   = '0;
  assign ni.arlock    = 1'b0;
  assign ni.arcache   = '0;
  assign ni.arprot    = '0;
  assign ni.arqos     = '0;
  assign ni.arvalid   = 1'b0;
  assign ni.rready    = 1'b1;
  // Tile write address, data and response
  assign tile_awid    = tile.awid;
  assign tile_awaddr  = tile.awaddr;
  assign tile_awlen   = tile.awlen;
  assign tile_awsize  = tile.awsize;
  assign tile_awburst = tile.awburst;
  assign tile_awcache = tile.awcache;
  assign tile_awprot  = tile.awprot;
  assign tile_awqos   = tile.awqos;
  assign tile_awvalid = tile.awvalid;
  assign tile.awready = tile_awready;
  assign tile_wdata   = tile.wdata;
  assign tile_wstrb   = tile.wstrb;
  assign tile_wpoison = tile.wpoison;
  assign tile_wlast   = tile.wlast;
  assign tile_wvalid  = tile.wvalid;
  assign tile.wready  = tile_wready;
  assign tile.bid     = tile_bid;
  assign tile.bresp   = tile_bresp;
  assign tile.bvalid  = tile_bvalid;
  assign tile_bready  = tile.bready;
  // Tile read channels: no subordinate answers, as in the tops
  assign tile.arready = 1'b0;
  assign tile.rid     = '0;
  assign tile.rdata   = '0;
  assign tile.rresp   = '0;
  assign tile.rpoison = '0;
  assign tile.rlast   = 1'b0;
  assign tile.rvalid  = 1'b0;

  logic unused;
  assign unused = ^{ni.arready, ni.rid, ni.rdata, ni.rresp, ni.rpoison, ni.rlast, ni.rvalid,
                    tile.awlock, tile.awatop, tile.arid, tile.araddr, tile.arlen, tile.arsize,
                    tile.arburst, tile.arlock, tile.arcache, tile.arprot, tile.arqos,
                    tile.arvalid, tile.rready};

  bsn_axi_adapter #(
      .AGENT_W(AGENT_W),
      .NI_W   (TILE_W),
      .ID_W   (ID_W),
      .SYNC   (1'b1)
  ) u_inv_adapter (
      .agent_clk(clk),
      .agent_rst(rst),
      .agent    (ni),
      .noc_clk  (clk),
      .noc_rst  (rst),
      .ni       (tile)
  );

endmodule
