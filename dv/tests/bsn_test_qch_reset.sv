// qch_reset: the Q-Channel through a reset. With QREQn high, every domain is reset while traffic
// runs; in reset the device must drive QACCEPTn and QDENY low (AMBA Low Power Interface
// specification, Q-Channel device reset; the monitor checks from the fifth reset cycle), and
// after reset it must reach Q_RUN through Q_EXIT (QACCEPTn rising with QREQn high). A request
// after the reset is accepted, and traffic runs after its exit; the model checks all traffic.
class bsn_test_qch_reset extends bsn_test_pm_base;
  function new(bsn_top_env env);
    super.new("qch_reset", env, 30);
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs  [$];
    qch_result_e        r;
    int unsigned        exits;
    bit                 done;
    if (!have_qch()) return;
    measure_period();
    env.qch.mon.check_reset = 1'b1;
    all_traffic(txns, seqs);
    fork
      begin
        run_seqs(seqs);
        done = 1'b1;
      end
    join_none
    noc_cycles(800);
    foreach (seqs[i]) seqs[i].stop = 1'b1;
    noc_cycles(1);
    exits = env.qch.mon.n_exit;
    env.reset_all();
    while (!done) noc_cycles(1);
    noc_cycles(50);
    if (env.qch.mon.state != Q_RUN)
      bsn_tb_log::error(name, $sformatf("Q-Channel in %s after the reset", env.qch.mon.state.name()
                        ));
    if (env.qch.mon.n_exit == exits)
      bsn_tb_log::error(name,
                        "the device left reset without passing Q_EXIT (QACCEPTn high in reset)");
    set_q_bound(0);
    q_request(r);
    if (r != QCH_ACCEPTED)
      bsn_tb_log::error(name, $sformatf("request after the reset: %s, expected accepted", r.name()
                        ));
    noc_cycles(100);
    q_exit();
    all_traffic(txns / 2 + 1, seqs);
    run_seqs(seqs);
  endtask
endclass
