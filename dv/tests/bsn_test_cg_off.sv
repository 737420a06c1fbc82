// cg_off: gating off is the first release's behaviour. The idle time reads zero out of reset;
// with it zero (out of reset, and written zero) random traffic and a long idle window leave every
// gated-cycle counter unchanged, and the zero-load read latency of every initiator is the same
// before and after the write of zero (exactly at a synchronous port, within two cycles at an
// asynchronous one).
class bsn_test_cg_off extends bsn_test_pm_base;
  localparam int unsigned WINDOW = 2000;

  function new(bsn_top_env env);
    super.new("cg_off", env, 40);
  endfunction

  task zero_load(output longint lat[]);
    lat = new[cfg.num_ini];
    foreach (lat[i]) begin
      bsn_top_traffic_seq s = env.traffic(i, 0);
      bsn_axi_txn         t;
      bit                 ok;
      t = s.directed(
          AXI_RD,
          env.model.own_page(
              i, 0
          ),
          8'd0,
          3'(bsn_axi_txn::clog2_bytes(
              cfg.ini_bus_bytes(i)
          )),
          1'b0,
          8'd0
      );
      env.wait_idle(100000, 0);
      noc_cycles(500);
      s.place(t, ok, 1'b1);
      if (ok) s.send_one(t);
      env.wait_idle(100000, 0);
      lat[i] = t.t_first - t.t_addr;
    end
  endtask

  virtual task body();
    bsn_top_traffic_seq seqs[ $];
    longint unsigned    c0  [];
    longint unsigned    c1  [];
    longint             l0  [];
    longint             l1  [];
    int unsigned        rd;
    measure_period();
    read_idle(rd);
    if (rd != 0) bsn_tb_log::error(name, $sformatf("PM_IDLE reads %0d out of reset", rd));
    env.set_all_timing_zero_wait();
    zero_load(l0);
    read_gated_all(c0);
    all_traffic(txns, seqs);
    foreach (seqs[i]) seqs[i].gap_max = 100;
    run_seqs(seqs);
    env.wait_idle();
    noc_cycles(WINDOW);
    set_idle(0);
    noc_cycles(WINDOW);
    read_gated_all(c1);
    foreach (c1[r])
      if (c1[r] != c0[r])
        bsn_tb_log::error(name, $sformatf(
                          "router %0d counted %0d gated cycles with gating off", r, c1[r] - c0[r]));
    zero_load(l1);
    foreach (l1[i]) begin
      $display("MEASURE cg_off initiator %0d zero-load read %0d cycles (out of reset %0d)", i,
               l1[i] / period, l0[i] / period);
      // A synchronous port's latency is exact; an asynchronous one's varies with the phase of
      // its clock by up to two noc_clk cycles.
      if (cfg.ini_sync(
              i
          ) ? (l1[i] != l0[i]) : (l1[i] > l0[i] + 2 * period || l0[i] > l1[i] + 2 * period))
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: zero-load read %0d cycles with idle 0, %0d out of reset",
                          i,
                          l1[i] / period,
                          l0[i] / period
                          ));
    end
  endtask
endclass
