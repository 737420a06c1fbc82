// bsn_edge_pair_top: shipped top of the edge-pair configuration (2 x 2 mesh, 64-bit flits,
// 3 initiators, 1 target).
// Function: fixes bsn_cfg_edge_pair_pkg and instantiates bsn_noc; every port is flat (packed
// arrays indexed by initiator, target or invalidation port index), as listed in
// doc/integration.rst.
// Latency and handshakes: those of bsn_noc (AXI4 on initiator, target and invalidation ports,
// APB4, level irq).
module bsn_edge_pair_top
  import bsn_pkg::*;
  import bsn_cfg_edge_pair_pkg::*;
#(
    parameter int unsigned MAX_AXI_W = 128
) (
    // noc_clk domain
    input  logic                                        noc_clk,
    input  logic                                        noc_rst_n,
    // Agent clock domains, one per asynchronous initiator
    input  logic [NUM_AGENT_CLKS-1:0]                   agent_clk,
    input  logic [NUM_AGENT_CLKS-1:0]                   agent_rst_n,
    // Initiator ports: write address
    input  logic [       NUM_INI-1:0][    AXI_ID_W-1:0] ini_awid,
    input  logic [       NUM_INI-1:0][      ADDR_W-1:0] ini_awaddr,
    input  logic [       NUM_INI-1:0][             7:0] ini_awlen,
    input  logic [       NUM_INI-1:0][             2:0] ini_awsize,
    input  logic [       NUM_INI-1:0][             1:0] ini_awburst,
    input  logic [       NUM_INI-1:0]                   ini_awlock,
    input  logic [       NUM_INI-1:0][             3:0] ini_awcache,
    input  logic [       NUM_INI-1:0][             2:0] ini_awprot,
    input  logic [       NUM_INI-1:0][             3:0] ini_awqos,
    input  logic [       NUM_INI-1:0][             5:0] ini_awatop,
    input  logic [       NUM_INI-1:0]                   ini_awvalid,
    output logic [       NUM_INI-1:0]                   ini_awready,
    // Initiator ports: write data
    input  logic [       NUM_INI-1:0][   MAX_AXI_W-1:0] ini_wdata,
    input  logic [       NUM_INI-1:0][ MAX_AXI_W/8-1:0] ini_wstrb,
    input  logic [       NUM_INI-1:0][MAX_AXI_W/64-1:0] ini_wpoison,
    input  logic [       NUM_INI-1:0]                   ini_wlast,
    input  logic [       NUM_INI-1:0]                   ini_wvalid,
    output logic [       NUM_INI-1:0]                   ini_wready,
    // Initiator ports: write response
    output logic [       NUM_INI-1:0][    AXI_ID_W-1:0] ini_bid,
    output logic [       NUM_INI-1:0][             1:0] ini_bresp,
    output logic [       NUM_INI-1:0]                   ini_bvalid,
    input  logic [       NUM_INI-1:0]                   ini_bready,
    // Initiator ports: read address
    input  logic [       NUM_INI-1:0][    AXI_ID_W-1:0] ini_arid,
    input  logic [       NUM_INI-1:0][      ADDR_W-1:0] ini_araddr,
    input  logic [       NUM_INI-1:0][             7:0] ini_arlen,
    input  logic [       NUM_INI-1:0][             2:0] ini_arsize,
    input  logic [       NUM_INI-1:0][             1:0] ini_arburst,
    input  logic [       NUM_INI-1:0]                   ini_arlock,
    input  logic [       NUM_INI-1:0][             3:0] ini_arcache,
    input  logic [       NUM_INI-1:0][             2:0] ini_arprot,
    input  logic [       NUM_INI-1:0][             3:0] ini_arqos,
    input  logic [       NUM_INI-1:0]                   ini_arvalid,
    output logic [       NUM_INI-1:0]                   ini_arready,
    // Initiator ports: read data
    output logic [       NUM_INI-1:0][    AXI_ID_W-1:0] ini_rid,
    output logic [       NUM_INI-1:0][   MAX_AXI_W-1:0] ini_rdata,
    output logic [       NUM_INI-1:0][             1:0] ini_rresp,
    output logic [       NUM_INI-1:0][MAX_AXI_W/64-1:0] ini_rpoison,
    output logic [       NUM_INI-1:0]                   ini_rlast,
    output logic [       NUM_INI-1:0]                   ini_rvalid,
    input  logic [       NUM_INI-1:0]                   ini_rready,
    // Target ports: write address
    output logic [       NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_awid,
    output logic [       NUM_TGT-1:0][      ADDR_W-1:0] tgt_awaddr,
    output logic [       NUM_TGT-1:0][             7:0] tgt_awlen,
    output logic [       NUM_TGT-1:0][             2:0] tgt_awsize,
    output logic [       NUM_TGT-1:0][             1:0] tgt_awburst,
    output logic [       NUM_TGT-1:0]                   tgt_awlock,
    output logic [       NUM_TGT-1:0][             3:0] tgt_awcache,
    output logic [       NUM_TGT-1:0][             2:0] tgt_awprot,
    output logic [       NUM_TGT-1:0][             3:0] tgt_awqos,
    output logic [       NUM_TGT-1:0][             5:0] tgt_awatop,
    output logic [       NUM_TGT-1:0]                   tgt_awvalid,
    input  logic [       NUM_TGT-1:0]                   tgt_awready,
    // Target ports: write data
    output logic [       NUM_TGT-1:0][      FLIT_W-1:0] tgt_wdata,
    output logic [       NUM_TGT-1:0][    FLIT_W/8-1:0] tgt_wstrb,
    output logic [       NUM_TGT-1:0][   FLIT_W/64-1:0] tgt_wpoison,
    output logic [       NUM_TGT-1:0]                   tgt_wlast,
    output logic [       NUM_TGT-1:0]                   tgt_wvalid,
    input  logic [       NUM_TGT-1:0]                   tgt_wready,
    // Target ports: write response
    input  logic [       NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_bid,
    input  logic [       NUM_TGT-1:0][             1:0] tgt_bresp,
    input  logic [       NUM_TGT-1:0]                   tgt_bvalid,
    output logic [       NUM_TGT-1:0]                   tgt_bready,
    // Target ports: read address
    output logic [       NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_arid,
    output logic [       NUM_TGT-1:0][      ADDR_W-1:0] tgt_araddr,
    output logic [       NUM_TGT-1:0][             7:0] tgt_arlen,
    output logic [       NUM_TGT-1:0][             2:0] tgt_arsize,
    output logic [       NUM_TGT-1:0][             1:0] tgt_arburst,
    output logic [       NUM_TGT-1:0]                   tgt_arlock,
    output logic [       NUM_TGT-1:0][             3:0] tgt_arcache,
    output logic [       NUM_TGT-1:0][             2:0] tgt_arprot,
    output logic [       NUM_TGT-1:0][             3:0] tgt_arqos,
    output logic [       NUM_TGT-1:0]                   tgt_arvalid,
    input  logic [       NUM_TGT-1:0]                   tgt_arready,
    // Target ports: read data
    input  logic [       NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_rid,
    input  logic [       NUM_TGT-1:0][      FLIT_W-1:0] tgt_rdata,
    input  logic [       NUM_TGT-1:0][             1:0] tgt_rresp,
    input  logic [       NUM_TGT-1:0][   FLIT_W/64-1:0] tgt_rpoison,
    input  logic [       NUM_TGT-1:0]                   tgt_rlast,
    input  logic [       NUM_TGT-1:0]                   tgt_rvalid,
    output logic [       NUM_TGT-1:0]                   tgt_rready,
    // Invalidation ports (write-only AXI4 managers, the tile's clock): write address
    output logic [       NUM_INV-1:0]                   inv_awid,
    output logic [       NUM_INV-1:0][      ADDR_W-1:0] inv_awaddr,
    output logic [       NUM_INV-1:0][             7:0] inv_awlen,
    output logic [       NUM_INV-1:0][             2:0] inv_awsize,
    output logic [       NUM_INV-1:0][             1:0] inv_awburst,
    output logic [       NUM_INV-1:0][             3:0] inv_awcache,
    output logic [       NUM_INV-1:0][             2:0] inv_awprot,
    output logic [       NUM_INV-1:0][             3:0] inv_awqos,
    output logic [       NUM_INV-1:0]                   inv_awvalid,
    input  logic [       NUM_INV-1:0]                   inv_awready,
    // Invalidation ports: write data
    output logic [       NUM_INV-1:0][  INV_DATA_W-1:0] inv_wdata,
    output logic [       NUM_INV-1:0][INV_DATA_W/8-1:0] inv_wstrb,
    output logic [       NUM_INV-1:0][  INV_POIS_W-1:0] inv_wpoison,
    output logic [       NUM_INV-1:0]                   inv_wlast,
    output logic [       NUM_INV-1:0]                   inv_wvalid,
    input  logic [       NUM_INV-1:0]                   inv_wready,
    // Invalidation ports: write response
    input  logic [       NUM_INV-1:0]                   inv_bid,
    input  logic [       NUM_INV-1:0][             1:0] inv_bresp,
    input  logic [       NUM_INV-1:0]                   inv_bvalid,
    output logic [       NUM_INV-1:0]                   inv_bready,
    // APB4 register port (apb_clk domain)
    input  logic                                        apb_clk,
    input  logic                                        presetn,
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic [              11:0]                   paddr,
    input  logic [              31:0]                   pwdata,
    input  logic [               3:0]                   pstrb,
    input  logic [               2:0]                   pprot,
    output logic [              31:0]                   prdata,
    output logic                                        pready,
    output logic                                        pslverr,
    // Interrupt (apb_clk domain, level)
    output logic                                        irq,
    // Q-Channel of the fabric quiesce (qreq_n asynchronous; qaccept_n and qdeny on noc_clk;
    // qactive asynchronous: the initiator ports' ARVALID and AWVALID and an APB access that
    // waits for noc_clk raise it without noc_clk)
    input  logic                                        qreq_n = 1'b1,
    output logic                                        qaccept_n,
    output logic                                        qdeny,
    output logic                                        qactive
);
  // Every port of bsn_noc has the same name here: connect them all by name.
  bsn_noc #(
      .MESH_X          (MESH_X),
      .MESH_Y          (MESH_Y),
      .FLIT_W          (FLIT_W),
      .VC_DEPTH        (VC_DEPTH),
      .NUM_INI         (NUM_INI),
      .NUM_TGT         (NUM_TGT),
      .NUM_MEM         (NUM_MEM),
      .ROB_ENTRIES     (ROB_ENTRIES),
      .ID_TRK_ENTRIES  (ID_TRK_ENTRIES),
      .AXI_ID_W        (AXI_ID_W),
      .TGT_ID_W        (TGT_ID_W),
      .TGT_TRK_ENTRIES (TGT_TRK_ENTRIES),
      .TGT_HI_RESERVED (TGT_HI_RESERVED),
      .TGT_EXCL_ENTRIES(TGT_EXCL_ENTRIES),
      .SA_AGE_BOUND    (SA_AGE_BOUND),
      .NUM_REGIONS     (NUM_REGIONS),
      .NUM_AGENT_CLKS  (NUM_AGENT_CLKS),
      .CONFIG_ID       (1),
      .NODE_TABLE      (NODE_TABLE),
      .INI_NODES       (INI_NODES),
      .TGT_NODES       (TGT_NODES),
      .MEM_NODES       (MEM_NODES),
      .AGENT_CLK_IDX   (AGENT_CLK_IDX),
      .REGION_TABLE    (REGION_TABLE),
      .MCAST_BASE      (MCAST_BASE),
      .INV_NODE_MASK   (INV_NODE_MASK),
      .MAX_AXI_W       (MAX_AXI_W),
      .NUM_INV         (NUM_INV),
      .INV_NODES       (INV_NODES),
      .INV_DATA_W      (INV_DATA_W)
  ) u_noc (
      .*
  );

endmodule
