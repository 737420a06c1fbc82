// bsn_tb_top_server: top-level harness of bsn_server_mesh_top (server-mesh configuration).
// Function: instantiates the shipped top (or, with BSN_TB_SYNC_INI, bsn_noc at the same
// parameters with that initiator synchronous), generates noc_clk (1.6 ns), one agent_clk
// per asynchronous initiator (about 2.5 ns, each with its own period and phase) and apb_clk
// (10 ns), asserts every reset together at time zero and on a test's request, connects one
// bsn_axi_if per initiator and per target to the flat top ports (a narrow port on the low
// lanes; the unused upper input lanes carry inverted data, so a port that used them would fail),
// the AXI5 poison signals beside each port (bsn_axi_poison_if), one bsn_axi_if per invalidation
// port (its tile's clock and low lanes; the environment's subordinate agents), the APB
// interface, builds the environment and runs the test named by +test=<name>.
module bsn_tb_top_server;
  import bsn_pkg::*;
  import bsn_tb_common_pkg::*;
  import bsn_axi_agent_pkg::*;
  import bsn_apb_agent_pkg::*;
  import bsn_model_pkg::*;
  import bsn_top_env_pkg::*;
  import bsn_top_tests_pkg::*;

  localparam int unsigned NUM_NODES = bsn_cfg_server_mesh_pkg::NUM_NODES;
  localparam int unsigned NUM_INI = bsn_cfg_server_mesh_pkg::NUM_INI;
  localparam int unsigned NUM_TGT = bsn_cfg_server_mesh_pkg::NUM_TGT;
  localparam int unsigned NUM_AGENT_CLKS = bsn_cfg_server_mesh_pkg::NUM_AGENT_CLKS;
  localparam int unsigned AXI_ID_W = bsn_cfg_server_mesh_pkg::AXI_ID_W;
  localparam int unsigned TGT_ID_W = bsn_cfg_server_mesh_pkg::TGT_ID_W;
  localparam int unsigned FLIT_W = bsn_cfg_server_mesh_pkg::FLIT_W;
  localparam int unsigned NUM_INV = bsn_cfg_server_mesh_pkg::NUM_INV;
  localparam int unsigned INV_DATA_W = bsn_cfg_server_mesh_pkg::INV_DATA_W;
  localparam int unsigned MAX_AXI_W = 128;
  // This build marks one initiator's node synchronous (BSN_TB_SYNC_INI = its index) and
  // elaborates bsn_noc with the configuration's parameters otherwise unchanged.
`ifdef BSN_TB_SYNC_INI
  localparam int unsigned SYNC_NODE = bsn_cfg_server_mesh_pkg::INI_NODES[`BSN_TB_SYNC_INI];
  localparam bit [31:0] SYNC_NODES = 32'd1 << SYNC_NODE;
`else
  localparam bit [31:0] SYNC_NODES = 32'd0;
`endif

  function automatic node_cfg_t [NUM_NODES-1:0] sync_table();
    node_cfg_t [NUM_NODES-1:0] t = bsn_cfg_server_mesh_pkg::NODE_TABLE;
    for (int n = 0; n < NUM_NODES; n++) if (SYNC_NODES[n]) t[n].sync = 1'b1;
    return t;
  endfunction

  localparam node_cfg_t [NUM_NODES-1:0] NODE_TABLE = sync_table();

  // Clock half periods in ps, and the reset length (more than 8 apb_clk cycles).
  localparam int unsigned NOC_HALF = 800;
  localparam int unsigned APB_HALF = 5000;
  localparam int unsigned AGENT_HALF = 1250;
  localparam int unsigned RST_LEN = 12 * 2 * APB_HALF;

  // ---- Clocks ----
  logic                      noc_clk;
  logic                      apb_clk;
  wire  [NUM_AGENT_CLKS-1:0] agent_clk;

  initial begin
    apb_clk = 1'b0;
    #(1234);
    forever #(APB_HALF) apb_clk = ~apb_clk;
  end

  // Each agent clock has its own half period (AGENT_HALF + c * skew ps) and phase; +agent_skew=<ps>
  // changes the step (default 7 ps; 0 gives one common agent clock, for speed experiments only).
  for (genvar c = 0; c < NUM_AGENT_CLKS; c++) begin : g_agent_clk
    logic clk_c;
    initial begin
      int unsigned skew;
      if (!$value$plusargs("agent_skew=%d", skew)) skew = 7;
      clk_c = 1'b0;
      #(311 + ((skew == 0) ? 0 : 137 * c));
      forever #(AGENT_HALF + skew * c) clk_c = ~clk_c;
    end
    assign agent_clk[c] = clk_c;
  end

  // ---- Resets: one asynchronous request, all domains together ----
  logic                      rst_n;
  wire                       noc_rst_n = rst_n;
  wire                       presetn = rst_n;
  wire  [NUM_AGENT_CLKS-1:0] agent_rst_n = {NUM_AGENT_CLKS{rst_n}};
  bsn_tb_ctl_if ctl_if ();

  // noc_clk on a fixed grid of half periods; while a test holds ctl_if.noc_clk_stop the clock
  // stays low from its next falling edge, and it restarts with a whole low phase.
  initial begin
    noc_clk = 1'b0;
    forever begin
      #(NOC_HALF);
      if (noc_clk || !ctl_if.noc_clk_stop) noc_clk = ~noc_clk;
    end
  end

  initial begin
    ctl_if.req  = 1'b0;
    ctl_if.busy = 1'b1;
    rst_n       = 1'b0;
    #(RST_LEN);
    rst_n = 1'b1;
    #(RST_LEN);
    ctl_if.busy = 1'b0;
    forever begin
      @(posedge noc_clk);
      if (ctl_if.req === 1'b1) begin
        ctl_if.busy = 1'b1;
        #(ctl_if.rst_delay);
        rst_n = 1'b0;
        #(RST_LEN);
        rst_n = 1'b1;
        #(RST_LEN);
        ctl_if.busy = 1'b0;
      end
    end
  end

  // Reset of each domain as the testbench agents see it: synchronous, one cycle after rst_n.
  logic                      noc_tb_rst;
  logic                      apb_tb_rst;
  logic [NUM_AGENT_CLKS-1:0] agent_tb_rst;
  always @(posedge noc_clk) noc_tb_rst <= !rst_n;
  always @(posedge apb_clk) apb_tb_rst <= !rst_n;
  for (genvar c = 0; c < NUM_AGENT_CLKS; c++) begin : g_agent_rst
    always @(posedge agent_clk[c]) agent_tb_rst[c] <= !rst_n;
  end

  bsn_tb_clk_if noc_cif ();
  bsn_tb_clk_if apb_cif ();
  assign noc_cif.clk    = noc_clk;
  assign noc_cif.rst    = noc_tb_rst;
  assign noc_cif.rst_in = !rst_n;
  assign apb_cif.clk    = apb_clk;
  assign apb_cif.rst    = apb_tb_rst;
  assign apb_cif.rst_in = !rst_n;

  // ---- Flat top ports ----
  wire [NUM_INI-1:0][    AXI_ID_W-1:0] ini_awid;
  wire [NUM_INI-1:0][            39:0] ini_awaddr;
  wire [NUM_INI-1:0][             7:0] ini_awlen;
  wire [NUM_INI-1:0][             2:0] ini_awsize;
  wire [NUM_INI-1:0][             1:0] ini_awburst;
  wire [NUM_INI-1:0]                   ini_awlock;
  wire [NUM_INI-1:0][             3:0] ini_awcache;
  wire [NUM_INI-1:0][             2:0] ini_awprot;
  wire [NUM_INI-1:0][             3:0] ini_awqos;
  wire [NUM_INI-1:0][             5:0] ini_awatop;
  wire [NUM_INI-1:0]                   ini_awvalid;
  wire [NUM_INI-1:0]                   ini_awready;
  wire [NUM_INI-1:0][   MAX_AXI_W-1:0] ini_wdata;
  wire [NUM_INI-1:0][ MAX_AXI_W/8-1:0] ini_wstrb;
  wire [NUM_INI-1:0][MAX_AXI_W/64-1:0] ini_wpoison;
  wire [NUM_INI-1:0]                   ini_wlast;
  wire [NUM_INI-1:0]                   ini_wvalid;
  wire [NUM_INI-1:0]                   ini_wready;
  wire [NUM_INI-1:0][    AXI_ID_W-1:0] ini_bid;
  wire [NUM_INI-1:0][             1:0] ini_bresp;
  wire [NUM_INI-1:0]                   ini_bvalid;
  wire [NUM_INI-1:0]                   ini_bready;
  wire [NUM_INI-1:0][    AXI_ID_W-1:0] ini_arid;
  wire [NUM_INI-1:0][            39:0] ini_araddr;
  wire [NUM_INI-1:0][             7:0] ini_arlen;
  wire [NUM_INI-1:0][             2:0] ini_arsize;
  wire [NUM_INI-1:0][             1:0] ini_arburst;
  wire [NUM_INI-1:0]                   ini_arlock;
  wire [NUM_INI-1:0][             3:0] ini_arcache;
  wire [NUM_INI-1:0][             2:0] ini_arprot;
  wire [NUM_INI-1:0][             3:0] ini_arqos;
  wire [NUM_INI-1:0]                   ini_arvalid;
  wire [NUM_INI-1:0]                   ini_arready;
  wire [NUM_INI-1:0][    AXI_ID_W-1:0] ini_rid;
  wire [NUM_INI-1:0][   MAX_AXI_W-1:0] ini_rdata;
  wire [NUM_INI-1:0][             1:0] ini_rresp;
  wire [NUM_INI-1:0][MAX_AXI_W/64-1:0] ini_rpoison;
  wire [NUM_INI-1:0]                   ini_rlast;
  wire [NUM_INI-1:0]                   ini_rvalid;
  wire [NUM_INI-1:0]                   ini_rready;

  wire [NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_awid;
  wire [NUM_TGT-1:0][            39:0] tgt_awaddr;
  wire [NUM_TGT-1:0][             7:0] tgt_awlen;
  wire [NUM_TGT-1:0][             2:0] tgt_awsize;
  wire [NUM_TGT-1:0][             1:0] tgt_awburst;
  wire [NUM_TGT-1:0]                   tgt_awlock;
  wire [NUM_TGT-1:0][             3:0] tgt_awcache;
  wire [NUM_TGT-1:0][             2:0] tgt_awprot;
  wire [NUM_TGT-1:0][             3:0] tgt_awqos;
  wire [NUM_TGT-1:0][             5:0] tgt_awatop;
  wire [NUM_TGT-1:0]                   tgt_awvalid;
  wire [NUM_TGT-1:0]                   tgt_awready;
  wire [NUM_TGT-1:0][      FLIT_W-1:0] tgt_wdata;
  wire [NUM_TGT-1:0][    FLIT_W/8-1:0] tgt_wstrb;
  wire [NUM_TGT-1:0][   FLIT_W/64-1:0] tgt_wpoison;
  wire [NUM_TGT-1:0]                   tgt_wlast;
  wire [NUM_TGT-1:0]                   tgt_wvalid;
  wire [NUM_TGT-1:0]                   tgt_wready;
  wire [NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_bid;
  wire [NUM_TGT-1:0][             1:0] tgt_bresp;
  wire [NUM_TGT-1:0]                   tgt_bvalid;
  wire [NUM_TGT-1:0]                   tgt_bready;
  wire [NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_arid;
  wire [NUM_TGT-1:0][            39:0] tgt_araddr;
  wire [NUM_TGT-1:0][             7:0] tgt_arlen;
  wire [NUM_TGT-1:0][             2:0] tgt_arsize;
  wire [NUM_TGT-1:0][             1:0] tgt_arburst;
  wire [NUM_TGT-1:0]                   tgt_arlock;
  wire [NUM_TGT-1:0][             3:0] tgt_arcache;
  wire [NUM_TGT-1:0][             2:0] tgt_arprot;
  wire [NUM_TGT-1:0][             3:0] tgt_arqos;
  wire [NUM_TGT-1:0]                   tgt_arvalid;
  wire [NUM_TGT-1:0]                   tgt_arready;
  wire [NUM_TGT-1:0][    TGT_ID_W-1:0] tgt_rid;
  wire [NUM_TGT-1:0][      FLIT_W-1:0] tgt_rdata;
  wire [NUM_TGT-1:0][             1:0] tgt_rresp;
  wire [NUM_TGT-1:0][   FLIT_W/64-1:0] tgt_rpoison;
  wire [NUM_TGT-1:0]                   tgt_rlast;
  wire [NUM_TGT-1:0]                   tgt_rvalid;
  wire [NUM_TGT-1:0]                   tgt_rready;

  wire                                 irq;
  assign ctl_if.irq = irq;
  // Q-Channel: a test drives the request through ctl_if or the Q-Channel agent (qch_if), both
  // high when idle; the outputs are copied for it to observe.
  wire qreq_n = ctl_if.qreq_n & qch_if.qreqn;
  wire qaccept_n;
  wire qdeny;
  wire qactive;
  assign ctl_if.qaccept_n = qaccept_n;
  assign ctl_if.qdeny     = qdeny;
  assign ctl_if.qactive   = qactive;

  // ---- Q-Channel: the SoC's clock controller on its own clock (about 3.1 ns, asynchronous) ----
  localparam int unsigned QCH_HALF = 1553;
  logic qch_clk;
  logic qch_tb_rst;
  initial begin
    qch_clk = 1'b0;
    #(97);
    forever #(QCH_HALF) qch_clk = ~qch_clk;
  end
  always @(posedge qch_clk) qch_tb_rst <= !rst_n;

  bsn_qch_if qch_if ();
  assign qch_if.ctl_clk    = qch_clk;
  assign qch_if.ctl_rst    = qch_tb_rst;
  assign qch_if.dev_clk    = noc_clk;
  assign qch_if.dev_rst    = noc_tb_rst;
  assign qch_if.qreqn_port = qreq_n;
  assign qch_if.qacceptn   = qaccept_n;
  assign qch_if.qdeny      = qdeny;
  assign qch_if.qactive    = qactive;

  // The Q-Channel rules on the top's ports.
  // Checked from the end of the first reset (rst_n is low from time zero).
  bsn_qch_port_chk u_qch_chk (
      .clk     (noc_clk),
      .rst     (!rst_n || noc_tb_rst),
      .qreqn   (qreq_n),
      .qacceptn(qaccept_n),
      .qdeny   (qdeny),
      .qactive (qactive)
  );

  // ---- Initiator ports ----
  bsn_axi_if #(
      .ADDR_W(TB_ADDR_W),
      .DATA_W(TB_DATA_W),
      .ID_W  (TB_ID_W)
  ) ini_if[NUM_INI] ();
  bsn_tb_clk_if ini_cif[NUM_INI] ();
  bsn_axi_vif_t ini_vifs[NUM_INI];
  bsn_axi_atop_if ini_atop_if[NUM_INI] ();
  bsn_atop_vif_t ini_atop_vifs[NUM_INI];
  bsn_clk_vif_t  ini_cifs     [NUM_INI];
  bsn_axi_poison_if ini_pois_if[NUM_INI] ();
  bsn_poison_vif_t ini_pois_vifs[NUM_INI];

  for (genvar i = 0; i < NUM_INI; i++) begin : g_ini
    localparam int unsigned NODE = bsn_cfg_server_mesh_pkg::INI_NODES[i];
    localparam int unsigned W = axi_width_bits(NODE_TABLE[NODE].axi_width);
    localparam bit SYNC = NODE_TABLE[NODE].sync;
    localparam int unsigned CLK_IDX = bsn_cfg_server_mesh_pkg::AGENT_CLK_IDX[i];
    logic [   MAX_AXI_W-1:0] wdata_pad;
    logic [ MAX_AXI_W/8-1:0] wstrb_pad;
    logic [MAX_AXI_W/64-1:0] wpoison_pad;

    assign ini_cif[i].clk    = SYNC ? noc_clk : agent_clk[CLK_IDX];
    assign ini_cif[i].rst    = SYNC ? noc_tb_rst : agent_tb_rst[CLK_IDX];
    assign ini_cif[i].rst_in = !rst_n;

    // Upper lanes of a narrow port: inverted copies of the low lanes (must be ignored).
    always_comb begin
      wdata_pad = ini_if[i].wdata;
      wstrb_pad = ini_if[i].wstrb;
      for (int b = W; b < MAX_AXI_W; b++) wdata_pad[b] = ~ini_if[i].wdata[b%W];
      for (int b = W / 8; b < MAX_AXI_W / 8; b++) wstrb_pad[b] = ~ini_if[i].wstrb[b%(W/8)];
    end

    // Poison: a 32-bit or 64-bit port uses bit 0; its upper input bit carries the inverse (must
    // be ignored). RPOISON goes back to the port's poison interface.
    always_comb begin
      wpoison_pad = ini_pois_if[i].wpoison;
      if (W < MAX_AXI_W) wpoison_pad[1] = ~ini_pois_if[i].wpoison[0];
    end
    assign ini_pois_if[i].rpoison = ini_rpoison[i];

    assign ini_awid[i]            = ini_if[i].awid[AXI_ID_W-1:0];
    assign ini_awaddr[i]          = ini_if[i].awaddr;
    assign ini_awlen[i]           = ini_if[i].awlen;
    assign ini_awsize[i]          = ini_if[i].awsize;
    assign ini_awburst[i]         = ini_if[i].awburst;
    assign ini_awlock[i]          = ini_if[i].awlock;
    assign ini_awcache[i]         = ini_if[i].awcache;
    assign ini_awprot[i]          = ini_if[i].awprot;
    assign ini_awqos[i]           = ini_if[i].awqos;
    assign ini_awatop[i]          = ini_atop_if[i].awatop;
    assign ini_awvalid[i]         = ini_if[i].awvalid;
    assign ini_if[i].awready      = ini_awready[i];
    assign ini_wdata[i]           = wdata_pad;
    assign ini_wstrb[i]           = wstrb_pad;
    assign ini_wpoison[i]         = wpoison_pad;
    assign ini_wlast[i]           = ini_if[i].wlast;
    assign ini_wvalid[i]          = ini_if[i].wvalid;
    assign ini_if[i].wready       = ini_wready[i];
    assign ini_if[i].bid          = TB_ID_W'(ini_bid[i]);
    assign ini_if[i].bresp        = ini_bresp[i];
    assign ini_if[i].bvalid       = ini_bvalid[i];
    assign ini_bready[i]          = ini_if[i].bready;
    assign ini_arid[i]            = ini_if[i].arid[AXI_ID_W-1:0];
    assign ini_araddr[i]          = ini_if[i].araddr;
    assign ini_arlen[i]           = ini_if[i].arlen;
    assign ini_arsize[i]          = ini_if[i].arsize;
    assign ini_arburst[i]         = ini_if[i].arburst;
    assign ini_arlock[i]          = ini_if[i].arlock;
    assign ini_arcache[i]         = ini_if[i].arcache;
    assign ini_arprot[i]          = ini_if[i].arprot;
    assign ini_arqos[i]           = ini_if[i].arqos;
    assign ini_arvalid[i]         = ini_if[i].arvalid;
    assign ini_if[i].arready      = ini_arready[i];
    assign ini_if[i].rid          = TB_ID_W'(ini_rid[i]);
    assign ini_if[i].rdata        = ini_rdata[i];
    assign ini_if[i].rresp        = ini_rresp[i];
    assign ini_if[i].rlast        = ini_rlast[i];
    assign ini_if[i].rvalid       = ini_rvalid[i];
    assign ini_rready[i]          = ini_if[i].rready;

    initial begin
      ini_vifs[i]      = ini_if[i];
      ini_atop_vifs[i] = ini_atop_if[i];
      ini_cifs[i]      = ini_cif[i];
      ini_pois_vifs[i] = ini_pois_if[i];
    end
  end

  // ---- Target ports ----
  bsn_axi_if #(
      .ADDR_W(TB_ADDR_W),
      .DATA_W(TB_DATA_W),
      .ID_W  (TB_ID_W)
  ) tgt_if[NUM_TGT] ();
  bsn_tb_clk_if tgt_cif[NUM_TGT] ();
  bsn_axi_vif_t tgt_vifs[NUM_TGT];
  bsn_axi_atop_if tgt_atop_if[NUM_TGT] ();
  bsn_atop_vif_t tgt_atop_vifs[NUM_TGT];
  bsn_clk_vif_t  tgt_cifs     [NUM_TGT];
  bsn_axi_poison_if tgt_pois_if[NUM_TGT] ();
  bsn_poison_vif_t tgt_pois_vifs[NUM_TGT];

  for (genvar t = 0; t < NUM_TGT; t++) begin : g_tgt
    assign tgt_cif[t].clk         = noc_clk;
    assign tgt_cif[t].rst         = noc_tb_rst;
    assign tgt_cif[t].rst_in      = !rst_n;
    assign tgt_if[t].awid         = TB_ID_W'(tgt_awid[t]);
    assign tgt_if[t].awaddr       = tgt_awaddr[t];
    assign tgt_if[t].awlen        = tgt_awlen[t];
    assign tgt_if[t].awsize       = tgt_awsize[t];
    assign tgt_if[t].awburst      = tgt_awburst[t];
    assign tgt_if[t].awlock       = tgt_awlock[t];
    assign tgt_if[t].awcache      = tgt_awcache[t];
    assign tgt_if[t].awprot       = tgt_awprot[t];
    assign tgt_if[t].awqos        = tgt_awqos[t];
    assign tgt_atop_if[t].awatop  = tgt_awatop[t];
    assign tgt_if[t].awvalid      = tgt_awvalid[t];
    assign tgt_awready[t]         = tgt_if[t].awready;
    assign tgt_if[t].wdata        = TB_DATA_W'(tgt_wdata[t]);
    assign tgt_if[t].wstrb        = TB_STRB_W'(tgt_wstrb[t]);
    assign tgt_if[t].wlast        = tgt_wlast[t];
    assign tgt_if[t].wvalid       = tgt_wvalid[t];
    assign tgt_wready[t]          = tgt_if[t].wready;
    assign tgt_bid[t]             = tgt_if[t].bid[TGT_ID_W-1:0];
    assign tgt_bresp[t]           = tgt_if[t].bresp;
    assign tgt_bvalid[t]          = tgt_if[t].bvalid;
    assign tgt_if[t].bready       = tgt_bready[t];
    assign tgt_if[t].arid         = TB_ID_W'(tgt_arid[t]);
    assign tgt_if[t].araddr       = tgt_araddr[t];
    assign tgt_if[t].arlen        = tgt_arlen[t];
    assign tgt_if[t].arsize       = tgt_arsize[t];
    assign tgt_if[t].arburst      = tgt_arburst[t];
    assign tgt_if[t].arlock       = tgt_arlock[t];
    assign tgt_if[t].arcache      = tgt_arcache[t];
    assign tgt_if[t].arprot       = tgt_arprot[t];
    assign tgt_if[t].arqos        = tgt_arqos[t];
    assign tgt_if[t].arvalid      = tgt_arvalid[t];
    assign tgt_arready[t]         = tgt_if[t].arready;
    assign tgt_rid[t]             = tgt_if[t].rid[TGT_ID_W-1:0];
    assign tgt_rdata[t]           = tgt_if[t].rdata[FLIT_W-1:0];
    assign tgt_rresp[t]           = tgt_if[t].rresp;
    assign tgt_rpoison[t]         = tgt_pois_if[t].rpoison[FLIT_W/64-1:0];
    assign tgt_rlast[t]           = tgt_if[t].rlast;
    assign tgt_rvalid[t]          = tgt_if[t].rvalid;
    assign tgt_if[t].rready       = tgt_rready[t];


    // WPOISON to the port's poison interface.
    assign tgt_pois_if[t].wpoison = 2'(tgt_wpoison[t]);

    initial begin
      tgt_vifs[t]      = tgt_if[t];
      tgt_atop_vifs[t] = tgt_atop_if[t];
      tgt_cifs[t]      = tgt_cif[t];
      tgt_pois_vifs[t] = tgt_pois_if[t];
    end
  end

  // ---- Invalidation ports: one zero-wait subordinate agent each, on its tile's clock ----
  wire [NUM_INV-1:0]                    inv_awid;
  wire [NUM_INV-1:0][             39:0] inv_awaddr;
  wire [NUM_INV-1:0][              7:0] inv_awlen;
  wire [NUM_INV-1:0][              2:0] inv_awsize;
  wire [NUM_INV-1:0][              1:0] inv_awburst;
  wire [NUM_INV-1:0][              3:0] inv_awcache;
  wire [NUM_INV-1:0][              2:0] inv_awprot;
  wire [NUM_INV-1:0][              3:0] inv_awqos;
  wire [NUM_INV-1:0]                    inv_awvalid;
  wire [NUM_INV-1:0]                    inv_awready;
  wire [NUM_INV-1:0][   INV_DATA_W-1:0] inv_wdata;
  wire [NUM_INV-1:0][ INV_DATA_W/8-1:0] inv_wstrb;
  wire [NUM_INV-1:0][INV_DATA_W/64-1:0] inv_wpoison;
  wire [NUM_INV-1:0]                    inv_wlast;
  wire [NUM_INV-1:0]                    inv_wvalid;
  wire [NUM_INV-1:0]                    inv_wready;
  wire [NUM_INV-1:0]                    inv_bid;
  wire [NUM_INV-1:0][              1:0] inv_bresp;
  wire [NUM_INV-1:0]                    inv_bvalid;
  wire [NUM_INV-1:0]                    inv_bready;

  bsn_axi_if #(
      .ADDR_W(TB_ADDR_W),
      .DATA_W(TB_DATA_W),
      .ID_W  (TB_ID_W)
  ) inv_if[NUM_INV] ();
  bsn_axi_vif_t inv_vifs [NUM_INV];
  bsn_clk_vif_t inv_cifs [NUM_INV];
  int unsigned  inv_bytes[NUM_INV];

  for (genvar k = 0; k < NUM_INV; k++) begin : g_inv
    localparam int unsigned NODE = bsn_cfg_server_mesh_pkg::INV_NODES[k];
    localparam int unsigned INI = NODE_TABLE[NODE].index;
    localparam int unsigned W = axi_width_bits(NODE_TABLE[NODE].axi_width);

    // The tile's lanes are the low W bits; the port is write-only (no read ever issued).
    assign inv_if[k].awid    = TB_ID_W'(inv_awid[k]);
    assign inv_if[k].awaddr  = inv_awaddr[k];
    assign inv_if[k].awlen   = inv_awlen[k];
    assign inv_if[k].awsize  = inv_awsize[k];
    assign inv_if[k].awburst = inv_awburst[k];
    assign inv_if[k].awlock  = 1'b0;
    assign inv_if[k].awcache = inv_awcache[k];
    assign inv_if[k].awprot  = inv_awprot[k];
    assign inv_if[k].awqos   = inv_awqos[k];
    assign inv_if[k].awvalid = inv_awvalid[k];
    assign inv_awready[k]    = inv_if[k].awready;
    assign inv_if[k].wdata   = TB_DATA_W'(inv_wdata[k][W-1:0]);
    assign inv_if[k].wstrb   = TB_STRB_W'(inv_wstrb[k][W/8-1:0]);
    assign inv_if[k].wlast   = inv_wlast[k];
    assign inv_if[k].wvalid  = inv_wvalid[k];
    assign inv_wready[k]     = inv_if[k].wready;
    assign inv_bid[k]        = inv_if[k].bid[0];
    assign inv_bresp[k]      = inv_if[k].bresp;
    assign inv_bvalid[k]     = inv_if[k].bvalid;
    assign inv_if[k].bready  = inv_bready[k];
    assign inv_if[k].arid    = '0;
    assign inv_if[k].araddr  = '0;
    assign inv_if[k].arlen   = '0;
    assign inv_if[k].arsize  = '0;
    assign inv_if[k].arburst = '0;
    assign inv_if[k].arlock  = 1'b0;
    assign inv_if[k].arcache = '0;
    assign inv_if[k].arprot  = '0;
    assign inv_if[k].arqos   = '0;
    assign inv_if[k].arvalid = 1'b0;

    initial begin
      inv_vifs[k]  = inv_if[k];
      inv_cifs[k]  = ini_cif[INI];
      inv_bytes[k] = W / 8;
    end
  end

  // ---- APB ----
  bsn_apb_if #(
      .ADDR_W(12),
      .DATA_W(32)
  ) apb_if ();
  wire        psel = apb_if.psel;
  wire        penable = apb_if.penable;
  wire        pwrite = apb_if.pwrite;
  wire [11:0] paddr = apb_if.paddr;
  wire [31:0] pwdata = apb_if.pwdata;
  wire [ 3:0] pstrb = apb_if.pstrb;
  wire [ 2:0] pprot = apb_if.pprot;
  wire [31:0] prdata;
  wire        pready;
  wire        pslverr;
  assign apb_if.prdata  = prdata;
  assign apb_if.pready  = pready;
  assign apb_if.pslverr = pslverr;

  // ---- Design under test ----
`ifdef BSN_TB_SYNC_INI
  bsn_noc #(
      .MESH_X         (bsn_cfg_server_mesh_pkg::MESH_X),
      .MESH_Y         (bsn_cfg_server_mesh_pkg::MESH_Y),
      .FLIT_W         (bsn_cfg_server_mesh_pkg::FLIT_W),
      .VC_DEPTH       (bsn_cfg_server_mesh_pkg::VC_DEPTH),
      .NUM_INI        (bsn_cfg_server_mesh_pkg::NUM_INI),
      .NUM_TGT        (bsn_cfg_server_mesh_pkg::NUM_TGT),
      .NUM_MEM        (bsn_cfg_server_mesh_pkg::NUM_MEM),
      .ROB_ENTRIES    (bsn_cfg_server_mesh_pkg::ROB_ENTRIES),
      .ID_TRK_ENTRIES (bsn_cfg_server_mesh_pkg::ID_TRK_ENTRIES),
      .AXI_ID_W       (bsn_cfg_server_mesh_pkg::AXI_ID_W),
      .TGT_ID_W       (bsn_cfg_server_mesh_pkg::TGT_ID_W),
      .TGT_TRK_ENTRIES(bsn_cfg_server_mesh_pkg::TGT_TRK_ENTRIES),
      .TGT_HI_RESERVED(bsn_cfg_server_mesh_pkg::TGT_HI_RESERVED),
      .SA_AGE_BOUND   (bsn_cfg_server_mesh_pkg::SA_AGE_BOUND),
      .NUM_REGIONS    (bsn_cfg_server_mesh_pkg::NUM_REGIONS),
      .NUM_AGENT_CLKS (bsn_cfg_server_mesh_pkg::NUM_AGENT_CLKS),
      .CONFIG_ID      (0),
      .NODE_TABLE     (NODE_TABLE),
      .INI_NODES      (bsn_cfg_server_mesh_pkg::INI_NODES),
      .TGT_NODES      (bsn_cfg_server_mesh_pkg::TGT_NODES),
      .MEM_NODES      (bsn_cfg_server_mesh_pkg::MEM_NODES),
      .AGENT_CLK_IDX  (bsn_cfg_server_mesh_pkg::AGENT_CLK_IDX),
      .REGION_TABLE   (bsn_cfg_server_mesh_pkg::REGION_TABLE),
      .MAX_AXI_W      (MAX_AXI_W),
      .NUM_INV        (NUM_INV),
      .INV_NODES      (bsn_cfg_server_mesh_pkg::INV_NODES),
      .INV_DATA_W     (INV_DATA_W)
  ) u_dut (
      .*
  );
`else
  bsn_server_mesh_top u_dut (.*);
`endif
  // Every port of the top has a signal of the same name here.
  // ---- Test ----
  initial begin
    string                                                                          tname;
    bsn_noc_cfg                                                                     cfg;
    bsn_top_cov #(NUM_INI, NUM_TGT, NUM_NODES, bsn_cfg_server_mesh_pkg::NUM_INV, 5) cov;
    bsn_top_env                                                                     env;
    bsn_top_test                                                                    test;
    bsn_axi_vif_t                                                                   iv    [];
    bsn_clk_vif_t                                                                   ic    [];
    bsn_axi_vif_t                                                                   tv    [];
    bsn_clk_vif_t                                                                   tc    [];
    #1;
    if (!$value$plusargs("test=%s", tname)) tname = "rand_rw";
    cfg = bsn_noc_cfg::server_mesh(SYNC_NODES);
    iv  = new[NUM_INI];
    ic  = new[NUM_INI];
    tv  = new[NUM_TGT];
    tc  = new[NUM_TGT];
    foreach (iv[i]) begin
      iv[i] = ini_vifs[i];
      ic[i] = ini_cifs[i];
    end
    foreach (tv[t]) begin
      tv[t] = tgt_vifs[t];
      tc[t] = tgt_cifs[t];
    end
    cov = new(FLIT_W / 8);
    env = new(cfg, cov, iv, ic, tv, tc, apb_if, apb_cif, noc_cif, ctl_if);
    begin
      bsn_atop_vif_t ia[] = new[NUM_INI];
      bsn_atop_vif_t ta[] = new[NUM_TGT];
      foreach (ia[i]) ia[i] = ini_atop_vifs[i];
      foreach (ta[t]) ta[t] = tgt_atop_vifs[t];
      env.set_atop_vifs(ia, ta);
    end
    begin
      bsn_poison_vif_t ip[] = new[NUM_INI];
      bsn_poison_vif_t tp[] = new[NUM_TGT];
      foreach (ip[i]) ip[i] = ini_pois_vifs[i];
      foreach (tp[t]) tp[t] = tgt_pois_vifs[t];
      env.set_poison_vifs(ip, tp);
    end
    env.set_qch(qch_if);
    begin
      bsn_axi_vif_t vv[] = new[NUM_INV];
      bsn_clk_vif_t vc[] = new[NUM_INV];
      int unsigned  vb[] = new[NUM_INV];
      foreach (vv[k]) begin
        vv[k] = inv_vifs[k];
        vc[k] = inv_cifs[k];
        vb[k] = inv_bytes[k];
      end
      env.set_inv_ports(vv, vc, vb);
    end
    test = create_test(tname, env);
    if (test == null) begin
      $display("ERROR: unknown test '%s'", tname);
      $display("TEST FAILED");
      $finish;
    end
    test.run();
  end
endmodule
