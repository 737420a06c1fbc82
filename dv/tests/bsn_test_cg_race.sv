// cg_race: a sleep request racing an arriving flit (directed timing). With idle time T, each
// initiator in turn waits for an idle fabric and then k noc_clk cycles, for every k from 0 to
// T + 40, before it sends one single-beat read or write (alternating) to the target, so the
// head reaches every router on its path in every phase of the sleep handshake: before the
// request, with the request pending, after the acknowledges, gated, and waking. In every fourth
// step two initiators send together (two neighbours waking one router). Every transaction is
// checked by the model and the flit monitors; none may be lost or late past the watchdog. The
// largest read latency against the same reads with gating off gives the wake cost.
// +cgr_ini_lo=<i> and +cgr_ini_hi=<i> sweep initiators i_lo .. i_hi only (default all), so a
// long configuration can run its initiators in separate test lines that together cover all.
class bsn_test_cg_race extends bsn_test_pm_base;
  localparam int unsigned IDLE = 8;
  localparam int unsigned SPAN = IDLE + 40;
  // Wake cost per sleeping router a packet meets (router document, clock gating).
  localparam int unsigned WAKE_PER_ROUTER = 3;
  longint lat_off[];  // worst read latency per initiator with gating off, ps
  longint lat_on[];  // with gating on
  int unsigned ini_lo;
  int unsigned ini_hi;

  function new(bsn_top_env env);
    super.new("cg_race", env, 1);
  endfunction

  virtual function void configure();
    env.set_all_timing_zero_wait();
    if (!$value$plusargs("cgr_ini_lo=%d", ini_lo)) ini_lo = 0;
    if (!$value$plusargs("cgr_ini_hi=%d", ini_hi) || ini_hi >= cfg.num_ini)
      ini_hi = cfg.num_ini - 1;
    if (ini_lo > ini_hi)
      bsn_tb_log::error(name, $sformatf("empty initiator range %0d..%0d", ini_lo, ini_hi));
  endfunction

  // One single-beat transaction of initiator i to target 0.
  task one(int unsigned i, axi_dir_e dir, int unsigned k, output bsn_axi_txn t);
    bsn_top_traffic_seq s = env.traffic(i, 0);
    bit                 ok;
    t = s.directed(
        dir,
        env.model.own_page(
            i, 0
        ) + tb_addr_t'((k % 32) * 64),
        8'd0,
        3'(bsn_axi_txn::clog2_bytes(
            cfg.ini_bus_bytes(i)
        )),
        1'b0,
        8'(k % 4)
    );
    s.place(t, ok, 1'b1);
    if (ok) s.send_one(t);
    else t = null;
  endtask

  task sweep(ref longint worst[]);
    worst = new[cfg.num_ini];
    foreach (worst[i]) worst[i] = 0;
    for (int unsigned i = ini_lo; i <= ini_hi; i++)
      for (int unsigned k = 0; k <= SPAN; k++) begin
        bsn_axi_txn a;
        bsn_axi_txn b;
        axi_dir_e   dir = (k % 2 == 0) ? AXI_RD : AXI_WR;
        env.wait_idle(100000, 0);
        noc_cycles(k);
        one(i, dir, k, a);
        if (k % 4 == 3) one((i + 1) % cfg.num_ini, dir, k + 1, b);
        env.wait_idle(100000, 0);
        if (a != null && dir == AXI_RD && a.t_first - a.t_addr > worst[i])
          worst[i] = a.t_first - a.t_addr;
      end
  endtask

  virtual task body();
    measure_period();
    set_idle(0);
    sweep(lat_off);
    set_idle(IDLE);
    noc_cycles(200);
    sweep(lat_on);
  endtask

  // Routers on the XY path between two nodes.
  function int unsigned path_routers(int unsigned a, int unsigned b);
    int dx = int'(cfg.node_x(a)) - int'(cfg.node_x(b));
    int dy = int'(cfg.node_y(a)) - int'(cfg.node_y(b));
    return int'((dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy)) + 1;
  endfunction

  virtual function void check();
    foreach (lat_on[i]) begin
      int unsigned n;
      longint      bound;
      if (i < ini_lo || i > ini_hi) continue;
      n     = 2 * path_routers(cfg.ini_nodes[i], cfg.tgt_nodes[0]);
      // An asynchronous port's latency varies with its clock phase by up to two cycles.
      bound = longint'(WAKE_PER_ROUTER * n + (cfg.ini_sync(i) ? 0 : 2)) * period;
      $display(
          "%s",
          $sformatf(
              {"MEASURE cg_race initiator %0d worst read %0d cycles with gating off, %0d with ",
               "idle time %0d (wake cost %0d cycles, bound %0d)"}, i, lat_off[i] / period,
                lat_on[i] / period, IDLE, (lat_on[i] - lat_off[i]) / period, bound / period));
      if (lat_on[i] - lat_off[i] > bound)
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: wake cost %0d cycles above %0d (3 per router of %0d)",
                          i,
                          (lat_on[i] - lat_off[i]) / period,
                          bound / period,
                          n
                          ));
    end
  endfunction
endclass
