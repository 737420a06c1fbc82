// bsn_qos_tb_env: environment of the regulator tests: manager, subordinate, configuration
// driver, both AXI checkers and the model, with the reset sequence, traffic feeding and the
// helpers that build setting sets. Both resets are asserted together (each on its own clock
// edge), held 8 cycles of each clock and released together.
class bsn_qos_tb_env;
  virtual bsn_qos_tb_if tif;
  qos_axi_vif_t up;
  qos_axi_vif_t dn;
  qos_cfg_vif_t cfgv;
  int unsigned data_w;
  int unsigned bus_bytes;
  int unsigned max_size;
  string build_name;
  bsn_qos_tb_mgr mgr;
  bsn_qos_tb_sub sub;
  bsn_qos_tb_cfg_drv drv;
  bsn_qos_tb_model model;
  bsn_qos_tb_axi_chk chk_up;
  bsn_qos_tb_axi_chk chk_dn;
  int unsigned agent_half_ps = 1250;  // 400 MHz
  int unsigned apb_half_ps = 5130;  // about 97.5 MHz, asynchronous to agent_clk
  int unsigned apb_offset_ps = 370;
  int unsigned reset_cycles = 8;
  // traffic knobs of feed()
  int unsigned len_max = 15;
  int unsigned len_min = 0;
  int unsigned size_min = 0;
  bit feed_stop;  // ends every running feed() at its next cycle

  function new(virtual bsn_qos_tb_if tif, qos_axi_vif_t up, qos_axi_vif_t dn, qos_cfg_vif_t cfgv,
               int unsigned data_w, string build_name);
    this.tif        = tif;
    this.up         = up;
    this.dn         = dn;
    this.cfgv       = cfgv;
    this.data_w     = data_w;
    this.build_name = build_name;
    bus_bytes       = data_w / 8;
    max_size        = $clog2(bus_bytes);
    mgr             = new(up, tif);
    sub             = new(dn, tif);
    drv             = new(cfgv, tif);
    model           = new(up, dn, tif, drv, data_w);
    chk_up          = new("up", up, tif, data_w);
    chk_dn          = new("dn", dn, tif, data_w);
  endfunction

  task start();
    tif.agent_half_ps = agent_half_ps;
    tif.apb_half_ps   = apb_half_ps;
    tif.apb_offset_ps = apb_offset_ps;
    tif.clk_run       = 1'b1;
    fork
      mgr.run();
      sub.run();
      drv.run();
      model.run();
      chk_up.run();
      chk_dn.run();
    join_none
  endtask

  task reset();
    fork
      begin
        @(posedge tif.agent_clk);
        tif.agent_rst <= 1'b1;
      end
      begin
        @(posedge tif.apb_clk);
        tif.apb_rst <= 1'b1;
      end
    join
    drv.reset_state();
    repeat (reset_cycles) @(posedge tif.apb_clk);
    repeat (reset_cycles) @(posedge tif.agent_clk);
    drv.reset_state();
    fork
      begin
        @(posedge tif.agent_clk);
        tif.agent_rst <= 1'b0;
      end
      begin
        @(posedge tif.apb_clk);
        tif.apb_rst <= 1'b0;
      end
    join
    @(posedge tif.agent_clk);
  endtask

  function bsn_qos_tb_txn new_txn(bit is_wr, int unsigned lmax, int unsigned smin,
                                  int unsigned smax);
    bsn_qos_tb_txn t;
    t         = new(is_wr);
    t.short_w = sub.short_w;
    t.rand_fill(lmax, smax, bus_bytes);
    if (t.req.size < smin) t.req.size = 3'(smin);
    if (t.req.len < len_min) t.set_len(len_min, t.req.size, bus_bytes);
    return t;
  endfunction

  // Queue n random requests of one direction.
  function void gen(bit is_wr, int unsigned n);
    for (int i = 0; i < n; i++) mgr.send(new_txn(is_wr, len_max, size_min, max_size));
  endfunction

  // Keep both request queues topped up until n_rd reads and n_wr writes have been queued.
  task feed(longint n_rd, longint n_wr, int unsigned depth = 4);
    feed_stop = 1'b0;
    while ((n_rd > 0 || n_wr > 0) && !feed_stop) begin
      @(posedge tif.agent_clk);
      while (n_rd > 0 && mgr.ar_q.size() < depth) begin
        mgr.send(new_txn(1'b0, len_max, size_min, max_size));
        n_rd--;
      end
      while (n_wr > 0 && mgr.aw_q.size() < depth) begin
        mgr.send(new_txn(1'b1, len_max, size_min, max_size));
        n_wr--;
      end
    end
  endtask

  // End the running feed() and drop the requests it queued that have not started.
  task stop_feed();
    feed_stop = 1'b1;
    @(posedge tif.agent_clk);
    mgr.aw_q.delete();
    mgr.ar_q.delete();
  endtask

  // Wait until every queued request has completed (bounded: a hang fails).
  task quiesce(longint max_cycles = 2_000_000);
    longint n;
    n = 0;
    while ((mgr.pending() != 0 || sub.busy() != 0 || model.in_flight() != 0) && n < max_cycles)
    begin
      @(posedge tif.agent_clk);
      n++;
    end
    if (n == max_cycles) begin
      tb_error($sformatf(
               {
                 "traffic not finished after %0d agent cycles: %0d requests at the ",
                 "manager, %0d at the subordinate, %0d in the model"
               },
               n,
               mgr.pending(),
               sub.busy(),
               model.in_flight()
               ));
    end
    repeat (4) @(posedge tif.agent_clk);
  endtask

  task wait_agent(int unsigned n);
    repeat (n) @(posedge tif.agent_clk);
  endtask

  // Traffic stopped: let fresh snapshots arrive and compare the counters.
  task check_counters(string ctx);
    drv.wait_snaps(3);
    model.check_counters(ctx);
  endtask

  // Rate in 8.8 fixed point from a fraction of the port's bytes per cycle.
  function bit [15:0] rate_of(real bytes_per_cycle);
    return 16'(int'(bytes_per_cycle * 256.0));
  endfunction

  function qos_dir_cfg_t dir_set(bit bucket_en, bit [15:0] rate, bit [15:0] depth,
                                 bit [7:0] max_outst, bit ovr_en, bit [3:0] ovr_qos);
    qos_dir_cfg_t c;
    c.bucket_en = bucket_en;
    c.rate      = rate;
    c.depth     = depth;
    c.max_outst = max_outst;
    c.ovr_en    = ovr_en;
    c.ovr_qos   = ovr_qos;
    return c;
  endfunction

  function qos_cfg_t set_of(qos_dir_cfg_t rd, qos_dir_cfg_t wr, bit [15:0] urg_bound = 0,
                            bit [3:0] urg_qos = 0);
    qos_cfg_t s;
    s.rd        = rd;
    s.wr        = wr;
    s.urg_bound = urg_bound;
    s.urg_qos   = urg_qos;
    return s;
  endfunction

  function void report();
    tb_info($sformatf(
            {
              "requests: %0d reads, %0d writes admitted; %0d commits (%0d windows, ",
              "%0d under the old set, %0d under the new one in them), %0d clears, %0d ",
              "snapshots"
            },
            model.adm_n[0],
            model.adm_n[1],
            drv.n_commits,
            model.n_windows,
            model.n_win_old,
            model.n_win_new,
            drv.n_clears,
            drv.n_snaps
            ));
    tb_info($sformatf(
            {
              "longest wait: read %0d, write %0d cycles; most outstanding: read %0d, ",
              "write %0d; escalations %0d"
            },
            model.wait_max[0],
            model.wait_max[1],
            model.outst_max[0],
            model.outst_max[1],
            model.urg_exp
            ));
  endfunction
endclass
