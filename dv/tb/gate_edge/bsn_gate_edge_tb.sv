// bsn_gate_edge_tb: reset check of the synthesized edge-pair netlist (bsn_edge_pair_top) in
// Icarus, from an unknown initial state (every flop of the cell models and every macro word
// starts X).
// Function: runs noc_clk (1.6 ns), agent_clk (2.5 ns) and apb_clk (10 ns), holds every reset
// low for RESET_CYCLES apb_clk cycles (the integration guide asks for at least 8 cycles of the
// slowest clock) with every input valid, select and ready low, releases the resets together and
// then checks, on every noc_clk edge of CHECK_CYCLES noc_clk cycles, that every control output
// is known: VALID and READY of every AXI channel of the initiator, target and invalidation
// ports, RLAST of the initiator ports and WLAST of the target and invalidation ports (in every
// cycle, VALID high or low: they are
// control outputs), PREADY, PSLVERR, irq and the Q-Channel's QACCEPTn, QDENY and QACTIVE. As the
// AXI and APB protocols require of an idle subordinate and manager after reset, every VALID
// output must also be low; with QREQn held high the Q-Channel must be in Q_RUN (QACCEPTn high,
// QDENY low). Prints TEST PASSED, or TEST FAILED with the first failing check, its time and the
// outputs by name.
// Latency: resets leave the design two cycles of each clock after release (bsn_rst_sync).
// Handshakes: none (all inputs idle, QREQn high).
`timescale 1ps / 1ps
module bsn_gate_edge_tb;

  localparam int NUM_INI = 3;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_CYCLES = 200;
  localparam int NOC_HALF = 800;
  localparam int AGENT_HALF = 1250;
  localparam int APB_HALF = 5000;

  // Clocks and resets
  logic noc_clk = 1'b0;
  logic agent_clk = 1'b0;
  logic apb_clk = 1'b0;
  logic noc_rst_n = 1'b0;
  logic agent_rst_n = 1'b0;
  logic presetn = 1'b0;

  always #(NOC_HALF) noc_clk = !noc_clk;
  always #(AGENT_HALF) agent_clk = !agent_clk;
  always #(APB_HALF) apb_clk = !apb_clk;

  // Control outputs
  logic [NUM_INI-1:0] ini_awready;
  logic [NUM_INI-1:0] ini_wready;
  logic [NUM_INI-1:0] ini_bvalid;
  logic [NUM_INI-1:0] ini_arready;
  logic [NUM_INI-1:0] ini_rvalid;
  logic [NUM_INI-1:0] ini_rlast;
  logic               tgt_awvalid;
  logic               tgt_wvalid;
  logic               tgt_wlast;
  logic               tgt_bready;
  logic               tgt_arvalid;
  logic               tgt_rready;
  logic               pready;
  logic               pslverr;
  logic               irq;
  logic               qaccept_n;
  logic               qdeny;
  logic               qactive;
  logic [        2:0] inv_awvalid;
  logic [        2:0] inv_wlast;
  logic [        2:0] inv_wvalid;
  logic [        2:0] inv_bready;

  // Data outputs (not checked: datapath registers carry no reset)
  logic [       11:0] ini_bid;
  logic [        5:0] ini_bresp;
  logic [       11:0] ini_rid;
  logic [      383:0] ini_rdata;
  logic [        5:0] ini_rresp;
  logic [        5:0] ini_rpoison;
  logic [        7:0] tgt_awid;
  logic [       39:0] tgt_awaddr;
  logic [        7:0] tgt_awlen;
  logic [        2:0] tgt_awsize;
  logic [        1:0] tgt_awburst;
  logic               tgt_awlock;
  logic [        3:0] tgt_awcache;
  logic [        2:0] tgt_awprot;
  logic [        3:0] tgt_awqos;
  logic [        5:0] tgt_awatop;
  logic [       63:0] tgt_wdata;
  logic [        7:0] tgt_wstrb;
  logic               tgt_wpoison;
  logic [        7:0] tgt_arid;
  logic [       39:0] tgt_araddr;
  logic [        7:0] tgt_arlen;
  logic [        2:0] tgt_arsize;
  logic [        1:0] tgt_arburst;
  logic               tgt_arlock;
  logic [        3:0] tgt_arcache;
  logic [        2:0] tgt_arprot;
  logic [        3:0] tgt_arqos;
  logic [       31:0] prdata;
  logic [        2:0] inv_awid;
  logic [      119:0] inv_awaddr;
  logic [       23:0] inv_awlen;
  logic [        8:0] inv_awsize;
  logic [        5:0] inv_awburst;
  logic [       11:0] inv_awcache;
  logic [        8:0] inv_awprot;
  logic [       11:0] inv_awqos;
  logic [      383:0] inv_wdata;
  logic [       47:0] inv_wstrb;
  logic [        5:0] inv_wpoison;

  bsn_edge_pair_top u_dut (
      .noc_clk    (noc_clk),
      .noc_rst_n  (noc_rst_n),
      .agent_clk  (agent_clk),
      .agent_rst_n(agent_rst_n),
      // Initiator ports: idle
      .ini_awid   (12'd0),
      .ini_awaddr (120'd0),
      .ini_awlen  (24'd0),
      .ini_awsize (9'd0),
      .ini_awburst(6'd0),
      .ini_awlock (3'd0),
      .ini_awcache(12'd0),
      .ini_awprot (9'd0),
      .ini_awqos  (12'd0),
      .ini_awatop (18'd0),
      .ini_awvalid(3'd0),
      .ini_awready(ini_awready),
      .ini_wdata  (384'd0),
      .ini_wstrb  (48'd0),
      .ini_wpoison(6'd0),
      .ini_wlast  (3'd0),
      .ini_wvalid (3'd0),
      .ini_wready (ini_wready),
      .ini_bid    (ini_bid),
      .ini_bresp  (ini_bresp),
      .ini_bvalid (ini_bvalid),
      .ini_bready (3'd0),
      .ini_arid   (12'd0),
      .ini_araddr (120'd0),
      .ini_arlen  (24'd0),
      .ini_arsize (9'd0),
      .ini_arburst(6'd0),
      .ini_arlock (3'd0),
      .ini_arcache(12'd0),
      .ini_arprot (9'd0),
      .ini_arqos  (12'd0),
      .ini_arvalid(3'd0),
      .ini_arready(ini_arready),
      .ini_rid    (ini_rid),
      .ini_rdata  (ini_rdata),
      .ini_rresp  (ini_rresp),
      .ini_rpoison(ini_rpoison),
      .ini_rlast  (ini_rlast),
      .ini_rvalid (ini_rvalid),
      .ini_rready (3'd0),
      // Target port: idle
      .tgt_awid   (tgt_awid),
      .tgt_awaddr (tgt_awaddr),
      .tgt_awlen  (tgt_awlen),
      .tgt_awsize (tgt_awsize),
      .tgt_awburst(tgt_awburst),
      .tgt_awlock (tgt_awlock),
      .tgt_awcache(tgt_awcache),
      .tgt_awprot (tgt_awprot),
      .tgt_awqos  (tgt_awqos),
      .tgt_awatop (tgt_awatop),
      .tgt_awvalid(tgt_awvalid),
      .tgt_awready(1'b0),
      .tgt_wdata  (tgt_wdata),
      .tgt_wstrb  (tgt_wstrb),
      .tgt_wpoison(tgt_wpoison),
      .tgt_wlast  (tgt_wlast),
      .tgt_wvalid (tgt_wvalid),
      .tgt_wready (1'b0),
      .tgt_bid    (8'd0),
      .tgt_bresp  (2'd0),
      .tgt_bvalid (1'b0),
      .tgt_bready (tgt_bready),
      .tgt_arid   (tgt_arid),
      .tgt_araddr (tgt_araddr),
      .tgt_arlen  (tgt_arlen),
      .tgt_arsize (tgt_arsize),
      .tgt_arburst(tgt_arburst),
      .tgt_arlock (tgt_arlock),
      .tgt_arcache(tgt_arcache),
      .tgt_arprot (tgt_arprot),
      .tgt_arqos  (tgt_arqos),
      .tgt_arvalid(tgt_arvalid),
      .tgt_arready(1'b0),
      .tgt_rid    (8'd0),
      .tgt_rdata  (64'd0),
      .tgt_rresp  (2'd0),
      .tgt_rpoison(1'd0),
      .tgt_rlast  (1'b0),
      .tgt_rvalid (1'b0),
      .tgt_rready (tgt_rready),
      // Invalidation ports (write-only managers): idle
      .inv_awid   (inv_awid),
      .inv_awaddr (inv_awaddr),
      .inv_awlen  (inv_awlen),
      .inv_awsize (inv_awsize),
      .inv_awburst(inv_awburst),
      .inv_awcache(inv_awcache),
      .inv_awprot (inv_awprot),
      .inv_awqos  (inv_awqos),
      .inv_awvalid(inv_awvalid),
      .inv_awready(3'd0),
      .inv_wdata  (inv_wdata),
      .inv_wstrb  (inv_wstrb),
      .inv_wpoison(inv_wpoison),
      .inv_wlast  (inv_wlast),
      .inv_wvalid (inv_wvalid),
      .inv_wready (3'd0),
      .inv_bid    (3'd0),
      .inv_bresp  (6'd0),
      .inv_bvalid (3'd0),
      .inv_bready (inv_bready),
      // APB port: idle
      .apb_clk    (apb_clk),
      .presetn    (presetn),
      .psel       (1'b0),
      .penable    (1'b0),
      .pwrite     (1'b0),
      .paddr      (12'd0),
      .pwdata     (32'd0),
      .pstrb      (4'd0),
      .pprot      (3'd0),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      // Q-Channel: no quiesce request
      .qreq_n     (1'b1),
      .qaccept_n  (qaccept_n),
      .qdeny      (qdeny),
      .qactive    (qactive)
  );

  // Every control output, and the VALID outputs alone.
  localparam int CONTROL_W = 42;
  wire [CONTROL_W-1:0] control = {
    ini_awready,
    ini_wready,
    ini_bvalid,
    ini_arready,
    ini_rvalid,
    ini_rlast,
    tgt_awvalid,
    tgt_wvalid,
    tgt_wlast,
    tgt_bready,
    tgt_arvalid,
    tgt_rready,
    pready,
    pslverr,
    irq,
    qaccept_n,
    qdeny,
    qactive,
    inv_awvalid,
    inv_wlast,
    inv_wvalid,
    inv_bready
  };
  wire [14:0] valids = {
    ini_bvalid, ini_rvalid, tgt_awvalid, tgt_wvalid, tgt_arvalid, inv_awvalid, inv_wvalid
  };

  integer failures = 0;

  task automatic show_outputs();
    $display("  ini_awready %b ini_wready %b ini_bvalid %b ini_arready %b", ini_awready,
             ini_wready, ini_bvalid, ini_arready);
    $display("  ini_rvalid %b ini_rlast %b", ini_rvalid, ini_rlast);
    $display(
        "  tgt_awvalid %b tgt_wvalid %b tgt_wlast %b tgt_bready %b tgt_arvalid %b tgt_rready %b",
        tgt_awvalid, tgt_wvalid, tgt_wlast, tgt_bready, tgt_arvalid, tgt_rready);
    $display("  pready %b pslverr %b irq %b qaccept_n %b qdeny %b qactive %b", pready, pslverr,
             irq, qaccept_n, qdeny, qactive);
    $display("  inv_awvalid %b inv_wlast %b inv_wvalid %b inv_bready %b", inv_awvalid, inv_wlast,
             inv_wvalid, inv_bready);
  endtask

  initial begin
    repeat (RESET_CYCLES) @(posedge apb_clk);
    // Release all resets together, away from every clock edge of the fastest clock.
    @(negedge noc_clk);
    noc_rst_n   = 1'b1;
    agent_rst_n = 1'b1;
    presetn     = 1'b1;
    // Two cycles of the slowest clock for the reset synchronizers to release.
    repeat (3) @(posedge apb_clk);
    repeat (CHECK_CYCLES) begin
      @(negedge noc_clk);
      if (^control === 1'bx) begin
        if (failures == 0) begin
          $display("TEST FAILED: control output unknown at %0t ps:", $time);
          show_outputs();
        end
        failures = failures + 1;
      end else if (valids !== 15'd0) begin
        if (failures == 0) begin
          $display("TEST FAILED: a VALID output is high after reset at %0t ps:", $time);
          show_outputs();
        end
        failures = failures + 1;
      end else if (qaccept_n !== 1'b1 || qdeny !== 1'b0) begin
        if (failures == 0) begin
          $display("TEST FAILED: Q-Channel not in Q_RUN after reset with QREQn high at %0t ps:",
                   $time);
          show_outputs();
        end
        failures = failures + 1;
      end
    end
    if (failures == 0) begin
      $display("MEASURE make pnr-gate gate_edge_reset: %0d noc_clk cycles checked, control %b",
               CHECK_CYCLES, control);
      $display("TEST PASSED");
    end else begin
      $display("INFO gate_edge_reset: %0d of %0d noc_clk cycles failed", failures, CHECK_CYCLES);
    end
    $finish;
  end

endmodule
