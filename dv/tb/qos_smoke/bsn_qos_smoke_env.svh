// qos_smoke_env: environment of the regulator bring-up test: the up-side manager, the dn-side
// subordinate, the configuration driver and the monitor, with the steps the tests share.
class qos_smoke_env;
  qos_smoke_mgr mgr;
  qos_smoke_sub sub;
  qos_smoke_cfg cfg;
  qos_smoke_mon mon;
  clk_vif_t     ck;

  function new(axi_vif_t up, axi_vif_t dn, cfg_vif_t cfg_vif, clk_vif_t ck);
    this.ck = ck;
    mgr     = new(up, ck);
    sub     = new(dn, ck);
    cfg     = new(cfg_vif, ck);
    mon     = new(up, dn, ck);
  endfunction

  task automatic run();
    mgr.run();
    sub.run();
    cfg.run();
    fork
      mon.run();
    join_none
  endtask

  // Commits a set and waits until a snapshot shows it applied; the monitor then checks by it.
  task automatic apply(qos_cfg_t set);
    cfg.commit(set);
    cfg.sync(2000);
    mon.set = set;
  endtask

  // Waits until every issued transaction has completed.
  task automatic wait_idle(int unsigned max_cycles);
    int unsigned n = 0;
    while (!mgr.idle()) begin
      @(posedge ck.agent_clk);
      n++;
      if (n > max_cycles) begin
        fail($sformatf(
             "traffic not complete after %0d cycles (rd %0d/%0d, wr %0d/%0d)",
             max_cycles,
             mgr.rd_done,
             mgr.rd_accepted,
             mgr.wr_done,
             mgr.wr_accepted
             ));
        return;
      end
    end
    repeat (4) @(posedge ck.agent_clk);
  endtask

  // Clears the counters while idle and restarts the monitor's tallies with them.
  task automatic clear_idle();
    cfg.clear();
    cfg.sync(2000);
    mon.reset_tally();
  endtask

  // Idle: the snapshot's counters equal the monitor's tallies since the last clear.
  task automatic check_counters(string what);
    cfg.sync(2000);
    if (cfg.snap.cnt.rd_bytes != 32'(mon.bytes[0])) begin
      fail($sformatf("%s: rd_bytes %0d, expected %0d", what, cfg.snap.cnt.rd_bytes, mon.bytes[0]));
    end
    if (cfg.snap.cnt.wr_bytes != 32'(mon.bytes[1])) begin
      fail($sformatf("%s: wr_bytes %0d, expected %0d", what, cfg.snap.cnt.wr_bytes, mon.bytes[1]));
    end
    if (cfg.snap.cnt.rd_stall != 32'(mon.held[0])) begin
      fail($sformatf("%s: rd_stall %0d, expected %0d", what, cfg.snap.cnt.rd_stall, mon.held[0]));
    end
    if (cfg.snap.cnt.wr_stall != 32'(mon.held[1])) begin
      fail($sformatf("%s: wr_stall %0d, expected %0d", what, cfg.snap.cnt.wr_stall, mon.held[1]));
    end
    if (cfg.snap.sat != 4'b0) fail($sformatf("%s: saturation flags %b", what, cfg.snap.sat));
    $display("%s: rd %0d B, wr %0d B, rd held %0d, wr held %0d cycles", what, mon.bytes[0],
             mon.bytes[1], mon.held[0], mon.held[1]);
  endtask

endclass
