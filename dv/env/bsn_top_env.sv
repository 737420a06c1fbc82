// bsn_top_env: the top-level verification environment of one shipped configuration.
// Function: one AXI manager agent per initiator port, one AXI subordinate agent per target
// port, the APB agent, the reference model, the scoreboard (listener of every AXI monitor), the
// coverage collector, one flit monitor per registered network-interface probe, and the
// watchdog; on a top that has them (the harness calls set_qch / set_inv_ports), the Q-Channel
// agent and one AXI subordinate agent per invalidation port with the multicast listener. It
// offers the tests: start(), traffic sequences per initiator, error pages, reset under traffic,
// wait for idle, and the end-of-test checks.
class bsn_top_env;
  string name = "env";
  bsn_noc_cfg cfg;
  bsn_fabric_model model;
  bsn_top_scoreboard sb;
  bsn_top_cov_base cov;
  bsn_top_watchdog wd;
  bsn_axi_mgr_agent ini[];
  bsn_axi_sub_agent tgt[];
  bsn_apb_agent apb;
  bsn_qos_prog qos;
  bsn_ni_flit_mon flit_mons[$];
  bsn_clk_vif_t noc_cif;
  bsn_clk_vif_t ini_cif[];
  virtual bsn_tb_ctl_if ctl_vif;
  int unsigned pages_per_pair = 8;
  protected bit started;
  protected bsn_atop_vif_t tgt_atop[];
  protected bsn_poison_vif_t ini_pois[];
  protected bsn_poison_vif_t tgt_pois[];
  bsn_qch_agent qch;  // null: the top has no Q-Channel
  bsn_axi_sub_agent inv[];  // invalidation ports, by index
  bsn_mcast_sb mcast_sb;
  bsn_quiesce_watch qwatch;  // with the Q-Channel
  // The fabric's routing function with the fault map (node bypass), shared by the router
  // per-hop checker and the NI flit monitors; the node-bypass tests set and announce maps.
  bsn_route_model_pkg::bsn_route_model route;

  function new(bsn_noc_cfg cfg, bsn_top_cov_base cov, bsn_axi_vif_t ini_vif[],
               bsn_clk_vif_t ini_cif[], bsn_axi_vif_t tgt_vif[], bsn_clk_vif_t tgt_cif[],
               bsn_apb_vif_t apb_vif, bsn_clk_vif_t apb_cif, bsn_clk_vif_t noc_cif,
               virtual bsn_tb_ctl_if ctl_vif);
    this.cfg     = cfg;
    this.cov     = cov;
    this.noc_cif = noc_cif;
    this.ini_cif = ini_cif;
    this.ctl_vif = ctl_vif;
    model        = new(cfg);
    sb           = new(model, cov);
    ini          = new[cfg.num_ini];
    foreach (ini[i]) begin
      ini[i] = new($sformatf("ini%0d", i), i, cfg.ini_bus_bytes(i), ini_vif[i], ini_cif[i]);
      ini[i].mon.add_listener(sb);
    end
    tgt = new[cfg.num_tgt];
    foreach (tgt[t]) begin
      tgt[t] = new($sformatf("tgt%0d", t), t, cfg.tgt_bus_bytes(), tgt_vif[t], tgt_cif[t]);
      tgt[t].mon.add_listener(sb);
      model.tgt_mem[t] = tgt[t].mem;
    end
    apb      = new("apb", apb_vif, apb_cif);
    qos      = new(apb, model.qos);
    wd       = new(noc_cif, sb, model);
    mcast_sb = new(model.mcast);
    route    = bsn_route_model_pkg::bsn_route_model::ring(cfg.mesh_x, cfg.mesh_y);
    bsn_link_pkg::bsn_link_hop_chk::set_model(route);
    mcast_chk_setup();
  endfunction

  // The routers' multicast checker: the invalidation nodes of the configuration (a unicast write
  // delivered to one is a copy of an unrolled multicast) and the coverage listener.
  function void mcast_chk_setup();
    bsn_link_pkg::bsn_link_mcast_chk mc = bsn_link_pkg::bsn_link_hop_chk::get().mc;
    bsn_top_mcast_cov                l = new(cov, cfg);
    mc.inv_mask = '0;
    foreach (cfg.inv_nodes[k]) mc.inv_mask[cfg.inv_nodes[k]] = 1'b1;
    mc.listeners.push_back(l);
  endfunction

  // Copies delivered to invalidation port k as the router flit monitors counted them (multicast
  // and unicast copies at its node).
  function int unsigned router_copies(int unsigned k);
    return bsn_link_pkg::bsn_link_hop_chk::get().mc.copies_at(cfg.inv_nodes[k]);
  endfunction

  // The Q-Channel of the top, from the harness.
  function void set_qch(bsn_qch_vif_t v);
    qch    = new("qch", v);
    qwatch = new(qch.mon, cfg);
    foreach (ini[i]) ini[i].mon.add_listener(qwatch);
    foreach (tgt[t]) tgt[t].mon.add_listener(qwatch);
  endfunction

  // The invalidation ports of the top (write-only AXI managers of the fabric), from the harness:
  // port k at node nodes[k], bytes[k] wide.
  function void set_inv_ports(bsn_axi_vif_t v[], bsn_clk_vif_t c[], int unsigned bytes[]);
    inv = new[v.size()];
    foreach (inv[k]) begin
      inv[k] = new($sformatf("inv%0d", k), k, bytes[k], v[k], c[k]);
      inv[k].mon.add_listener(mcast_sb);
    end
  endfunction

  // The invalidation port of node dest answers SLVERR for every copy (its subordinate sees slot
  // offsets only, all in its page 0).
  function void set_inv_slverr(int unsigned dest);
    int k = model.mcast.inv_index(dest);
    model.mcast.dest_err[dest] = 1'b1;
    if (k >= 0 && k < inv.size()) inv[k].knobs.err_page[28'd0] = 1'b1;
  endfunction

  // The AWATOP signals of the initiator and target ports, from the harness. The manager agents
  // drive theirs at once (zero for every transaction that is not atomic); the target agents read
  // theirs only in tests with atomics (use_atomics()): a top without AWATOP ports leaves the
  // target signals undriven, and an undriven net has no defined value in two-state simulation.
  function void set_atop_vifs(bsn_atop_vif_t ini_v[], bsn_atop_vif_t tgt_v[]);
    foreach (ini[i]) if (i < ini_v.size()) ini[i].set_atop(ini_v[i]);
    tgt_atop = tgt_v;
  endfunction

  // The AXI5 poison signals of the initiator and target ports, from the harness. The drivers
  // drive theirs at once (zero poison unless a test asks for it); the monitors sample them and
  // the model checks them only in tests with poison (use_poison()): a top without poison ports
  // leaves the outputs undriven.
  function void set_poison_vifs(bsn_poison_vif_t ini_v[], bsn_poison_vif_t tgt_v[]);
    ini_pois = ini_v;
    tgt_pois = tgt_v;
    foreach (ini[i]) if (i < ini_v.size()) ini[i].drv.pois_vif = ini_v[i];
    foreach (tgt[t]) if (t < tgt_v.size()) tgt[t].drv.pois_vif = tgt_v[t];
  endfunction

  // Poison on: the subordinates poison r_pct percent of the read granules, the model checks
  // WPOISON at every target port and RPOISON at every initiator port (the sequences set the
  // write poison of their transactions, bsn_axi_txn.wpois_pct).
  function void use_poison(int unsigned r_pct);
    bsn_axi_poison::r_pct = r_pct;
    model.pois_chk        = 1'b1;
    foreach (ini[i]) if (i < ini_pois.size()) ini[i].set_poison(ini_pois[i]);
    foreach (tgt[t]) if (t < tgt_pois.size()) tgt[t].set_poison(tgt_pois[t]);
  endfunction

  function void use_atomics();
    foreach (tgt[t]) if (t < tgt_atop.size()) tgt[t].set_atop(tgt_atop[t]);
  endfunction

  // Build the address pools (after the test chose pages_per_pair), start every agent, monitor
  // and the watchdog, and wait until every domain is out of reset.
  task start();
    if (started) return;
    started = 1;
    model.build_pools(pages_per_pair);
    foreach (ini[i]) ini[i].start();
    foreach (tgt[t]) tgt[t].start();
    foreach (inv[k]) inv[k].start();
    if (qch != null) qch.start();
    apb.start();
    #1;
    foreach (bsn_tb_probe_reg::vifs[k]) begin
      bsn_ni_flit_mon fm = new(bsn_tb_probe_reg::vifs[k], cfg, cov);
      fm.rm = route;
      flit_mons.push_back(fm);
      fork
        fm.run();
      join_none
    end
    fork
      wd.run();
    join_none
    wait_reset_done();
  endtask

  task wait_reset_done();
    while (ctl_vif.busy !== 1'b0) @(posedge noc_cif.clk);
    repeat (20) @(posedge noc_cif.clk);
  endtask

  function bsn_top_traffic_seq traffic(int unsigned i, int unsigned num_txns);
    bsn_top_traffic_seq s = new($sformatf("seq.ini%0d", i), ini[i], model, i, cfg.ini_bus_bytes(i));
    s.num_txns = num_txns;
    return s;
  endfunction

  // Mark n random mapped pages as SLVERR pages, in the model and in every subordinate.
  function void add_err_pages(int unsigned n, output tb_addr_t pages[$]);
    for (int unsigned k = 0; k < n; k++) begin
      int unsigned t = k % cfg.num_tgt;
      tb_addr_t    pg = model.any_page(t);
      model.add_err_page(pg);
      foreach (tgt[j]) tgt[j].knobs.err_page[pg[39:12]] = 1'b1;
      pages.push_back(pg);
    end
  endfunction

  function void set_all_timing_zero_wait();
    foreach (ini[i]) ini[i].tim.set_zero_wait();
    foreach (tgt[t]) tgt[t].knobs.set_zero_wait();
  endfunction

  function void set_all_backpressure();
    foreach (ini[i]) ini[i].tim.set_heavy_backpressure();
    foreach (tgt[t]) tgt[t].knobs.tim.set_heavy_backpressure();
  endfunction

  // Reset every domain while traffic may be in flight; the model takes the memory as the truth
  // for writes that were on their way, everything else must survive unchanged.
  task reset_all();
    reset_assert();
    wait_reset_done();
  endtask

  // The first part of reset_all: request the reset and return once every domain is in reset
  // and the model and the scoreboard are flushed, while the resets are still asserted (for most
  // of the harness's reset length).
  task reset_assert();
    @(posedge noc_cif.clk);
    ctl_vif.req <= 1'b1;
    @(posedge noc_cif.clk);
    ctl_vif.req <= 1'b0;
    while (ctl_vif.busy !== 1'b1) @(posedge noc_cif.clk);
    // Flush only once every agent is in reset: until then a monitor may still see handshakes.
    while (!all_in_reset()) @(posedge noc_cif.clk);
    model.reset_flush();
    sb.flush();
    // The flit monitors clear themselves on their NI's own reset, which may come a few cycles
    // later (reset synchronizers); clearing them here would drop credits still in flight.
  endtask

  function bit all_in_reset();
    if (noc_cif.rst !== 1'b1) return 1'b0;
    foreach (ini_cif[i]) if (ini_cif[i].rst !== 1'b1) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned busy_count();
    int unsigned n = model.outstanding() + sb.outstanding();
    foreach (ini[i]) n += ini[i].drv.pending();
    foreach (tgt[t]) n += tgt[t].drv.pending();
    foreach (inv[k]) n += inv[k].drv.pending();
    return n;
  endfunction

  // Wait until every transaction has completed everywhere, at most max_cycles noc_clk cycles,
  // then tail more cycles for the last credits.
  task wait_idle(longint max_cycles = 400000, int unsigned tail = 50);
    longint c = 0;
    while (busy_count() != 0 && c < max_cycles) begin
      @(posedge noc_cif.clk);
      c++;
    end
    if (busy_count() != 0) begin
      bsn_tb_log::error(name, $sformatf(
                        "not idle after %0d noc_clk cycles: %0d busy", max_cycles, busy_count()));
      model.dump_outstanding();
    end
    // Let the last credits come back before the link checks.
    repeat (tail) @(posedge noc_cif.clk);
  endtask

  function void final_check();
    sb.final_check();
    model.final_check();
    foreach (ini[i])
    if (ini[i].mon.open_writes() != 0)
      bsn_tb_log::error(name, $sformatf("initiator %0d: write data incomplete at the end", i));
    foreach (tgt[t])
    if (tgt[t].mon.open_writes() != 0)
      bsn_tb_log::error(name, $sformatf("target %0d: write data incomplete at the end", t));
    foreach (inv[k])
    if (inv[k].mon.open_writes() != 0)
      bsn_tb_log::error(name, $sformatf("invalidation port %0d: write data incomplete at the end", k
                        ));
    if (qch != null) qch.mon.final_check();
    foreach (flit_mons[k]) flit_mons[k].final_check();
  endfunction

  function void report();
    int unsigned nt = 0;
    foreach (flit_mons[k]) nt += flit_mons[k].n_flits();
    $display("INFO  %0t %s: %0d reads and %0d writes completed, %0d R beats; targets saw %0d reads",
             $time, name, sb.n_rd, sb.n_wr, sb.n_r_beats, model.n_tgt_rd);
    $display("INFO  %0t %s: %0d writes, %0d written bytes checked; %0d NI flit monitors, %0d flits",
             $time, name, model.n_tgt_wr, model.n_bytes_chk, flit_mons.size(), nt);
    if (model.mcast.enabled) model.mcast.report();
    if (qch != null) qch.mon.report();
    $display("INFO  %0t %s: router flit monitors: %0d heads checked hop by hop", $time, name,
             bsn_link_pkg::bsn_link_hop_chk::get().heads);
    if (sb.n_amo != 0 || model.n_excl_ambig() != 0)
      $display(
          "INFO  %0t %s: %0d atomics; %0d exclusive-table replacements the model could not order",
          $time,
          name,
          sb.n_amo,
          model.n_excl_ambig()
      );
  endfunction
endclass
