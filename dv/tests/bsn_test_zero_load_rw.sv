// zero_load_rw: one transaction at a time through an idle fabric: from every initiator to every
// target a write and then a read of the same bytes, with zero-wait timing everywhere; each
// waits for the previous one to complete. Prints the mean read latency per initiator.
class bsn_test_zero_load_rw extends bsn_top_test;
  function new(bsn_top_env env);
    super.new("zero_load_rw", env, 2);
  endfunction

  virtual function void configure();
    env.set_all_timing_zero_wait();
  endfunction

  virtual task body();
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_top_traffic_seq s = env.traffic(i, 1);
      for (int unsigned t = 0; t < cfg.num_tgt; t++) begin
        for (int unsigned k = 0; k < txns; k++) begin
          bsn_axi_txn w = s.make(AXI_WR);
          bsn_axi_txn r = new();
          bit         ok;
          s.tgts = '{int'(t)};
          s.place(w, ok);
          s.send_one(w);
          env.wait_idle(400000, 5);
          r.copy_req(w);
          r.dir = AXI_RD;
          r.ini = int'(i);
          s.place(r, ok, 1'b1);
          s.send_one(r);
          env.wait_idle(400000, 5);
        end
      end
    end
  endtask

  virtual function void check();
    for (int unsigned i = 0; i < cfg.num_ini; i++)
    if (env.sb.rd_lat_n[i] != 0)
      bsn_tb_log::info(name, $sformatf(
                       "initiator %0d: mean read latency %0d ps, max %0d ps",
                       i,
                       env.sb.rd_lat_sum[i] / env.sb.rd_lat_n[i],
                       env.sb.rd_lat_max[i]
                       ));
  endfunction
endclass
