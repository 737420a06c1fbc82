// bsn_qos_tb_test_saturation: the byte counters saturate at 2**32 - 1 and set their flags, the
// stall counters' flags stay clear, and a clear sets counters and flags to zero. To reach 2**32
// bytes in about a million requests of 256 beats of the port width, the subordinate answers each
// read with one beat and the manager sends each write's data as one beat with WLAST (the
// regulator counts AxLEN and AxSIZE and ends a transaction at RLAST or B, not at beat counts).
// The stall counters cannot reach 2**32 cycles in a simulation run: not covered here.
class bsn_qos_tb_test_saturation extends bsn_qos_tb_test;
  function new(bsn_qos_tb_env env);
    super.new(env, "saturation");
  endfunction

  virtual function void configure();
    env.sub.short_r   = 1'b1;
    env.sub.short_w   = 1'b1;
    env.sub.rdy_pct   = 100;
    env.sub.lat_max   = 0;
    env.sub.gap_pct   = 0;
    env.mgr.rdy_pct   = 100;
    env.mgr.gap_pct   = 0;
    env.mgr.w_gap_pct = 0;
  endfunction

  task body();
    longint n;
    env.size_min = env.max_size;
    // Bytes per request: 256 beats of the port.
    n            = (CNT_MAX / (256 * env.bus_bytes)) + 4;
    env.len_min  = 255;
    env.len_max  = 255;
    env.feed(n, n, 8);
    env.quiesce();
    env.check_counters("saturated");
    if (env.drv.snap.cnt.rd_bytes != 32'hffff_ffff || env.drv.snap.sat[1:0] != 2'b11)
      tb_error($sformatf(
               "byte counters %h %h, flags %b: expected saturated",
               env.drv.snap.cnt.rd_bytes,
               env.drv.snap.cnt.wr_bytes,
               env.drv.snap.sat
               ));
    measure($sformatf(
            "after %0d reads and writes of %0d bytes: rd_bytes %h wr_bytes %h sat %b",
            env.model.adm_n[0],
            256 * env.bus_bytes,
            env.drv.snap.cnt.rd_bytes,
            env.drv.snap.cnt.wr_bytes,
            env.drv.snap.sat
            ));
    env.model.clear_begin();
    env.drv.clear_wait();
    env.model.clear_end();
    env.check_counters("cleared");
    if (env.drv.snap.cnt != '0 || env.drv.snap.sat != '0)
      tb_error("counters or flags not zero after the clear");
  endtask
endclass
