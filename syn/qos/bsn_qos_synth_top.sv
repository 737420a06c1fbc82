// bsn_qos_synth_top: flat-port wrapper of one bsn_qos_regulator for synthesis and timing.
// Function: brings every signal of the regulator's up-side AXI4 subordinate port and dn-side
// AXI4 manager port (agent_clk) and of its bsn_qos_cfg_if port (apb_clk) out to flat ports.
// Parameters: a server-mesh 128-bit initiator, AXI_ID_W 8, ADDR_W 40.
// Latency: that of bsn_qos_regulator. Handshakes: AXI4 valid/ready on both AXI ports; the cfg
// port's commit, clear and snapshot handshakes.
module bsn_qos_synth_top
  import bsn_pkg::*;
  import bsn_qos_pkg::*;
  import bsn_cfg_server_mesh_pkg::*;
#(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ID_W   = AXI_ID_W
) (
    // Agent domain: clock and synchronous reset
    input  logic                                       agent_clk,
    input  logic                                       agent_rst,
    // Up AXI4 subordinate port (from the initiator): write address
    input  logic      [                      ID_W-1:0] up_awid,
    input  logic      [                    ADDR_W-1:0] up_awaddr,
    input  logic      [                           7:0] up_awlen,
    input  logic      [                           2:0] up_awsize,
    input  logic      [                           1:0] up_awburst,
    input  logic                                       up_awlock,
    input  logic      [                           3:0] up_awcache,
    input  logic      [                           2:0] up_awprot,
    input  logic      [                           3:0] up_awqos,
    input  logic      [                           5:0] up_awatop,
    input  logic                                       up_awvalid,
    output logic                                       up_awready,
    // Up AXI4 subordinate port (from the initiator): write data
    input  logic      [                    DATA_W-1:0] up_wdata,
    input  logic      [                  DATA_W/8-1:0] up_wstrb,
    input  logic      [bsn_ras_pkg::grans(DATA_W)-1:0] up_wpoison,
    input  logic                                       up_wlast,
    input  logic                                       up_wvalid,
    output logic                                       up_wready,
    // Up AXI4 subordinate port (from the initiator): write response
    output logic      [                      ID_W-1:0] up_bid,
    output logic      [                           1:0] up_bresp,
    output logic                                       up_bvalid,
    input  logic                                       up_bready,
    // Up AXI4 subordinate port (from the initiator): read address
    input  logic      [                      ID_W-1:0] up_arid,
    input  logic      [                    ADDR_W-1:0] up_araddr,
    input  logic      [                           7:0] up_arlen,
    input  logic      [                           2:0] up_arsize,
    input  logic      [                           1:0] up_arburst,
    input  logic                                       up_arlock,
    input  logic      [                           3:0] up_arcache,
    input  logic      [                           2:0] up_arprot,
    input  logic      [                           3:0] up_arqos,
    input  logic                                       up_arvalid,
    output logic                                       up_arready,
    // Up AXI4 subordinate port (from the initiator): read data
    output logic      [                      ID_W-1:0] up_rid,
    output logic      [                    DATA_W-1:0] up_rdata,
    output logic      [                           1:0] up_rresp,
    output logic      [bsn_ras_pkg::grans(DATA_W)-1:0] up_rpoison,
    output logic                                       up_rlast,
    output logic                                       up_rvalid,
    input  logic                                       up_rready,
    // Dn AXI4 manager port (toward the adapter): write address
    output logic      [                      ID_W-1:0] dn_awid,
    output logic      [                    ADDR_W-1:0] dn_awaddr,
    output logic      [                           7:0] dn_awlen,
    output logic      [                           2:0] dn_awsize,
    output logic      [                           1:0] dn_awburst,
    output logic                                       dn_awlock,
    output logic      [                           3:0] dn_awcache,
    output logic      [                           2:0] dn_awprot,
    output logic      [                           3:0] dn_awqos,
    output logic      [                           5:0] dn_awatop,
    output logic                                       dn_awvalid,
    input  logic                                       dn_awready,
    // Dn AXI4 manager port (toward the adapter): write data
    output logic      [                    DATA_W-1:0] dn_wdata,
    output logic      [                  DATA_W/8-1:0] dn_wstrb,
    output logic      [bsn_ras_pkg::grans(DATA_W)-1:0] dn_wpoison,
    output logic                                       dn_wlast,
    output logic                                       dn_wvalid,
    input  logic                                       dn_wready,
    // Dn AXI4 manager port (toward the adapter): write response
    input  logic      [                      ID_W-1:0] dn_bid,
    input  logic      [                           1:0] dn_bresp,
    input  logic                                       dn_bvalid,
    output logic                                       dn_bready,
    // Dn AXI4 manager port (toward the adapter): read address
    output logic      [                      ID_W-1:0] dn_arid,
    output logic      [                    ADDR_W-1:0] dn_araddr,
    output logic      [                           7:0] dn_arlen,
    output logic      [                           2:0] dn_arsize,
    output logic      [                           1:0] dn_arburst,
    output logic                                       dn_arlock,
    output logic      [                           3:0] dn_arcache,
    output logic      [                           2:0] dn_arprot,
    output logic      [                           3:0] dn_arqos,
    output logic                                       dn_arvalid,
    input  logic                                       dn_arready,
    // Dn AXI4 manager port (toward the adapter): read data
    input  logic      [                      ID_W-1:0] dn_rid,
    input  logic      [                    DATA_W-1:0] dn_rdata,
    input  logic      [                           1:0] dn_rresp,
    input  logic      [bsn_ras_pkg::grans(DATA_W)-1:0] dn_rpoison,
    input  logic                                       dn_rlast,
    input  logic                                       dn_rvalid,
    output logic                                       dn_rready,
    // Configuration port (apb_clk domain): clock and synchronous reset
    input  logic                                       apb_clk,
    input  logic                                       apb_rst,
    // Configuration port: shadow set and commit, counter clear, status snapshots
    input  qos_cfg_t                                   cfg_set,
    input  logic                                       cfg_commit_valid,
    output logic                                       cfg_commit_ready,
    input  logic                                       cfg_clear_valid,
    output logic                                       cfg_clear_ready,
    output logic                                       cfg_snap_valid,
    output qos_snap_t                                  cfg_snap
);

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) up ();

  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W),
      .ID_W  (ID_W)
  ) dn ();

  bsn_qos_cfg_if cfg ();

  // Up write address
  assign up.awid          = up_awid;
  assign up.awaddr        = up_awaddr;
  assign up.awlen         = up_awlen;
  assign up.awsize        = up_awsize;
  assign up.awburst       = up_awburst;
  assign up.awlock        = up_awlock;
  assign up.awcache       = up_awcache;
  assign up.awprot        = up_awprot;
  assign up.awqos         = up_awqos;
  assign up.awatop        = up_awatop;
  assign up.awvalid       = up_awvalid;
  assign up_awready       = up.awready;
  // Up write data
  assign up.wdata         = up_wdata;
  assign up.wstrb         = up_wstrb;
  assign up.wpoison       = up_wpoison;
  assign up.wlast         = up_wlast;
  assign up.wvalid        = up_wvalid;
  assign up_wready        = up.wready;
  // Up write response
  assign up_bid           = up.bid;
  assign up_bresp         = up.bresp;
  assign up_bvalid        = up.bvalid;
  assign up.bready        = up_bready;
  // Up read address
  assign up.arid          = up_arid;
  assign up.araddr        = up_araddr;
  assign up.arlen         = up_arlen;
  assign up.arsize        = up_arsize;
  assign up.arburst       = up_arburst;
  assign up.arlock        = up_arlock;
  assign up.arcache       = up_arcache;
  assign up.arprot        = up_arprot;
  assign up.arqos         = up_arqos;
  assign up.arvalid       = up_arvalid;
  assign up_arready       = up.arready;
  // Up read data
  assign up_rid           = up.rid;
  assign up_rdata         = up.rdata;
  assign up_rresp         = up.rresp;
  assign up_rpoison       = up.rpoison;
  assign up_rlast         = up.rlast;
  assign up_rvalid        = up.rvalid;
  assign up.rready        = up_rready;
  // Dn write address
  assign dn_awid          = dn.awid;
  assign dn_awaddr        = dn.awaddr;
  assign dn_awlen         = dn.awlen;
  assign dn_awsize        = dn.awsize;
  assign dn_awburst       = dn.awburst;
  assign dn_awlock        = dn.awlock;
  assign dn_awcache       = dn.awcache;
  assign dn_awprot        = dn.awprot;
  assign dn_awqos         = dn.awqos;
  assign dn_awatop        = dn.awatop;
  assign dn_awvalid       = dn.awvalid;
  assign dn.awready       = dn_awready;
  // Dn write data
  assign dn_wdata         = dn.wdata;
  assign dn_wstrb         = dn.wstrb;
  assign dn_wpoison       = dn.wpoison;
  assign dn_wlast         = dn.wlast;
  assign dn_wvalid        = dn.wvalid;
  assign dn.wready        = dn_wready;
  // Dn write response
  assign dn.bid           = dn_bid;
  assign dn.bresp         = dn_bresp;
  assign dn.bvalid        = dn_bvalid;
  assign dn_bready        = dn.bready;
  // Dn read address
  assign dn_arid          = dn.arid;
  assign dn_araddr        = dn.araddr;
  assign dn_arlen         = dn.arlen;
  assign dn_arsize        = dn.arsize;
  assign dn_arburst       = dn.arburst;
  assign dn_arlock        = dn.arlock;
  assign dn_arcache       = dn.arcache;
  assign dn_arprot        = dn.arprot;
  assign dn_arqos         = dn.arqos;
  assign dn_arvalid       = dn.arvalid;
  assign dn.arready       = dn_arready;
  // Dn read data
  assign dn.rid           = dn_rid;
  assign dn.rdata         = dn_rdata;
  assign dn.rresp         = dn_rresp;
  assign dn.rpoison       = dn_rpoison;
  assign dn.rlast         = dn_rlast;
  assign dn.rvalid        = dn_rvalid;
  assign dn_rready        = dn.rready;

  // Configuration port
  assign cfg.cfg          = cfg_set;
  assign cfg.commit_valid = cfg_commit_valid;
  assign cfg_commit_ready = cfg.commit_ready;
  assign cfg.clear_valid  = cfg_clear_valid;
  assign cfg_clear_ready  = cfg.clear_ready;
  assign cfg_snap_valid   = cfg.snap_valid;
  assign cfg_snap         = cfg.snap;

  bsn_qos_regulator #(
      .DATA_W(DATA_W),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_regulator (
      .agent_clk(agent_clk),
      .agent_rst(agent_rst),
      .up       (up),
      .dn       (dn),
      .apb_clk  (apb_clk),
      .apb_rst  (apb_rst),
      .cfg      (cfg)
  );

endmodule
