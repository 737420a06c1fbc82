// bsn_mcast_ctl: multicast helpers shared by the multicast tests (multicast specification).
// Function: sets up the model's multicast window from the configuration (window, groups, the
// packet limit of VC_DEPTH - 1 data beats at the flit width, the nodes with an invalidation
// port); programs a group over APB with the register sequence (write MCAST_GROUP[g], poll
// MCAST_STATUS.PENDING low) and in the model; reads a group back; builds multicast sequences and
// sends single writes; checks the error log and the MCAST_ERR interrupt after a refused access;
// compares the copies per invalidation port seen at AXI (the model's listener) with those the
// router flit monitors delivered, and prints them as MEASURE lines.
// Handshakes: APB through the environment's agent; AXI through the initiator agents.
class bsn_mcast_ctl;
  string       name;
  bsn_top_env  env;
  bsn_noc_cfg  cfg;
  int unsigned max_polls = 100;  // MCAST_STATUS reads before PENDING counts as stuck

  // The multicast registers as the multicast specification places them (section Registers):
  // MCAST_GROUP[g] at 0x780 + 4 g (MASK 15:0), MCAST_STATUS at 0x7c0 (PENDING 0), the
  // MCAST_ERR bit 12 of IRQ_STATUS and IRQ_ENABLE.
  localparam bit [11:0] MCAST_GROUP_OFS = 12'h780;
  localparam bit [11:0] MCAST_GROUP_STRIDE = 12'h004;
  localparam bit [11:0] MCAST_STATUS_OFS = 12'h7c0;
  localparam int unsigned PENDING_B = 0;
  localparam int unsigned IRQ_B = 12;
  localparam int unsigned VALID_B = bsn_regs_pkg::ERR_STATUS_VALID_LSB;

  function new(string name, bsn_top_env env);
    this.name = name;
    this.env  = env;
    this.cfg  = env.cfg;
  endfunction

  // Before the environment starts: the window must be known before the address pools are built.
  function void setup();
    int unsigned nodes[$];
    foreach (cfg.inv_nodes[k]) nodes.push_back(cfg.inv_nodes[k]);
    env.model.mcast.set_window(cfg.mcast_base, cfg.mcast_log2, cfg.mcast_groups, cfg.vc_depth - 1,
                               cfg.flit_w / 8, nodes);
  endfunction

  function bit have_inv_ports();
    if (env.inv.size() != cfg.inv_nodes.size() || env.inv.size() == 0) begin
      bsn_tb_log::error(name, $sformatf(
                        {
                          "the top under test has %0d invalidation ports, the configuration %0d: ",
                          "the test cannot run"
                        },
                        env.inv.size(),
                        cfg.inv_nodes.size()
                        ));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit [11:0] group_reg(int unsigned g);
    return 12'(MCAST_GROUP_OFS + MCAST_GROUP_STRIDE * g);
  endfunction

  // Program group g with mask: write, PENDING poll, then the model takes the new set.
  task set_group(int unsigned g, bit [63:0] mask);
    bit e;
    env.apb.write(group_reg(g), mask[31:0], e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on a write of group %0d", g));
    wait_groups_applied();
    env.model.mcast.set_group(g, mask);
  endtask


`ifdef BSN_SW_DRIVER
  // Program group g with mask through the register driver (bsn_mcast_set_group: the write and
  // the PENDING poll), read it back with bsn_mcast_get_group; then the model takes the new set.
  task set_group_drv(bsn_sw_bridge br, int unsigned g, bit [63:0] mask, output bit [63:0] rd);
    br.call(bsn_sw_bridge::OP_MCAST_SET_GROUP, '{g, mask[31:0], max_polls});
    if (br.ret() != bsn_sw_bridge::BSN_OK)
      bsn_tb_log::error(name, $sformatf(
                        "bsn_mcast_set_group(%0d, %h) returned %0d", g, mask, br.ret()));
    env.model.mcast.set_group(g, mask);
    br.call(bsn_sw_bridge::OP_MCAST_GET_GROUP, '{g});
    rd = 64'(br.res[1]);
  endtask
`endif

  // Poll MCAST_STATUS.PENDING low: the masks are in effect at every initiator NI.
  task wait_groups_applied();
    bit          [31:0] d;
    bit                 e;
    int unsigned        polls = 0;
    do begin
      env.apb.read(MCAST_STATUS_OFS, d, e);
      polls++;
    end while (d[PENDING_B] && polls < max_polls);
    if (e) bsn_tb_log::error(name, "PSLVERR on a read of MCAST_STATUS");
    if (d[PENDING_B])
      bsn_tb_log::error(name, $sformatf("MCAST_STATUS.PENDING still high after %0d polls", max_polls
                        ));
  endtask

  task read_group(int unsigned g, output bit [63:0] mask);
    bit [31:0] d;
    bit        e;
    env.apb.read(group_reg(g), d, e);
    if (e) bsn_tb_log::error(name, $sformatf("PSLVERR on a read of group %0d", g));
    mask = 64'(d);
  endtask

  function bsn_mcast_seq traffic(int unsigned i, int unsigned n);
    bsn_mcast_seq s = new(
        $sformatf("mseq.ini%0d", i), env.ini[i], env.model, i, cfg.ini_bus_bytes(i)
    );
    s.num_txns = n;
    return s;
  endfunction

  // Admit t at initiator i, send it and wait for its response; 0 when the model refused it.
  task send_wait(int unsigned i, bsn_axi_txn t, output bit ok);
    bsn_mcast_seq s = traffic(i, 0);
    s.place(t, ok, 1'b1);
    if (!ok) begin
      bsn_tb_log::error(name, $sformatf("the model did not admit %s", t.sprint()));
      return;
    end
    s.send_one(t);
    s.wait_done(t);
  endtask

  // A random non-empty destination mask over the invalidation nodes.
  function bit [63:0] rand_mask();
    bit [63:0] m;
    do begin
      m = '0;
      foreach (cfg.inv_nodes[k]) m[cfg.inv_nodes[k]] = 1'($urandom_range(1));
    end while (m == 0);
    return m;
  endfunction

  // A random mask of exactly n invalidation nodes (1 <= n <= their number).
  function bit [63:0] rand_mask_of(int unsigned n);
    int unsigned        idx    [$];
    bit          [63:0] m = '0;
    foreach (cfg.inv_nodes[k]) idx.push_back(k);
    idx.shuffle();
    for (int unsigned k = 0; k < n && k < idx.size(); k++) m[cfg.inv_nodes[idx[k]]] = 1'b1;
    return m;
  endfunction

  // Clear the error log and the MCAST_ERR status, enable the MCAST_ERR interrupt alone.
  task clear_log();
    bit e;
    env.apb.write(bsn_regs_pkg::REG_ERR_STATUS, 32'(1) << VALID_B, e);
    env.apb.write(bsn_regs_pkg::REG_IRQ_STATUS, 32'(1) << IRQ_B, e);
    env.apb.write(bsn_regs_pkg::REG_IRQ_ENABLE, 32'(1) << IRQ_B, e);
  endtask

  // After one refused access t on a cleared log: the error log holds it (valid, kind, direction,
  // initiator, address, ID, count 1), IRQ_STATUS.MCAST_ERR is set and the irq output high; the
  // W1C clear drops irq. Then the log is cleared again.
  task check_log(bsn_axi_txn t, int unsigned kind, string what);
    bit          [31:0] st;
    bit          [31:0] lo;
    bit          [31:0] hi;
    bit          [31:0] id;
    bit          [31:0] irq;
    bit                 e;
    int unsigned        polls = 0;
    do begin
      env.apb.read(bsn_regs_pkg::REG_ERR_STATUS, st, e);
      polls++;
    end while (!st[VALID_B] && polls < max_polls);
    env.apb.read(bsn_regs_pkg::REG_ERR_ADDR_LO, lo, e);
    env.apb.read(bsn_regs_pkg::REG_ERR_ADDR_HI, hi, e);
    env.apb.read(bsn_regs_pkg::REG_ERR_ID, id, e);
    env.apb.read(bsn_regs_pkg::REG_IRQ_STATUS, irq, e);
    if (!st[VALID_B] ||
        st[bsn_regs_pkg::ERR_STATUS_KIND_LSB+:bsn_regs_pkg::ERR_STATUS_KIND_W] != kind ||
        st[bsn_regs_pkg::ERR_STATUS_IS_WRITE_LSB] != (t.dir == AXI_WR) ||
        st[bsn_regs_pkg::ERR_STATUS_INI_LSB+:bsn_regs_pkg::ERR_STATUS_INI_W] != t.ini ||
        st[bsn_regs_pkg::ERR_STATUS_COUNT_LSB+:bsn_regs_pkg::ERR_STATUS_COUNT_W] != 1 ||
        {hi[7:0], lo} != t.addr || id[15:0] != 16'(t.id))
      bsn_tb_log::error(name, $sformatf(
                        "%s: error log status %08h addr %02h%08h id %0h (kind %0d expected), %s",
                        what,
                        st,
                        hi[7:0],
                        lo,
                        id,
                        kind,
                        t.sprint()
                        ));
    if (!irq[IRQ_B])
      bsn_tb_log::error(name, $sformatf("%s: IRQ_STATUS %08h without MCAST_ERR", what, irq));
    repeat (20) @(posedge env.noc_cif.clk);
    if (env.ctl_vif.irq !== 1'b1)
      bsn_tb_log::error(name, $sformatf("%s: irq not raised with MCAST_ERR enabled", what));
    env.apb.write(bsn_regs_pkg::REG_IRQ_STATUS, 32'(1) << IRQ_B, e);
    repeat (20) @(posedge env.noc_cif.clk);
    if (env.ctl_vif.irq !== 1'b0)
      bsn_tb_log::error(name, $sformatf("%s: irq still high after the MCAST_ERR clear", what));
    env.apb.write(bsn_regs_pkg::REG_ERR_STATUS, 32'(1) << VALID_B, e);
  endtask

  // Copies per invalidation port: at AXI (the invalidation ports' monitors) and as the router
  // flit monitors delivered them toward the port's node; both must equal the model's count of
  // the copies that the completed writes owed the node. Prints both per port.
  function void copy_report(string test);
    foreach (cfg.inv_nodes[k]) begin
      int unsigned n_axi = env.mcast_sb.n_aw.exists(k) ? env.mcast_sb.n_aw[k] : 0;
      int unsigned n_rtr = env.router_copies(k);
      int unsigned node = cfg.inv_nodes[k];
      int unsigned n_exp = env.model.mcast.owed.exists(node) ? env.model.mcast.owed[node] : 0;
      $display(
          "MEASURE %s invalidation port %0d (node %0d): %0d copies at AXI, %0d delivered by %s",
          test, k, node, n_axi, n_rtr, "the routers");
      if (n_axi != n_exp || n_rtr != n_exp)
        bsn_tb_log::error(name, $sformatf(
                          "port %0d (node %0d): %0d copies at AXI, %0d by the routers, %0d owed",
                          k,
                          node,
                          n_axi,
                          n_rtr,
                          n_exp
                          ));
    end
    foreach (env.model.mcast.set_sizes[n])
    $display(
        "MEASURE %s %0d writes to sets of %0d destinations", test, env.model.mcast.set_sizes[n], n
    );
  endfunction
endclass
