// Test lo_cap: TGT_LO_CAP to tgt_lo_cap in the noc_clk domain.
// - after reset the output shows the reset value within the bound (cap_lat_apb/cap_lat_noc);
// - isolated writes (random value, random upper strobes): the output shows the value within the
//   bound (the largest latency is reported), a write whose PSTRB leaves out byte 0 changes
//   neither the register nor the output;
// - bursts of 2 to 8 back-to-back writes (no idle cycle): the output shows the last value within
//   cap_b2b_apb/cap_b2b_noc of the last write and keeps it; meanwhile it shows only written
//   values, in write order (the tgt_lo_cap monitor);
// - two back-to-back writes, then a third 0 to 15 idle apb_clk cycles later (so that it meets
//   every cycle of the crossings of the first two): the third value within the bound;
// - writes with random gaps of 0 to 15 apb_clk cycles, then the last value within the bound.
class bsn_regblock_tb_test_lo_cap extends bsn_regblock_tb_test;
  int unsigned n_single = 24;
  int unsigned n_burst  = 12;
  int unsigned n_triple = 48;
  int unsigned n_gap    = 40;

  function new(bsn_regblock_tb_env env, string name = "lo_cap");
    super.new(env, name);
  endfunction

  // Wait on noc_clk until tgt_lo_cap shows v; returns the latency from t_write or NEVER.
  task wait_cap(logic [7:0] v, longint t_write, longint bound, output longint lat);
    lat = NEVER;
    forever begin
      @(posedge env.vif.noc_clk);
      if (env.vif.tgt_lo_cap === v) begin
        lat = $time - t_write;
        break;
      end
      if ($time - t_write > bound) break;
    end
    env.align_apb();
  endtask

  function logic [7:0] new_value();
    logic [7:0] v;
    do v = 8'($urandom); while (v == env.model.cap_value());
    return v;
  endfunction

  task write_cap(logic [7:0] v, logic [3:0] strb, int unsigned idle, output longint t_done);
    bsn_regblock_tb_apb_txn t;
    t = new(1'b1, 12'(env.map.get("TGT_LO_CAP").offset), {24'($urandom), v}, strb);
    t.rand_timing(0, 100);
    t.idle = idle;
    env.drv.access(t);
    t_done = t.done_time;
  endtask

  task after_reset();
    while ($time < env.model.cap_valid_from) @(posedge env.vif.noc_clk);
    @(posedge env.vif.noc_clk);
    if (env.vif.tgt_lo_cap !== env.model.cap_value()) begin
      tb_error($sformatf(
               "tgt_lo_cap %h after reset, expected the reset value %h",
               env.vif.tgt_lo_cap,
               env.model.cap_value()
               ));
    end
    env.align_apb();
  endtask

  task singles();
    longint max_lat;
    longint bound;
    max_lat = 0;
    bound   = cfg.bound_ps(cfg.cap_lat_apb, cfg.cap_lat_noc);
    for (int n = 0; n < n_single; n++) begin
      logic   [7:0] v;
      longint       tw;
      longint       lat;
      v = new_value();
      write_cap(v, 4'($urandom) | 4'h1, $urandom_range(3, 0), tw);
      wait_cap(v, tw, bound, lat);
      if (lat == NEVER) begin
        tb_error($sformatf(
                 "tgt_lo_cap %h, not the value %h written %0d ps before",
                 env.vif.tgt_lo_cap,
                 v,
                 $time - tw
                 ));
      end else if (lat > max_lat) max_lat = lat;
      env.check_reg("TGT_LO_CAP", "isolated write");
      // Without byte 0 nothing changes.
      write_cap(new_value(), 4'($urandom) & 4'he, 0, tw);
      env.settle();
      env.align_apb();
      env.check_reg("TGT_LO_CAP", "write without byte 0");
      if (env.vif.tgt_lo_cap !== v) begin
        tb_error($sformatf(
                 "tgt_lo_cap %h after a write without byte 0, expected %h", env.vif.tgt_lo_cap, v));
      end
    end
    measure("lo_cap_latency_ps", max_lat, bound, "ps");
    tb_info(
        $sformatf(
        "lo_cap latency: %0d noc_clk cycles", (max_lat + cfg.noc_period() - 1) / cfg.noc_period()));
  endtask

  task bursts();
    longint max_lat;
    longint bound;
    max_lat = 0;
    bound   = cfg.bound_ps(cfg.cap_b2b_apb, cfg.cap_b2b_noc);
    for (int n = 0; n < n_burst; n++) begin
      logic        [7:0] v;
      longint            tw;
      longint            lat;
      int unsigned       len;
      len = $urandom_range(8, 2);
      for (int k = 0; k < len; k++) begin
        v = new_value();
        write_cap(v, 4'hf, 0, tw);
      end
      wait_cap(v, tw, bound, lat);
      if (lat == NEVER) begin
        tb_error($sformatf(
                 "burst of %0d: tgt_lo_cap %h, not the last value %h", len, env.vif.tgt_lo_cap, v));
      end else if (lat > max_lat) max_lat = lat;
      env.settle();
      env.align_apb();
      if (env.vif.tgt_lo_cap !== v) begin
        tb_error(
            $sformatf(
            "burst of %0d: tgt_lo_cap %h moved off the last value %h", len, env.vif.tgt_lo_cap, v));
      end
      env.check_reg("TGT_LO_CAP", "after a burst");
    end
    measure("lo_cap_b2b_latency_ps", max_lat, bound, "ps");
  endtask

  // Three writes: two back to back (the second waits while the first crosses), then the third
  // swept over 0 to 15 idle apb_clk cycles, so that it meets every cycle of the crossings of
  // the first two: the third value must win.
  task triples();
    for (int n = 0; n < n_triple; n++) begin
      logic   [7:0] v;
      longint       tw;
      longint       lat;
      write_cap(new_value(), 4'hf, 0, tw);
      write_cap(new_value(), 4'hf, 0, tw);
      v = new_value();
      write_cap(v, 4'hf, n % 16, tw);
      wait_cap(v, tw, cfg.bound_ps(cfg.cap_b2b_apb, cfg.cap_b2b_noc), lat);
      if (lat == NEVER) begin
        tb_error(
            $sformatf(
            "third write %0d cycles after two: tgt_lo_cap %h, not %h", n % 16, env.vif.tgt_lo_cap, v
            ));
      end
      env.settle();
      env.align_apb();
    end
  endtask

  task gaps();
    logic   [7:0] v;
    longint       tw;
    longint       lat;
    for (int n = 0; n < n_gap; n++) begin
      v = new_value();
      write_cap(v, 4'hf, $urandom_range(15, 0), tw);
    end
    wait_cap(v, tw, cfg.bound_ps(cfg.cap_b2b_apb, cfg.cap_b2b_noc), lat);
    if (lat == NEVER) begin
      tb_error($sformatf("random gaps: tgt_lo_cap %h, not the last value %h", env.vif.tgt_lo_cap, v
               ));
    end
  endtask

  virtual task body();
    after_reset();
    singles();
    bursts();
    triples();
    gaps();
  endtask
endclass
