// qch_active: QACTIVE and the quiesce status while quiesced. On an idle fabric a request is
// accepted; QACTIVE stays low and Q_STATUS shows the fabric quiesced with no request pending.
// Then each initiator in turn presents one read (and then one write) while Q_STOPPED: the NI
// holds it (at a port without an adapter AxREADY stays low; behind an adapter the request may
// enter the adapter but gets no response), QACTIVE rises within QACTIVE_MAX cycles and
// QCH_STATUS shows QUIESCED with QACTIVE set; on the exit the request is taken and completes
// (model checked), QACTIVE falls and QCH_STATUS shows RUN.
class bsn_test_qch_active extends bsn_test_pm_base;
  localparam int unsigned QACTIVE_MAX = 64;  // noc_clk cycles, agent clock crossing included
  localparam int unsigned HOLD = 200;

  function new(bsn_top_env env);
    super.new("qch_active", env, 1);
  endfunction

  task check_status(bit quiesced, bit pending, string when);
    bit [31:0] st;
    read_q_status(st);
    if (q_state(st) != (quiesced ? 2 : 0) || st[bsn_regs_pkg::QCH_STATUS_QACTIVE_LSB] != pending)
      bsn_tb_log::error(
          name, $sformatf(
          "%s: Q_STATUS %08h, expected quiesced %0d pending %0d", when, st, quiesced, pending));
  endtask

  virtual task body();
    qch_result_e r;
    if (!have_qch()) return;
    measure_period();
    set_q_bound(0);
    check_status(1'b0, 1'b0, "running");
    for (int unsigned i = 0; i < cfg.num_ini; i++)
      for (int d = 0; d < 2; d++) begin
        bsn_top_traffic_seq s = env.traffic(i, 0);
        bsn_axi_txn         t;
        bit                 ok;
        int unsigned        n = 0;
        env.wait_idle(100000, 20);
        q_request(r);
        if (r != QCH_ACCEPTED) begin
          bsn_tb_log::error(name, $sformatf(
                            "initiator %0d: request on an idle fabric %s", i, r.name()));
          if (r == QCH_DENIED) q_exit();
          continue;
        end
        for (int unsigned c = 0; c < HOLD; c++) begin
          if (env.qch.mon.vif.qactive !== 1'b0 && c >= 8) begin
            bsn_tb_log::error(name, $sformatf(
                              "initiator %0d: QACTIVE high while quiesced, nothing pending", i));
            break;
          end
          noc_cycles(1);
        end
        check_status(1'b1, 1'b0, "quiesced, nothing pending");
        t = s.directed(
            d == 0 ? AXI_RD : AXI_WR,
            env.model.own_page(
                i, 0
            ),
            8'd0,
            3'(bsn_axi_txn::clog2_bytes(
                cfg.ini_bus_bytes(i)
            )),
            1'b0,
            8'd1
        );
        s.place(t, ok, 1'b1);
        if (!ok) continue;
        s.send_one(t);
        while (env.qch.mon.vif.qactive !== 1'b1 && n < QACTIVE_MAX) begin
          noc_cycles(1);
          n++;
        end
        if (env.qch.mon.vif.qactive !== 1'b1)
          bsn_tb_log::error(name, $sformatf(
                            "initiator %0d: QACTIVE low %0d cycles after a %s was presented",
                            i,
                            QACTIVE_MAX,
                            d == 0 ? "read" : "write"
                            ));
        else
          $display("MEASURE qch_active initiator %0d QACTIVE %0d cycles after the request", i, n);
        noc_cycles(HOLD);
        if (env.qwatch.direct[i] && t.t_addr != 0)
          bsn_tb_log::error(name, $sformatf("initiator %0d: request accepted while quiesced", i));
        if (t.t_done != 0)
          bsn_tb_log::error(name, $sformatf("initiator %0d: request completed while quiesced", i));
        check_status(1'b1, 1'b1, "quiesced, request pending");
        q_exit();
        s.wait_done(t);
        noc_cycles(50);
        if (env.qch.mon.vif.qactive !== 1'b0)
          bsn_tb_log::error(name, $sformatf(
                            "initiator %0d: QACTIVE high after the exit and drain", i));
        check_status(1'b0, 1'b0, "running after the exit");
      end
  endtask
endclass
