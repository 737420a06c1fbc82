// credit_race: a credit that reaches an output in the same cycle that a tail frees the output VC
// and a new head claims it must be kept. Two inputs send back-to-back packets to one output on
// the same VC (so each new packet claims the VC that the previous tail freed) while the
// receiver returns each credit after a fixed delay; the delay (0..7) and the packet length
// sweep the credit arrival across the tail-to-head handover. After every sweep point a credit
// probe counts that exactly VC_DEPTH flits leave with credits withheld, and a single-VC stream
// measured before and after the sweep must keep its throughput (at least
// min(1, VC_DEPTH / 5) flits per cycle: the credit round trip is at most 5 cycles).
class bsn_router_test_credit_race extends bsn_router_test;
  int unsigned pkts_per_point        = 8;
  longint      handover_with_credit;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  // Flits per cycle of one VC stream from input i to output o (dst d), credits returned at once.
  task stream_rate(port_e i, port_e o, int unsigned d, vc_t v, output real rate);
    bsn_link_pkt last;
    bsn_link_pkt first;
    int unsigned nflits;
    env.rcv[o].set_delay(0, 0);
    nflits = 0;
    for (int k = 0; k < 12; k++) begin
      last = env.make_pkt(i, d, v, 2 * env.vc_depth + 1, 0);
      if (k == 0) first = last;
      nflits += last.nflits();
      env.drv[i].push(last);
    end
    env.drain(5000);
    rate = real'(nflits) / real'(last.arr_tail_cycle - first.arr_cycle + 1);
  endtask

  virtual task run();
    port_e       o;
    port_e       ins   [        $];
    int unsigned dst   [NUM_PORTS];
    real         rate0;
    real         rate1;
    real         need;
    // Output with at least two legal inputs (inputs L first).
    for (int c = NUM_PORTS - 1; c >= 0; c--) begin
      port_e cand[$];
      for (int i = 0; i < NUM_PORTS; i++) begin
        int unsigned d[$];
        // Destinations whose only productive port is c, so that adaptive responses race at c.
        env.dsts_to_vc(port_e'(i), port_e'(c), VC_RSP_ADAPTIVE, d);
        if (d.size() != 0) begin
          cand.push_back(port_e'(i));
          dst[i] = d[0];
        end
      end
      if (cand.size() >= 2) begin
        o   = port_e'(c);
        ins = cand;
        break;
      end
    end
    if (ins.size() < 2) begin
      tb_error("credit_race: no output with two inputs");
      return;
    end
    $display("credit_race: output %s, inputs %s and %s", o.name(), ins[0].name(), ins[1].name());
    need = (env.vc_depth >= 5) ? 1.0 : real'(env.vc_depth) / 5.0;
    stream_rate(ins[0], o, dst[ins[0]], VC_REQ_NORMAL, rate0);
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int unsigned dly = 0; dly <= 7; dly++) begin
        for (int unsigned len = 1; len <= env.vc_depth + 1; len++) begin
          env.rcv[o].set_delay(dly, dly);
          for (int k = 0; k < pkts_per_point; k++) begin
            foreach (ins[j]) begin
              if (j < 2) env.drv[ins[j]].push(env.make_pkt(ins[j], dst[ins[j]], vc_t'(v), len, 0));
            end
          end
          watch_drain(o, vc_t'(v));
          env.rcv[o].set_delay(0, 0);
          env.credit_probe(ins[0], o, vc_t'(v));
        end
      end
    end
    stream_rate(ins[0], o, dst[ins[0]], VC_REQ_NORMAL, rate1);
    env.check_idle_credits();
    $display("credit_race: %0d tail-to-head handovers with a credit arriving in the window",
             handover_with_credit);
    $display(
        "MEASURE single_vc_stream_rate=%0.3f flits/cycle before, %0.3f after (target >= %0.3f)",
        rate0, rate1, need);
    if (rate0 < need || rate1 < need) begin
      tb_error($sformatf(
               "credit_race: single-VC stream rate %0.3f / %0.3f below %0.3f", rate0, rate1, need));
    end
    if (rate1 < rate0 - 0.01) begin
      tb_error($sformatf(
               "credit_race: stream rate fell from %0.3f to %0.3f after the races", rate0, rate1));
    end
    if (handover_with_credit == 0) begin
      tb_error("credit_race: no handover with a credit in the window was produced");
    end
  endtask

  // Drains the sweep point while counting, at output o on VC v, tails followed by the next
  // head within two cycles while a credit of v arrives within two cycles of the tail: the
  // port-level picture of the race. Reads the link values of the cycle that just ended.
  task watch_drain(port_e o, vc_t v);
    longint tail_at;
    longint crd_at;
    longint t0;
    tail_at = -100;
    crd_at  = -100;
    t0      = env.cycle;
    while (env.cycle - t0 < 5000 && (env.queued() != 0 || env.sb.outstanding() != 0)) begin
      bsn_link_port_base pt;
      bit                fv;
      bit                cv;
      link_flit_t        f;
      vc_t               cvc;
      env.wait_cycles(1);
      pt = env.mon[o].port;
      pt.get_flit(fv, f);
      pt.get_credit(cv, cvc);
      if (cv && cvc == v) crd_at = env.cycle;
      if (fv && f.vc == v && flit_is_head(
              f.ftype
          ) && env.cycle - tail_at <= 2 && crd_at - tail_at <= 2 && tail_at - crd_at <= 2) begin
        handover_with_credit++;
      end
      if (fv && f.vc == v && flit_is_tail(f.ftype)) tail_at = env.cycle;
    end
    if (env.queued() != 0 || env.sb.outstanding() != 0) begin
      tb_error($sformatf("credit_race: sweep point not drained after 5000 cycles"));
    end
  endtask
endclass
