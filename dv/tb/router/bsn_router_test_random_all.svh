// random_all: constrained-random traffic on every present input, every VC, random lengths
// (1..MAX_LEN flits) and QoS levels, random injection gaps, while every output withholds
// credits at random (random credit delay and random stalls, changing by phase). The scoreboard
// checks every packet; at the end every credit must be back and a credit probe per output VC
// shows that no credit was lost.
class bsn_router_test_random_all extends bsn_router_test;
  int unsigned pkts_per_input = 1200;
  int unsigned max_len = 9;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  // The next packet of input i (a random unicast packet within cfg).
  virtual function bsn_link_pkt next_pkt(port_e i, bsn_link_pkt_cfg cfg);
    return env.rand_pkt(i, cfg);
  endfunction

  // Phase knobs: 0 free flowing, 1 light backpressure, 2 heavy backpressure.
  function void set_phase(int unsigned ph);
    foreach (env.rcv[o]) begin
      if (env.rcv[o] == null) continue;
      case (ph)
        0: begin
          env.rcv[o].set_delay(0, 0);
          env.rcv[o].set_stall(0, 1);
        end
        1: begin
          env.rcv[o].set_delay(0, $urandom_range(4));
          env.rcv[o].set_stall(5, 10);
        end
        default: begin
          env.rcv[o].set_delay($urandom_range(2), $urandom_range(12, 3));
          env.rcv[o].set_stall(15, 30);
        end
      endcase
    end
    foreach (env.drv[i]) begin
      if (env.drv[i] == null) continue;
      env.drv[i].send_pct = (ph == 0) ? 100 : $urandom_range(100, 40);
    end
  endfunction

  virtual task run();
    bsn_link_pkt_cfg cfg;
    int unsigned     n;
    void'($value$plusargs("pkts=%d", pkts_per_input));
    cfg         = env.new_cfg();
    cfg.len_min = 1;
    cfg.len_max = max_len;
    for (int ph = 0; ph < 6; ph++) begin
      set_phase(ph % 3);
      foreach (env.drv[i]) begin
        if (env.drv[i] == null) continue;
        for (int unsigned k = 0; k < pkts_per_input / 6; k++) begin
          env.drv[i].push(next_pkt(port_e'(i), cfg));
        end
      end
      // Let the phase run with traffic queued, then move on without draining.
      n = 0;
      while (env.queued() > (pkts_per_input / 12) && n < 20000) begin
        env.wait_cycles(10);
        n += 10;
      end
    end
    set_phase(0);
    env.drain(40000);
    env.check_idle_credits();
    for (int o = 0; o < NUM_PORTS; o++) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        int unsigned d[$];
        env.dsts_to(port_e'(i), port_e'(o), d);
        if (d.size() == 0) continue;
        for (int v = 0; v < NUM_VCS; v++) env.credit_probe(port_e'(i), port_e'(o), vc_t'(v));
        break;
      end
    end
    env.check_idle_credits();
  endtask
endclass
