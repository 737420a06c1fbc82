// read_stream: one 128-bit initiator (server-mesh initiator 2) streams 16-beat INCR reads
// (256 bytes each, four IDs in turn, up to 32 outstanding) to one target with a zero-wait
// subordinate and RREADY always high. After 20 reads of warm-up, the fraction of agent_clk
// cycles with an R transfer is measured over the next 200 reads. Requirement: at least 95%.
// For diagnosis it also reports, over the same window, the R transfers per noc_clk cycle at the
// target port, the response flits per noc_clk cycle into the initiator's NI, and the lengths of
// the idle stretches of the initiator's R channel.
class bsn_test_read_stream extends bsn_top_test;
  localparam int unsigned INI = 2;
  localparam int unsigned WARMUP = 20;
  localparam int unsigned WINDOW = 200;
  localparam real LIMIT = 95.0;
  longint cycles;
  longint beats;
  longint noc_cycles_win;
  longint tgt_beats;
  longint flits0;
  longint flits1;
  int unsigned gaps[int unsigned];  // idle stretch length -> count
  bsn_ni_flit_mon ni_in;

  function new(bsn_top_env env);
    super.new("read_stream", env, WARMUP + WINDOW + 20);
  endfunction

  virtual function void configure();
    env.set_all_timing_zero_wait();
  endfunction

  task measure();
    bsn_axi_vif_t vif = env.ini[INI].mon.vif;
    int unsigned  idle = 0;
    while (env.sb.n_rd < WARMUP) @(posedge env.ini_cif[INI].clk);
    if (ni_in != null) flits0 = ni_in.n_flits();
    while (env.sb.n_rd < WARMUP + WINDOW) begin
      @(posedge env.ini_cif[INI].clk);
      cycles++;
      if (vif.rvalid && vif.rready) begin
        beats++;
        if (idle != 0) gaps[idle] = gaps.exists(idle) ? gaps[idle] + 1 : 1;
        idle = 0;
      end else idle++;
    end
    if (ni_in != null) flits1 = ni_in.n_flits();
  endtask

  // The same window seen at the target port, in noc_clk cycles.
  task measure_tgt(int unsigned tgt);
    bsn_axi_vif_t vif = env.tgt[tgt].mon.vif;
    while (env.sb.n_rd < WARMUP) @(posedge env.noc_cif.clk);
    while (env.sb.n_rd < WARMUP + WINDOW) begin
      @(posedge env.noc_cif.clk);
      noc_cycles_win++;
      if (vif.rvalid && vif.rready) tgt_beats++;
    end
  endtask

  virtual task body();
    bsn_top_traffic_seq s = env.traffic(INI, 0);
    int unsigned        tgt = 1;
    s.tgts    = '{int'(tgt)};
    s.max_out = 32;
    cycles    = 0;
    beats     = 0;
    foreach (env.flit_mons[k])
      if (!env.flit_mons[k].vif.is_tgt && !env.flit_mons[k].vif.is_out &&
          env.flit_mons[k].vif.node == int'(cfg.ini_nodes[INI]))
        ni_in = env.flit_mons[k];
    fork
      measure();
      measure_tgt(tgt);
    join_none
    for (int unsigned k = 0; k < txns; k++) begin
      bsn_axi_txn t = new();
      bit         ok;
      t.dir       = AXI_RD;
      t.ini       = INI;
      t.bus_bytes = cfg.ini_bus_bytes(INI);
      t.id        = 8'(k % 4);
      t.len       = 15;
      t.size      = 3'd4;
      t.burst     = BURST_INCR_C;
      t.cache     = 4'b0011;
      t.addr      = tb_addr_t'((k * 256) % 4096);
      s.wait_room();
      s.place(t, ok);
      if (ok) s.send_one(t);
    end
  endtask

  virtual function void check();
    real   busy = (cycles == 0) ? 0.0 : 100.0 * real'(beats) / real'(cycles);
    string g = "";
    foreach (gaps[n]) g = {g, $sformatf(" %0d:%0d", n, gaps[n])};
    bsn_tb_log::info(
        name, $sformatf(
        "window: %0d R beats in %0d agent_clk cycles; idle stretches %s", beats, cycles, g));
    if (noc_cycles_win != 0)
      bsn_tb_log::info(name, $sformatf(
                       "window: target R %0.3f beats and NI response %0.3f flits per noc_clk cycle",
                       real'(tgt_beats) / real'(noc_cycles_win),
                       real'(flits1 - flits0) / real'(noc_cycles_win)
                       ));
    $display("MEASURE read_stream_r_busy=%0.1f%% (target >= %0.0f)", busy, LIMIT);
    if (busy < LIMIT)
      bsn_tb_log::error(name, $sformatf(
                        "R busy %0.1f%% of agent_clk cycles, below %0.0f%%", busy, LIMIT));
  endfunction
endclass
