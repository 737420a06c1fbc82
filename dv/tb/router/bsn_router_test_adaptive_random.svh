// adaptive_random: random traffic on every input with adaptive responses that are legal under
// minimal routing (y-to-x turns included), escape responses and requests that are legal under
// XY, while the outputs return credits at different speeds that change by phase (one or two
// slow outputs, the others fast, random stalls, VC 3 credits withheld for a while on one
// output), so that congestion values and credit counts differ between the productive ports.
// Every adaptive head is checked by the selection checker and every cong_value against its
// model; at the end everything is delivered, every credit is back, and the selection must have
// been decided by congestion, by the non-XY port and by escape fallback at least once each
// (+pkts=N packets per input, +seed=N).
class bsn_router_test_adaptive_random extends bsn_router_test;
  int unsigned pkts_per_input = 900;
  int unsigned phases = 9;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  function bsn_link_pkt rand_pkt(port_e i);
    int unsigned d [$];
    int unsigned r;
    r = $urandom_range(99);
    if (r < 60) begin
      for (int unsigned n = 0; n < env.num_nodes(); n++) if (env.legal_min(i, n)) d.push_back(n);
      if (d.size() == 0) return null;
      return env.make_rsp_min(
          i, d[$urandom_range(d.size()-1)], $urandom_range(6, 1), $urandom_range(3)
      );
    end
    env.legal_dsts(i, d);
    if (d.size() == 0) return null;
    return env.make_pkt(
        i,
        d[$urandom_range(
            d.size()-1
        )],
        (r < 80) ? VC_RSP_ESCAPE : vc_t'($urandom_range(
            1
        )),
        $urandom_range(
            6, 1
        ),
        $urandom_range(
            3)
    );
  endfunction

  task set_phase(int unsigned ph);
    int slow;
    int slow2;
    slow  = $urandom_range(NUM_PORTS - 1);
    slow2 = $urandom_range(NUM_PORTS - 1);
    foreach (env.rcv[o]) begin
      if (env.rcv[o] == null) continue;
      env.rcv[o].vc_hold = '0;
      if (o == slow || (ph % 2 == 1 && o == slow2)) begin
        env.rcv[o].set_delay($urandom_range(10, 4), $urandom_range(30, 12));
        env.rcv[o].set_stall(5, 12);
      end else begin
        env.rcv[o].set_delay(0, $urandom_range(2));
        env.rcv[o].set_stall(ph % 3 == 2 ? 4 : 0, 6);
      end
    end
    foreach (env.drv[i]) if (env.drv[i] != null) env.drv[i].send_pct = $urandom_range(100, 50);
  endtask

  virtual task run();
    bsn_link_sel_chk s;
    void'($value$plusargs("pkts=%d", pkts_per_input));
    s = env.sel();
    for (int unsigned ph = 0; ph < phases; ph++) begin
      int unsigned n;
      set_phase(ph);
      foreach (env.drv[i]) begin
        if (env.drv[i] == null) continue;
        for (int unsigned k = 0; k < pkts_per_input / phases; k++) begin
          bsn_link_pkt p;
          p = rand_pkt(port_e'(i));
          if (p != null) env.drv[i].push(p);
        end
      end
      n = 0;
      while (env.queued() > pkts_per_input / 4 && n < 30000) begin
        env.wait_cycles(10);
        n += 10;
        // Now and then one output withholds its VC 3 credits for a while.
        if ($urandom_range(99) < 3) begin
          int o;
          o = $urandom_range(NUM_PORTS - 1);
          if (env.rcv[o] != null) env.rcv[o].vc_hold[VC_RSP_ADAPTIVE] = 1'b1;
        end else if ($urandom_range(99) < 20) begin
          foreach (env.rcv[o]) if (env.rcv[o] != null) env.rcv[o].vc_hold = '0;
        end
      end
    end
    foreach (env.rcv[o]) begin
      if (env.rcv[o] == null) continue;
      env.rcv[o].vc_hold = '0;
      env.rcv[o].set_delay(0, 0);
      env.rcv[o].set_stall(0, 1);
    end
    env.drain(40000);
    env.check_idle_credits();
    s.flush_checks();
    if (s.n_checked < 100)
      tb_error($sformatf("adaptive_random: only %0d heads checked", s.n_checked));
    if (s.n_by_cong == 0) tb_error("adaptive_random: no selection decided by congestion");
    if (s.n_non_xy == 0) tb_error("adaptive_random: no head on a non-XY port");
    if (s.n_fallback == 0) tb_error("adaptive_random: no escape fallback");
  endtask
endclass
