// Test cong: CONG_BASE reaches cong_base on noc_clk (reset value CONG_BASE_RESET within its
// bound after reset, then every written value within its bound, the latest of back-to-back
// writes winning); CONG_SEL / CONG_VALUE: with random values on every node's and port's
// congestion input, every node of the mesh and every port (0 to 7), and node ids past the mesh,
// are selected in turn; CONG_VALUE shows the selection in SEL_NODE / SEL_PORT within a bound and
// then the input's value (zero for a node or port that does not exist); a changed input shows up
// under a fixed selection.
class bsn_regblock_tb_test_cong extends bsn_regblock_tb_test;
  function new(bsn_regblock_tb_env env);
    super.new(env, "cong");
  endfunction

  // Wait on noc_clk for cong_base to show v, up to the bound.
  task expect_base(logic [7:0] v, longint since, string ctx);
    longint bound;
    bound = cfg.bound_ps(cfg.cap_b2b_apb, cfg.cap_b2b_noc);
    while (env.vif.cong_base !== v && $time - since < bound) @(posedge env.vif.noc_clk);
    if (env.vif.cong_base !== v)
      tb_error($sformatf(
               "%s: cong_base %h, expected %h within %0d ps", ctx, env.vif.cong_base, v, bound));
    env.align_apb();
  endtask

  // Select (node, port) and poll CONG_VALUE until it shows the selection; compare the value.
  task check_sel(int unsigned node, int unsigned port, string ctx);
    bsn_regblock_tb_reg        rv;
    bsn_regblock_tb_reg        rs;
    logic               [31:0] v;
    logic               [31:0] exp;
    int unsigned               n;
    rv = env.map.get("CONG_VALUE");
    rs = env.map.get("CONG_SEL");
    env.write_reg("CONG_SEL", rs.put(rs.put('0, "NODE", node), "PORT", port));
    n = 0;
    do begin
      env.read_reg("CONG_VALUE", v);
      n++;
    end while ((rv.get(
        v, "SEL_NODE"
    ) != node || rv.get(
        v, "SEL_PORT"
    ) != port) && n < 40);
    exp = env.model.cong_read(rv);
    if (v !== exp) tb_error({ctx, ": ", rv.diff_str(v, exp)});
  endtask

  virtual task body();
    int unsigned nodes;
    longint      t;
    nodes = cfg.mesh_x * cfg.mesh_y;
    expect_base(8'(CONG_BASE_RESET), env.reset_release_time, "after reset");
    for (int k = 0; k < 20; k++) begin
      logic [7:0] b;
      b = 8'($urandom);
      env.write_addr(12'(env.map.get("CONG_BASE").offset), 32'(b), 4'hf, t);
      expect_base(b, t, $sformatf("CONG_BASE write %0d", k));
    end
    for (int k = 0; k < 5; k++) begin
      logic [7:0] b;
      b = 8'($urandom);
      env.write_addr(12'(env.map.get("CONG_BASE").offset), 32'(b), 4'hf, t);
    end
    expect_base(8'(env.model.rw_val["CONG_BASE"]), t, "last of back-to-back writes");
    // Random inputs on every node and port.
    for (int nd = 0; nd < nodes; nd++) begin
      for (int p = 0; p < NUM_PORTS; p++) env.set_cong(nd, p, 8'($urandom_range(255, 1)));
    end
    env.align_apb();
    for (int nd = 0; nd < nodes + 3; nd++) begin
      for (int p = 0; p < 8; p++) check_sel(nd, p, $sformatf("node %0d port %0d", nd, p));
    end
    check_sel(63, 0, "node 63");
    // A changed input under a fixed selection.
    for (int k = 0; k < 10; k++) begin
      int unsigned nd;
      int unsigned p;
      nd = $urandom_range(nodes - 1, 0);
      p  = $urandom_range(NUM_PORTS - 1, 0);
      check_sel(nd, p, "before the change");
      env.set_cong(nd, p, 8'($urandom));
      env.settle();
      env.align_apb();
      env.check_reg("CONG_VALUE", $sformatf("node %0d port %0d after its input changed", nd, p));
    end
  endtask
endclass
