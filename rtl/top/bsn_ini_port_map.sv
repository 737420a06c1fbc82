// bsn_ini_port_map: maps one initiator's flat top-level AXI4 signals (MAX_AXI_W-bit data lanes)
// onto an AXI interface of the port's native width AW. A narrow port uses the low AW bits of
// the data and the low AW/8 strobes; the upper input lanes are ignored and the upper read-data
// lanes are driven to zero. Poison (one bit per 64 data bits, at least one) uses the low
// bsn_ras_pkg::grans(AW) bits of the MAX_AXI_W/64-bit poison signals in the same way.
// Latency: none (wiring only). Handshakes: AXI4, passed through unchanged.
module bsn_ini_port_map #(
    parameter int unsigned AW        = 128,  // native data width of the port
    parameter int unsigned AXI_ID_W  = 8,
    parameter int unsigned MAX_AXI_W = 128
) (
    // Flat top-level signals of one initiator
    input  logic          [       AXI_ID_W-1:0] awid,
    input  logic          [bsn_pkg::ADDR_W-1:0] awaddr,
    input  logic          [                7:0] awlen,
    input  logic          [                2:0] awsize,
    input  logic          [                1:0] awburst,
    input  logic                                awlock,
    input  logic          [                3:0] awcache,
    input  logic          [                2:0] awprot,
    input  logic          [                3:0] awqos,
    input  logic          [                5:0] awatop,
    input  logic                                awvalid,
    output logic                                awready,
    input  logic          [      MAX_AXI_W-1:0] wdata,
    input  logic          [    MAX_AXI_W/8-1:0] wstrb,
    input  logic          [   MAX_AXI_W/64-1:0] wpoison,
    input  logic                                wlast,
    input  logic                                wvalid,
    output logic                                wready,
    output logic          [       AXI_ID_W-1:0] bid,
    output logic          [                1:0] bresp,
    output logic                                bvalid,
    input  logic                                bready,
    input  logic          [       AXI_ID_W-1:0] arid,
    input  logic          [bsn_pkg::ADDR_W-1:0] araddr,
    input  logic          [                7:0] arlen,
    input  logic          [                2:0] arsize,
    input  logic          [                1:0] arburst,
    input  logic                                arlock,
    input  logic          [                3:0] arcache,
    input  logic          [                2:0] arprot,
    input  logic          [                3:0] arqos,
    input  logic                                arvalid,
    output logic                                arready,
    output logic          [       AXI_ID_W-1:0] rid,
    output logic          [      MAX_AXI_W-1:0] rdata,
    output logic          [   MAX_AXI_W/64-1:0] rpoison,
    output logic          [                1:0] rresp,
    output logic                                rlast,
    output logic                                rvalid,
    input  logic                                rready,
    // The same port as an interface at its native width (this side acts for the agent)
           bsn_axi_if.mgr                       axi
);
  if (AW != 32 && AW != 64 && AW != 128) begin : g_bad_width
    $error("bsn_ini_port_map: AW %0d is not 32, 64 or 128", AW);
  end
  if (AW > MAX_AXI_W) begin : g_too_wide
    $error("bsn_ini_port_map: AW %0d above MAX_AXI_W %0d", AW, MAX_AXI_W);
  end

  assign axi.awid    = awid;
  assign axi.awaddr  = awaddr;
  assign axi.awlen   = awlen;
  assign axi.awsize  = awsize;
  assign axi.awburst = awburst;
  assign axi.awlock  = awlock;
  assign axi.awcache = awcache;
  assign axi.awprot  = awprot;
  assign axi.awqos   = awqos;
  assign axi.awatop  = awatop;
  assign axi.awvalid = awvalid;
  assign awready     = axi.awready;

  // The upper lanes of a narrow port carry nothing.
  if (AW < MAX_AXI_W) begin : g_narrow
    logic unused_upper_lanes;
    assign unused_upper_lanes = ^{wdata[MAX_AXI_W-1:AW], wstrb[MAX_AXI_W/8-1:AW/8],
                                  wpoison[MAX_AXI_W/64-1:bsn_ras_pkg::grans(
        AW
    )]};
  end

  assign axi.wdata   = wdata[AW-1:0];
  assign axi.wstrb   = wstrb[AW/8-1:0];
  assign axi.wpoison = wpoison[bsn_ras_pkg::grans(AW)-1:0];
  assign axi.wlast   = wlast;
  assign axi.wvalid  = wvalid;
  assign wready      = axi.wready;

  assign bid         = axi.bid;
  assign bresp       = axi.bresp;
  assign bvalid      = axi.bvalid;
  assign axi.bready  = bready;

  assign axi.arid    = arid;
  assign axi.araddr  = araddr;
  assign axi.arlen   = arlen;
  assign axi.arsize  = arsize;
  assign axi.arburst = arburst;
  assign axi.arlock  = arlock;
  assign axi.arcache = arcache;
  assign axi.arprot  = arprot;
  assign axi.arqos   = arqos;
  assign axi.arvalid = arvalid;
  assign arready     = axi.arready;

  assign rid         = axi.rid;
  assign rdata       = MAX_AXI_W'(axi.rdata);
  assign rresp       = axi.rresp;
  assign rpoison     = (MAX_AXI_W / 64)'(axi.rpoison);
  assign rlast       = axi.rlast;
  assign rvalid      = axi.rvalid;
  assign axi.rready  = rready;

endmodule
