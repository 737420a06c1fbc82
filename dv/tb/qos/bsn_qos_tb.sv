// bsn_qos_tb: unit testbench top of the QoS regulator bsn_qos_regulator. DATA_W is set per
// build with -G; the testbench classes work on full-width (128-bit) AXI interfaces, which the
// top connects to the unit's DATA_W ports (low byte lanes). agent_clk and apb_clk run at the
// periods the test chooses, asynchronous to each other. The test is chosen with +test=<name>; it
// prints one final TEST PASSED or TEST FAILED line and ends the simulation. A watchdog on
// agent_clk fails a test that has not finished within WatchdogCycles cycles.
// Latency: none. Handshakes: AXI4 on up and dn, bsn_qos_cfg_if on apb_clk.
module bsn_qos_tb #(
    parameter int unsigned DATA_W = 128,
    parameter string       BUILD  = "qos_128"
);
  import bsn_qos_tb_pkg::*;

  localparam int unsigned DataWMax = DATA_W_MAX;
  localparam int unsigned StrbWMax = DATA_W_MAX / 8;
  localparam longint unsigned WatchdogCycles = 12_000_000;

  if (DATA_W != 32 && DATA_W != 64 && DATA_W != 128) begin : g_bad_data_w
    $error("DATA_W %0d: the regulator takes 32, 64 or 128", DATA_W);
  end

  bsn_qos_tb_if tb_if ();
  bsn_axi_if #(
      .ADDR_W(40),
      .DATA_W(DATA_W_MAX),
      .ID_W  (ID_W_MAX)
  ) up_tb ();
  bsn_axi_if #(
      .ADDR_W(40),
      .DATA_W(DATA_W_MAX),
      .ID_W  (ID_W_MAX)
  ) dn_tb ();
  bsn_axi_if #(
      .ADDR_W(40),
      .DATA_W(DATA_W),
      .ID_W  (ID_W_MAX)
  ) up_dut ();
  bsn_axi_if #(
      .ADDR_W(40),
      .DATA_W(DATA_W),
      .ID_W  (ID_W_MAX)
  ) dn_dut ();
  bsn_qos_cfg_if cfg_if ();

  bsn_qos_regulator #(
      .DATA_W(DATA_W),
      .ID_W  (ID_W_MAX),
      .ADDR_W(40)
  ) u_dut (
      .agent_clk(tb_if.agent_clk),
      .agent_rst(tb_if.agent_rst),
      .up       (up_dut.sub),
      .dn       (dn_dut.mgr),
      .apb_clk  (tb_if.apb_clk),
      .apb_rst  (tb_if.apb_rst),
      .cfg      (cfg_if.reg_side)
  );

  // up: testbench manager (full width) to the unit's port (DATA_W).
  assign up_dut.awid    = up_tb.awid;
  assign up_dut.awaddr  = up_tb.awaddr;
  assign up_dut.awlen   = up_tb.awlen;
  assign up_dut.awsize  = up_tb.awsize;
  assign up_dut.awburst = up_tb.awburst;
  assign up_dut.awlock  = up_tb.awlock;
  assign up_dut.awcache = up_tb.awcache;
  assign up_dut.awprot  = up_tb.awprot;
  assign up_dut.awqos   = up_tb.awqos;
  assign up_dut.awatop  = up_tb.awatop;
  assign up_dut.awvalid = up_tb.awvalid;
  assign up_dut.wdata   = up_tb.wdata[DATA_W-1:0];
  assign up_dut.wstrb   = up_tb.wstrb[DATA_W/8-1:0];
  assign up_dut.wlast   = up_tb.wlast;
  assign up_dut.wvalid  = up_tb.wvalid;
  assign up_dut.arid    = up_tb.arid;
  assign up_dut.araddr  = up_tb.araddr;
  assign up_dut.arlen   = up_tb.arlen;
  assign up_dut.arsize  = up_tb.arsize;
  assign up_dut.arburst = up_tb.arburst;
  assign up_dut.arlock  = up_tb.arlock;
  assign up_dut.arcache = up_tb.arcache;
  assign up_dut.arprot  = up_tb.arprot;
  assign up_dut.arqos   = up_tb.arqos;
  assign up_dut.arvalid = up_tb.arvalid;
  assign up_dut.rready  = up_tb.rready;
  assign up_dut.bready  = up_tb.bready;
  assign up_tb.awready  = up_dut.awready;
  assign up_tb.wready   = up_dut.wready;
  assign up_tb.arready  = up_dut.arready;
  assign up_tb.bid      = up_dut.bid;
  assign up_tb.bresp    = up_dut.bresp;
  assign up_tb.bvalid   = up_dut.bvalid;
  assign up_tb.rid      = up_dut.rid;
  assign up_tb.rdata    = DataWMax'(up_dut.rdata);
  assign up_tb.rresp    = up_dut.rresp;
  assign up_tb.rlast    = up_dut.rlast;
  assign up_tb.rvalid   = up_dut.rvalid;
  // dn: the unit's port (DATA_W) to the testbench subordinate (full width).
  assign dn_tb.awid     = dn_dut.awid;
  assign dn_tb.awaddr   = dn_dut.awaddr;
  assign dn_tb.awlen    = dn_dut.awlen;
  assign dn_tb.awsize   = dn_dut.awsize;
  assign dn_tb.awburst  = dn_dut.awburst;
  assign dn_tb.awlock   = dn_dut.awlock;
  assign dn_tb.awcache  = dn_dut.awcache;
  assign dn_tb.awprot   = dn_dut.awprot;
  assign dn_tb.awqos    = dn_dut.awqos;
  assign dn_tb.awatop   = dn_dut.awatop;
  assign dn_tb.awvalid  = dn_dut.awvalid;
  assign dn_tb.wdata    = DataWMax'(dn_dut.wdata);
  assign dn_tb.wstrb    = StrbWMax'(dn_dut.wstrb);
  assign dn_tb.wlast    = dn_dut.wlast;
  assign dn_tb.wvalid   = dn_dut.wvalid;
  assign dn_tb.arid     = dn_dut.arid;
  assign dn_tb.araddr   = dn_dut.araddr;
  assign dn_tb.arlen    = dn_dut.arlen;
  assign dn_tb.arsize   = dn_dut.arsize;
  assign dn_tb.arburst  = dn_dut.arburst;
  assign dn_tb.arlock   = dn_dut.arlock;
  assign dn_tb.arcache  = dn_dut.arcache;
  assign dn_tb.arprot   = dn_dut.arprot;
  assign dn_tb.arqos    = dn_dut.arqos;
  assign dn_tb.arvalid  = dn_dut.arvalid;
  assign dn_tb.rready   = dn_dut.rready;
  assign dn_tb.bready   = dn_dut.bready;
  assign dn_dut.awready = dn_tb.awready;
  assign dn_dut.wready  = dn_tb.wready;
  assign dn_dut.arready = dn_tb.arready;
  assign dn_dut.bid     = dn_tb.bid;
  assign dn_dut.bresp   = dn_tb.bresp;
  assign dn_dut.bvalid  = dn_tb.bvalid;
  assign dn_dut.rid     = dn_tb.rid;
  assign dn_dut.rdata   = dn_tb.rdata[DATA_W-1:0];
  assign dn_dut.rresp   = dn_tb.rresp;
  assign dn_dut.rlast   = dn_tb.rlast;
  assign dn_dut.rvalid  = dn_tb.rvalid;

  // Clocks, started by the test once it has chosen the periods, and the watchdog on agent_clk.
  bsn_tb_clk_pair #(
      .WATCHDOG_CYCLES(WatchdogCycles),
      .CLK_A_NAME     ("agent_clk")
  ) u_clk (
      .run        (tb_if.clk_run),
      .a_half_ps  (tb_if.agent_half_ps),
      .b_half_ps  (tb_if.apb_half_ps),
      .b_offset_ps(tb_if.apb_offset_ps),
      .clk_a      (tb_if.agent_clk),
      .clk_b      (tb_if.apb_clk)
  );

  initial begin : p_test
    bsn_qos_tb_env  env;
    bsn_qos_tb_test test;
    string          name;
    tb_if.clk_run   = 1'b0;
    tb_if.agent_rst = 1'b1;
    tb_if.apb_rst   = 1'b1;
    env             = new(tb_if, up_tb, dn_tb, cfg_if, DATA_W, BUILD);
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "passthru": begin
        bsn_qos_tb_test_passthru t;
        t    = new(env);
        test = t;
      end
      "latency": begin
        bsn_qos_tb_test_latency t;
        t    = new(env);
        test = t;
      end
      "bucket": begin
        bsn_qos_tb_test_bucket t;
        t    = new(env);
        test = t;
      end
      "depth": begin
        bsn_qos_tb_test_depth t;
        t    = new(env);
        test = t;
      end
      "outst": begin
        bsn_qos_tb_test_outst t;
        t    = new(env);
        test = t;
      end
      "atomic_outst": begin
        bsn_qos_tb_test_atomic_outst t;
        t    = new(env);
        test = t;
      end
      "qos_ovr": begin
        bsn_qos_tb_test_qos_ovr t;
        t    = new(env);
        test = t;
      end
      "urgency": begin
        bsn_qos_tb_test_urgency t;
        t    = new(env);
        test = t;
      end
      "commit": begin
        bsn_qos_tb_test_commit t;
        t    = new(env);
        test = t;
      end
      "counters": begin
        bsn_qos_tb_test_counters t;
        t    = new(env);
        test = t;
      end
      "saturation": begin
        bsn_qos_tb_test_saturation t;
        t    = new(env);
        test = t;
      end
      "reset_traffic": begin
        bsn_qos_tb_test_reset_traffic t;
        t    = new(env);
        test = t;
      end
      "random": begin
        bsn_qos_tb_test_random t;
        t    = new(env);
        test = t;
      end
      "full_rate": begin
        bsn_qos_tb_test_full_rate t;
        t    = new(env);
        test = t;
      end
      default: begin
        $display("ERROR unknown or missing +test=%s", name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    test.run();
    $finish;
  end

endmodule
