// qch_deny: a quiescence request denied because an agent request waits past the programmed
// bound. The subordinate answers slowly (so the drain takes far longer than the bound) while
// every initiator keeps requests waiting; with a short bound the request must be denied, and
// no earlier than the bound after QREQn fell; on Q_CONTINUE the NIs take requests again and all
// traffic completes. A second request with no deny bound on an idle fabric is accepted,
// and after its exit traffic runs again.
class bsn_test_qch_deny extends bsn_test_pm_base;
  localparam int unsigned BOUND = 64;  // noc_clk cycles

  function new(bsn_top_env env);
    super.new("qch_deny", env, 40);
  endfunction

  virtual function void configure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min = 300;
      env.tgt[t].knobs.lat_max = 400;
    end
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs   [$];
    bit                 done;
    qch_result_e        r;
    longint unsigned    c_req;
    longint unsigned    c_deny;
    int unsigned        n0;
    if (!have_qch()) return;
    measure_period();
    set_q_bound(BOUND);
    all_traffic(txns, seqs);
    foreach (seqs[i]) seqs[i].gap_max = 0;
    fork
      begin
        run_seqs(seqs);
        done = 1'b1;
      end
    join_none
    noc_cycles(600);
    q_request(r);
    c_req  = env.qch.mon.t_enter.exists(Q_REQUEST) ? env.qch.mon.t_enter[Q_REQUEST] : 0;
    c_deny = env.qch.mon.t_enter.exists(Q_DENIED) ? env.qch.mon.t_enter[Q_DENIED] : 0;
    if (r != QCH_DENIED)
      bsn_tb_log::error(name, $sformatf(
                        "request with requests waiting past %0d cycles: %s", BOUND, r.name()));
    else if (c_deny < c_req + BOUND)
      bsn_tb_log::error(
          name, $sformatf(
          "denied %0d cycles after the request, before the bound %0d", c_deny - c_req, BOUND));
    else
      $display(
          "MEASURE qch_deny denied %0d noc_clk cycles after QREQn fell (bound %0d)",
          c_deny - c_req,
          BOUND
      );
    n0 = env.sb.n_rd + env.sb.n_wr;
    begin
      bit          [31:0] st;
      bit          [31:0] irq;
      bit                 e;
      int unsigned        polls = 0;
      // The status is a snapshot that reaches apb_clk some cycles after the denial.
      do begin
        read_q_status(st);
        polls++;
      end while (q_state(
          st
      ) != 3 && polls < 20);
      env.apb.read(bsn_regs_pkg::REG_IRQ_STATUS, irq, e);
      if (q_state(
              st
          ) != 3 || st[bsn_regs_pkg::QCH_STATUS_DENIES_LSB+:8] != 8'd1 ||
              !irq[bsn_regs_pkg::IRQ_STATUS_QDENIED_LSB])
        bsn_tb_log::error(name, $sformatf(
                          {
                            "after the denial: QCH_STATUS %08h (DENIED, one denial expected), ",
                            "IRQ_STATUS %08h"
                          },
                          st,
                          irq
                          ));
    end
    q_exit();
    while (!done) noc_cycles(1);
    if (env.sb.n_rd + env.sb.n_wr == n0) bsn_tb_log::error(name, "no traffic after the denial");
    env.wait_idle();
    // An idle fabric with no deny bound accepts, and runs traffic after the exit.
    set_q_bound(0);
    q_request(r);
    if (r != QCH_ACCEPTED)
      bsn_tb_log::error(name, $sformatf("request on an idle fabric: %s, expected accepted", r.name()
                        ));
    noc_cycles(100);
    q_exit();
    all_traffic(4, seqs);
    run_seqs(seqs);
  endtask
endclass
