// zero_load_latency: zero-load AXI read latency, from AR accepted to the first R beat, across
// three hops: the initiator at node 4 = (0,1) (server-mesh initiator 2, its NI synchronous in
// this build, adapter bypassed) reads from the memory target at node 2 = (2,0) with a zero-wait
// subordinate and RREADY always high. Ten single-beat 128-bit reads, each on an idle fabric;
// the figure is the largest of them in noc_clk cycles. Requirement: at most 45 cycles.
class bsn_test_zero_load_latency extends bsn_top_test;
  localparam int unsigned INI_NODE = 4;
  localparam int unsigned TGT_NODE = 2;
  localparam int unsigned LIMIT = 45;
  int     ini;
  int     tgt;
  longint period;
  longint worst;

  function new(bsn_top_env env);
    super.new("zero_load_latency", env, 10);
  endfunction

  virtual function void configure();
    env.set_all_timing_zero_wait();
  endfunction

  virtual task body();
    bsn_top_traffic_seq s;
    longint             t0;
    ini = cfg.ini_index(INI_NODE);
    tgt = cfg.tgt_index(TGT_NODE);
    if (ini < 0 || tgt < 0) begin
      bsn_tb_log::error(name, "node 4 is not an initiator or node 2 not a target");
      return;
    end
    if (!cfg.ini_sync(ini))
      bsn_tb_log::error(name, $sformatf("initiator %0d is not synchronous in this build", ini));
    @(posedge env.noc_cif.clk);
    t0 = $time;
    @(posedge env.noc_cif.clk);
    period = $time - t0;
    s      = env.traffic(ini, 0);
    s.tgts = '{tgt};
    worst  = 0;
    for (int unsigned k = 0; k < txns; k++) begin
      bsn_axi_txn t = new();
      bit         ok;
      t.dir       = AXI_RD;
      t.ini       = ini;
      t.bus_bytes = cfg.ini_bus_bytes(ini);
      t.id        = 8'(k % 4);
      t.len       = 0;
      t.size      = 3'(bsn_axi_txn::clog2_bytes(t.bus_bytes));
      t.burst     = BURST_INCR_C;
      t.cache     = 4'b0011;
      t.addr      = tb_addr_t'(k * 64);
      s.place(t, ok);
      if (!ok) continue;
      s.send_one(t);
      env.wait_idle();
      if ((t.t_first - t.t_addr) > worst) worst = t.t_first - t.t_addr;
      noc_cycles(100);
    end
  endtask

  virtual function void check();
    longint n = (period == 0) ? 0 : worst / period;
    $display("MEASURE zero_load_read_latency=%0d cycles (target <= %0d)", n, LIMIT);
    if (n > LIMIT)
      bsn_tb_log::error(name, $sformatf("zero-load read latency %0d cycles above %0d", n, LIMIT));
  endfunction
endclass
