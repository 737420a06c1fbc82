// byp_cg: node bypass with router clock gating on (router document, node bypass and fault-aware
// routing, clock gating; registers document, PM_IDLE, PM_STATUS, FAULT_MAP). The shortest idle
// time is programmed first, so routers gate between bursts throughout. For each router position
// in turn (edge-pair: 0 to 3; +byp_node=<n> for one), the map with that router failed is written
// under random traffic with gaps (the change is applied at the fabric drain while routers gate
// and wake), then a round wholly under the map with long gaps (routers gate while the map is
// applied, the bypass neighbour with the bypassed NI on its bypass port), then an idle window in
// which every working router must be gated (PM_STATUS.ASLEEP; the failed router's bit is only
// reported), then traffic that wakes them again. The last change, back to the empty map, is made
// under traffic. Checked as in byp_single (the model, the scoreboard, the router and NI flit
// checkers under the map in force, FAULT_STATUS after each change) and by the bound clock-gating
// checkers (no flit or credit lost at a gated router).
class bsn_test_byp_cg extends bsn_test_byp_base;
  localparam int unsigned IDLE = 1;  // the shortest idle time
  localparam int unsigned WINDOW = 1500;  // idle window, noc_clk cycles
  int unsigned nodes[$];
  int unsigned gap_max = 60;
  int unsigned n_windows;

  function new(bsn_top_env env);
    super.new("byp_cg", env, 30);
  endfunction

  virtual function void configure();
    int unsigned n;
    if ($value$plusargs("byp_node=%d", n)) nodes.push_back(n);
    else for (int unsigned k = 0; k < cfg.num_nodes; k++) nodes.push_back(k);
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 0;
      env.tgt[t].knobs.lat_max = 30;
      env.tgt[t].knobs.order   = SUB_ORDER_RANDOM;
    end
  endfunction

  // Random gaps up to gap_max, so that routers go idle and gate between bursts.
  virtual function void tune(ref bsn_top_traffic_seq seqs[$]);
    foreach (seqs[i]) begin
      seqs[i].gap_max   = gap_max / (1 + i % 3);
      seqs[i].max_out   = 2 + 2 * (i % 3);
      seqs[i].write_pct = 50;
    end
  endfunction

  task set_idle(int unsigned n);
    bit e;
    env.apb.write(bsn_regs_pkg::REG_PM_IDLE, n << bsn_regs_pkg::PM_IDLE_CYCLES_LSB, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a write of PM_IDLE");
  endtask

  // Idle window: every working router gated at its end.
  task idle_window();
    bit [31:0] d;
    bit        e;
    bit [15:0] asleep;
    bit [15:0] working;
    noc_cycles(WINDOW);
    env.apb.read(bsn_regs_pkg::REG_PM_STATUS, d, e);
    if (e) bsn_tb_log::error(name, "PSLVERR on a read of PM_STATUS");
    asleep  = d[bsn_regs_pkg::PM_STATUS_ASLEEP_LSB+:16];
    working = 16'((1 << cfg.num_nodes) - 1) & ~16'(env.route.get_map());
    n_windows++;
    bsn_tb_log::info(
        name, $sformatf(
        "map %h: PM_STATUS.ASLEEP %04h after %0d idle cycles", env.route.get_map(), asleep, WINDOW
        ));
    if ((asleep & working) != working)
      bsn_tb_log::error(name, $sformatf(
                        "map %h: working routers %04h not all gated in the idle window (%s %04h)",
                        env.route.get_map(),
                        working,
                        "ASLEEP",
                        asleep
                        ));
  endtask

  virtual task body();
    set_idle(IDLE);
    foreach (nodes[k]) begin
      bsn_tb_log::info(name, $sformatf("router %0d fails, gating on", nodes[k]));
      round(txns, 1'b1, 16'(1) << nodes[k]);
      gap_max = 200;
      round_under_map(txns / 2);
      gap_max = 60;
      idle_window();
      round_under_map(txns / 4 + 1);
    end
    round(txns, 1'b1, '0);
    idle_window();
  endtask

  virtual function void check();
    check_bypass_seen(1'b1);
    $display("MEASURE byp_cg %0d idle windows with every working router gated checked", n_windows);
  endfunction
endclass
