// byp_regs: the fault-map registers (registers document, node bypass fault map; integration
// guide, node bypass apply sequence).
// - Refused writes (PSLVERR, FAULT_MAP unchanged, FAULT_STATUS.REFUSED set, W1C clear): two
//   bits set, a failed router with its bypass neighbour, every bit, a bit at or above the
//   number of nodes (edge-pair), and any write while a change is pending (made to last by
//   subordinates that answer after LAT cycles, so the drain waits for them).
// - Accepted writes: PENDING reads 1 right after the write while the drain waits, FAULT_MAP reads
//   the map back, APPLIED shows it once PENDING is 0; the same map written again is accepted and
//   applied again; IRQ_STATUS.FAULT is set by an apply and by a refusal, raises irq when enabled,
//   and clears by W1C.
// - Reset with a map applied empties FAULT_MAP and APPLIED; traffic then completes on XY routes.
class bsn_test_byp_regs extends bsn_test_byp_base;
  localparam int unsigned LAT = 3000;

  function new(bsn_top_env env);
    super.new("byp_regs", env, 6);
  endfunction

  task irq_clear();
    bit e;
    env.apb.write(bsn_regs_pkg::REG_IRQ_STATUS, 32'(1) << IRQ_FAULT_B, e);
  endtask

  task irq_expect(bit exp, string when);
    bit [31:0] st;
    bit        e;
    env.apb.read(bsn_regs_pkg::REG_IRQ_STATUS, st, e);
    if (st[IRQ_FAULT_B] != exp)
      bsn_tb_log::error(name, $sformatf("IRQ_STATUS.FAULT %0d %s", st[IRQ_FAULT_B], when));
    noc_cycles(20);
    if (env.ctl_vif.irq !== exp)
      bsn_tb_log::error(name, $sformatf("irq %0b with FAULT enabled %s", env.ctl_vif.irq, when));
  endtask

  function int unsigned other_node(int unsigned n);
    return (n + 1) % cfg.num_nodes;
  endfunction

  virtual task body();
    bsn_top_traffic_seq        seqs                       [$];
    bit                        e;
    bit                        done;
    bit                        pending;
    bit                        refused;
    bit                 [15:0] applied;
    bit                 [15:0] m;
    int unsigned               f = cfg.tgt_nodes[0];
    int unsigned               nbr = env.route.byp_nbr[f];
    // Reset values.
    read_map(m);
    read_status(applied, pending, refused);
    if (m != 0 || applied != 0 || pending || refused)
      bsn_tb_log::error(name, $sformatf(
                        "after reset FAULT_MAP %h, APPLIED %h, PENDING %0d, REFUSED %0d",
                        m,
                        applied,
                        pending,
                        refused
                        ));
    irq_clear();
    env.apb.write(bsn_regs_pkg::REG_IRQ_ENABLE, 32'(1) << IRQ_FAULT_B, e);
    // Refused maps on the empty map.
    expect_refused(32'(3), "two routers");
    expect_refused((32'(1) << f) | (32'(1) << nbr), "a router and its bypass neighbour");
    expect_refused(32'((64'(1) << cfg.num_nodes) - 1), "every router");
    if (cfg.num_nodes < MAP_W) expect_refused(32'(1) << cfg.num_nodes, "a bit beyond the nodes");
    irq_expect(1'b1, "after refused writes");
    irq_clear();
    irq_expect(1'b0, "after its W1C clear");
    // An accepted change while slow reads are outstanding: PENDING, and a second write refused.
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = LAT;
      env.tgt[t].knobs.lat_max = LAT;
    end
    all_traffic(2, seqs);
    foreach (seqs[i]) seqs[i].write_pct = 0;
    fork
      begin
        run_seqs(seqs);
        done = 1'b1;
      end
    join_none
    noc_cycles(200);
    write_map(32'(1) << f, e);
    if (e) bsn_tb_log::error(name, "FAULT_MAP write of one router refused");
    read_status(applied, pending, refused);
    if (!pending)
      bsn_tb_log::error(name,
                        "FAULT_STATUS.PENDING not set by an accepted write with reads outstanding");
    expect_refused(32'(1) << other_node(f), "a write while a change is pending");
    expect_refused(32'(0), "the empty map while a change is pending");
    read_map(m);
    if (m != 16'(1) << f)
      bsn_tb_log::error(name, $sformatf("FAULT_MAP %h while %h is pending", m, 16'(1) << f));
    irq_clear();
    wait_applied(16'(1) << f);
    while (!done) noc_cycles(1);
    env.wait_idle(LAT * 20);
    irq_expect(1'b1, "after the apply");
    irq_clear();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 0;
      env.tgt[t].knobs.lat_max = 20;
    end
    // Refused writes with a map applied leave it applied; the same map again is accepted.
    expect_refused(32'(1) << f | 32'(1) << other_node(f), "two routers with one applied");
    change_map(16'(1) << f);
    round_under_map(txns);
    // A change to another single router, then reset with it applied.
    change_map(16'(1) << other_node(f));
    round_under_map(txns);
    env.reset_all();
    env.route.set_map('0);
    env.route.next_valid = 1'b0;
    read_map(m);
    read_status(applied, pending, refused);
    if (m != 0 || applied != 0 || pending)
      bsn_tb_log::error(name, $sformatf(
                        "after a reset with a map applied: FAULT_MAP %h, APPLIED %h, PENDING %0d",
                        m,
                        applied,
                        pending
                        ));
    round_under_map(txns);
    env.apb.write(bsn_regs_pkg::REG_IRQ_ENABLE, 32'h0, e);
  endtask

  virtual function void check();
    int unsigned exp = (cfg.num_nodes < MAP_W) ? 7 : 6;
    check_bypass_seen(1'b1);
    if (n_refused != exp)
      bsn_tb_log::error(name, $sformatf(
                        "%0d refusals seen as specified, %0d expected", n_refused, exp));
  endfunction
endclass
