// Unit testbench of bsn_axi_adapter (top). Written from the adapter specification only.
//
// One adapter at the build's parameters (AGENT_W, NI_W, SYNC, clock periods in ps, passed as -G
// overrides by dv/builds/adapter_*.f). The agent side is driven by a class-based AXI4 manager
// and checked against a reference byte memory; the NI side is a subordinate memory model and a
// checker that compares every NI request and W beat with the conversion model (tb_adapter_pkg).
// With SYNC = 1 both sides run on noc_clk with one reset, as the specification requires.
// Resets: rst_req from the test asserts agent_rst on agent_clk and noc_rst on noc_clk (each
// synchronous to its clock, asserted together), held while rst_req is high.
// Tests (+test=): random_rw, narrow, fixed_wrap, long_bursts, errors, backpressure, throughput,
// reset_traffic, latency. Optional plusargs override knobs after the test's settings: +n_txn=,
// +max_outstanding=, +write_pct=, +fixed_len=, +n_ids=. Prints one final line TEST PASSED or
// TEST FAILED, then $finish; a watchdog in the environment fails a test that hangs.
module tb_adapter;
  import tb_adapter_pkg::*;

  parameter int unsigned AGENT_W = 128;
  parameter int unsigned NI_W = 128;
  parameter bit SYNC = 1'b0;
  parameter int unsigned AGENT_PERIOD_PS = 2500;
  parameter int unsigned NOC_PERIOD_PS = 1600;

  localparam int unsigned AgentPhasePs = 137;
  localparam int unsigned ResetCycles = 12;

  logic noc_clk;
  logic agent_clk_free;
  logic agent_clk;
  logic agent_rst;
  logic noc_rst;
  logic rst_req;

  // Testbench-side 128-bit interfaces and the adapter's interfaces at their widths.
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(MAX_W),
      .ID_W  (ID_W)
  ) tb_agent ();
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(MAX_W),
      .ID_W  (ID_W)
  ) tb_ni ();
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(AGENT_W),
      .ID_W  (ID_W)
  ) agent ();
  bsn_axi_if #(
      .ADDR_W(ADDR_W),
      .DATA_W(NI_W),
      .ID_W  (ID_W)
  ) ni ();
  tb_adapter_clk_if agent_cif ();
  tb_adapter_clk_if noc_cif ();

  // Clocks.
  initial begin
    noc_clk = 1'b0;
    forever #(NOC_PERIOD_PS / 2) noc_clk = ~noc_clk;
  end

  initial begin
    agent_clk_free = 1'b0;
    #(AgentPhasePs);
    forever #(AGENT_PERIOD_PS / 2) agent_clk_free = ~agent_clk_free;
  end

  assign agent_clk = SYNC ? noc_clk : agent_clk_free;

  // Resets, each synchronous to its clock; with SYNC one reset for both sides.
  assign rst_req   = agent_cif.rst_req;

  always_ff @(posedge noc_clk) noc_rst <= rst_req;

  if (SYNC) begin : g_sync_rst
    assign agent_rst = noc_rst;
  end else begin : g_async_rst
    always_ff @(posedge agent_clk) agent_rst <= rst_req;
  end

  assign agent_cif.clk = agent_clk;
  assign agent_cif.rst = agent_rst;
  assign noc_cif.clk   = noc_clk;
  assign noc_cif.rst   = noc_rst;

  tb_adapter_mgr_bridge #(
      .DATA_W(AGENT_W)
  ) u_agent_bridge (
      .tb (tb_agent),
      .dut(agent)
  );

  tb_adapter_sub_bridge #(
      .DATA_W(NI_W)
  ) u_ni_bridge (
      .tb (tb_ni),
      .dut(ni)
  );

  bsn_axi_adapter #(
      .AGENT_W(AGENT_W),
      .NI_W   (NI_W),
      .ID_W   (ID_W),
      .SYNC   (SYNC)
  ) u_dut (
      .agent_clk(agent_clk),
      .agent_rst(agent_rst),
      .agent    (agent),
      .noc_clk  (noc_clk),
      .noc_rst  (noc_rst),
      .ni       (ni)
  );

  // With SYNC and equal widths the specification makes the adapter wires only: both sides
  // must show the same signals in every cycle.
  if (SYNC && AGENT_W == NI_W) begin : g_wire_chk
    always @(posedge noc_clk) begin
      if (noc_rst === 1'b0 && (
          {agent.awvalid, agent.awready, agent.wvalid, agent.wready, agent.bvalid,
           agent.bready, agent.arvalid, agent.arready, agent.rvalid, agent.rready} !==
          {ni.awvalid, ni.awready, ni.wvalid, ni.wready, ni.bvalid, ni.bready, ni.arvalid,
           ni.arready, ni.rvalid, ni.rready} ||
          (agent.awvalid && {agent.awid, agent.awaddr, agent.awlen} !==
           {ni.awid, ni.awaddr, ni.awlen}) ||
          (agent.wvalid && {agent.wdata, agent.wstrb, agent.wlast} !==
           {ni.wdata, ni.wstrb, ni.wlast}) ||
          (agent.rvalid && {agent.rid, agent.rdata, agent.rresp, agent.rlast} !==
           {ni.rid, ni.rdata, ni.rresp, ni.rlast}) ||
          (agent.bvalid && {agent.bid, agent.bresp} !== {ni.bid, ni.bresp})))
        tb_adapter_log::error("wire",
                              "agent and NI sides differ on a synchronous equal-width port");
    end
  end

  initial begin : p_main
    tb_adapter_cfg  cfg;
    tb_adapter_env  env;
    tb_adapter_test test;
    string          name;
    int             ival;

    agent_cif.rst_req   = 1'b1;
    cfg                 = new();
    cfg.agent_bytes     = AGENT_W / 8;
    cfg.ni_bytes        = NI_W / 8;
    cfg.sync            = SYNC;
    cfg.agent_period_ps = SYNC ? NOC_PERIOD_PS : AGENT_PERIOD_PS;
    cfg.noc_period_ps   = NOC_PERIOD_PS;
    env                 = new(cfg, tb_agent, agent_cif, tb_ni, noc_cif);
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "random_rw": begin
        tb_adapter_test_random_rw t;
        t    = new(env);
        test = t;
      end
      "narrow": begin
        tb_adapter_test_narrow t;
        t    = new(env);
        test = t;
      end
      "fixed_wrap": begin
        tb_adapter_test_fixed_wrap t;
        t    = new(env);
        test = t;
      end
      "long_bursts": begin
        tb_adapter_test_long_bursts t;
        t    = new(env);
        test = t;
      end
      "errors": begin
        tb_adapter_test_errors t;
        t    = new(env);
        test = t;
      end
      "backpressure": begin
        tb_adapter_test_backpressure t;
        t    = new(env);
        test = t;
      end
      "throughput": begin
        tb_adapter_test_throughput t;
        t    = new(env);
        test = t;
      end
      "reset_traffic": begin
        tb_adapter_test_reset_traffic t;
        t    = new(env);
        test = t;
      end
      "latency": begin
        tb_adapter_test_latency t;
        t    = new(env);
        test = t;
      end
      default: begin
        $display("ERROR: unknown or missing +test=%s", name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    $display("tb_adapter: test %s, %s", name, cfg.str());
    test.configure();
    // Optional overrides for reproducing or exploring a case.
    if ($value$plusargs("n_txn=%d", ival)) cfg.n_txn = ival;
    if ($value$plusargs("max_outstanding=%d", ival)) cfg.max_outstanding = ival;
    if ($value$plusargs("write_pct=%d", ival)) cfg.write_pct = ival;
    if ($value$plusargs("fixed_len=%d", ival)) cfg.fixed_len = ival;
    if ($value$plusargs("n_ids=%d", ival)) cfg.n_ids = ival;
    env.start();
    // Initial reset of both domains.
    repeat (ResetCycles) @(posedge agent_clk);
    repeat (ResetCycles) @(posedge noc_clk);
    agent_cif.rst_req <= 1'b0;
    wait (agent_rst === 1'b0 && noc_rst === 1'b0);
    @(posedge agent_clk);
    test.body();
    test.check();
    if (!env.idle()) tb_adapter_log::error("env", "bursts or expectations left at the end");
    env.report();
    if (tb_adapter_log::errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d errors", tb_adapter_log::errors);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
