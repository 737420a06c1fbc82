// bsn_regblock_tb: unit testbench top of the register block bsn_regblock. The unit parameters
// are the top's (server-mesh by default, set per build with -G). apb_clk and noc_clk run at the
// periods the test chooses (100 MHz and 625 MHz unless it changes them), noc_clk edges offset
// from apb_clk edges. The test is chosen with +test=<name>; it prints one final TEST PASSED or
// TEST FAILED line and ends the simulation. A watchdog on apb_clk fails a test that has not
// finished within WatchdogCycles cycles. The bound checkers of the common cells come with the
// build's file lists.
// Latency: none. Handshakes: APB4 on bsn_apb_if, decerr_valid pulses on noc_clk.
module bsn_regblock_tb #(
    parameter int unsigned        NUM_INI       = 12,
    parameter int unsigned        NUM_TGT       = 4,
    parameter int unsigned        MESH_X        = 4,
    parameter int unsigned        MESH_Y        = 4,
    parameter int unsigned        FLIT_W        = 128,
    parameter int unsigned        CONFIG_ID     = 0,
    parameter logic        [15:0] INV_NODE_MASK = 16'h9ff0
);
  import bsn_pkg::*;
  import bsn_regblock_tb_pkg::*;

  localparam longint unsigned WatchdogCycles = 4_000_000;

  bsn_regblock_tb_if tb_if ();
  bsn_qos_cfg_if qos_if[NUM_INI] ();
  virtual bsn_qos_cfg_if qos_vifs[MAX_INI];

  for (genvar i = 0; i < NUM_INI; i++) begin : g_qos_vif
    initial qos_vifs[i] = qos_if[i];
  end
  bsn_apb_if #(
      .ADDR_W(12),
      .DATA_W(32)
  ) apb_if ();

  if (NUM_INI > MAX_INI) begin : g_bad_num_ini
    $error("NUM_INI %0d above the %0d initiators of the event field", NUM_INI, MAX_INI);
  end

  bsn_regblock #(
      .NUM_INI  (NUM_INI),
      .NUM_TGT  (NUM_TGT),
      .MESH_X   (MESH_X),
      .MESH_Y   (MESH_Y),
      .FLIT_W   (FLIT_W),
      .CONFIG_ID(CONFIG_ID),
      .INV_NODE_MASK(INV_NODE_MASK)
  ) u_dut (
      .apb_clk     (tb_if.apb_clk),
      .apb_rst     (tb_if.apb_rst),
      .apb         (apb_if.sub),
      .noc_clk     (tb_if.noc_clk),
      .noc_rst     (tb_if.noc_rst),
      .decerr_valid(tb_if.decerr_valid[NUM_INI-1:0]),
      .decerr_info (tb_if.decerr_info[NUM_INI-1:0]),
      .tgt_lo_cap  (tb_if.tgt_lo_cap),
      // Error-protection events are not driven by this testbench; the injection outputs and
      // done are (test ras_inj).
      .ras_ev_valid('0),
      .ras_ev_kind ('0),
      .ras_ev_loc  ('0),
      .ras_inj_node(tb_if.ras_inj_node),
      .ras_inj_kind(tb_if.ras_inj_kind),
      .ras_inj_gran(tb_if.ras_inj_gran),
      .ras_inj_arm (tb_if.ras_inj_arm),
      .ras_inj_done(tb_if.ras_inj_done),
      .cong_base   (tb_if.cong_base),
      .cong_value  (tb_if.cong_value[MESH_X*MESH_Y-1:0]),
      .qos         (qos_if),
      .mcast_mask  (tb_if.mcast_mask),
      .irq         (tb_if.irq),
      .noc_clk_req (tb_if.noc_clk_req)
  );

  // Clocks, started by the test once it has chosen the periods, and the watchdog on apb_clk.
  bsn_tb_clk_pair #(
      .WATCHDOG_CYCLES(WatchdogCycles),
      .CLK_A_NAME     ("apb_clk")
  ) u_clk (
      .run        (tb_if.clk_run),
      .a_half_ps  (tb_if.apb_half_ps),
      .b_half_ps  (tb_if.noc_half_ps),
      .b_offset_ps(tb_if.noc_offset_ps),
      .clk_a      (tb_if.apb_clk),
      .clk_b      (tb_if.noc_clk)
  );

  initial begin : p_test
    bsn_regblock_tb_cfg  cfg;
    bsn_regblock_tb_env  env;
    bsn_regblock_tb_test test;
    string               name;
    tb_if.clk_run      = 1'b0;
    tb_if.apb_rst      = 1'b1;
    tb_if.noc_rst      = 1'b1;
    tb_if.decerr_valid = '0;
    tb_if.decerr_info  = '0;
    tb_if.cong_value   = '0;
    tb_if.ras_inj_done = 1'b0;
    // The regulator interface handles are set by the generate blocks at time zero.
    #1;
    apb_if.psel       = 1'b0;
    apb_if.penable    = 1'b0;
    apb_if.pwrite     = 1'b0;
    apb_if.paddr      = '0;
    apb_if.pwdata     = '0;
    apb_if.pstrb      = '0;
    apb_if.pprot      = '0;
    cfg               = new(NUM_INI, NUM_TGT, MESH_X, MESH_Y, FLIT_W, CONFIG_ID);
    cfg.inv_node_mask = INV_NODE_MASK;
    env               = new(cfg, tb_if, apb_if);
    for (int i = 0; i < NUM_INI; i++) env.qos_vif[i] = qos_vifs[i];
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "reset_values": begin
        bsn_regblock_tb_test_reset_values t;
        t    = new(env);
        test = t;
      end
      "access": begin
        bsn_regblock_tb_test_access t;
        t    = new(env);
        test = t;
      end
      "pslverr": begin
        bsn_regblock_tb_test_pslverr t;
        t    = new(env);
        test = t;
      end
      "ras_inj": begin
        bsn_regblock_tb_test_ras_inj t;
        t    = new(env);
        test = t;
      end
      "err_log": begin
        bsn_regblock_tb_test_err_log t;
        t    = new(env);
        test = t;
      end
      "irq": begin
        bsn_regblock_tb_test_irq t;
        t    = new(env);
        test = t;
      end
      "lo_cap": begin
        bsn_regblock_tb_test_lo_cap t;
        t    = new(env);
        test = t;
      end
      "slow_noc": begin
        bsn_regblock_tb_test_slow_noc t;
        t    = new(env);
        test = t;
      end
      "reset_mid": begin
        bsn_regblock_tb_test_reset_mid t;
        t    = new(env);
        test = t;
      end
      "cong": begin
        bsn_regblock_tb_test_cong t;
        t    = new(env);
        test = t;
      end
      "qos_commit": begin
        bsn_regblock_tb_test_qos_commit t;
        t    = new(env);
        test = t;
      end
      "mcast": begin
        bsn_regblock_tb_test_mcast t;
        t    = new(env);
        test = t;
      end
      "qos_snap": begin
        bsn_regblock_tb_test_qos_snap t;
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
