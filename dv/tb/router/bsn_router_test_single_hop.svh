// single_hop: every legal input/output pair of the router, every VC, one packet at a time at
// zero load. Checks the head latency from the input link to the output link (at most
// ROUTER_LAT cycles: buffer write, allocation, switch traversal into the output register), that
// a packet within the credits of one VC streams at one flit per cycle, that every credit
// returns to the input, and measures the input-link interval from a flit to its credit (the
// router specification gives 2 cycles at zero load). Then, per pair and VC, two packets back to
// back on one VC within its credits: the second head, queued behind the first tail in the same
// VC buffer, must leave at most HANDOVER_GAP cycles after that tail (router specification: the
// tail frees its output VC at the end of its switch-traversal cycle, and the queued head
// requests VC allocation in its first cycle at the front of the buffer, the next one).
class bsn_router_test_single_hop extends bsn_router_test;
  localparam int ROUTER_LAT = 3;
  localparam int CREDIT_LAT = 2;
  localparam int HANDOVER_GAP = 2;

  function new(bsn_router_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned d       [$];
    longint      lat_min;
    longint      lat_max;
    int unsigned pairs;
    lat_min = -1;
    lat_max = -1;
    pairs   = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        env.dsts_to(port_e'(i), port_e'(o), d);
        if (d.size() == 0) continue;
        pairs++;
        for (int v = 0; v < NUM_VCS; v++) begin
          foreach (d[k]) begin
            int unsigned lens[$];
            lens = '{1};
            if (env.vc_depth > 1) lens.push_back(env.vc_depth);
            foreach (lens[m]) begin
              bsn_link_pkt p;
              longint      lat;
              int unsigned len;
              len = lens[m];
              p   = env.make_pkt(port_e'(i), d[k], vc_t'(v), len, $urandom_range(3));
              env.drv[i].push(p);
              env.drain(200);
              env.wait_cycles(4);
              if (!p.delivered) continue;
              lat = p.arr_cycle - p.inj_cycle;
              if (lat_min < 0 || lat < lat_min) lat_min = lat;
              if (lat > lat_max) lat_max = lat;
              if (lat > ROUTER_LAT) begin
                tb_error($sformatf(
                         "single_hop %s->%s VC %0d: head latency %0d, at most %0d",
                         port_name(
                             i
                         ),
                         port_name(
                             o
                         ),
                         v,
                         lat,
                         ROUTER_LAT
                         ));
              end
              if (p.arr_tail_cycle - p.arr_cycle != longint'(len) - 1) begin
                tb_error($sformatf(
                         "single_hop %s->%s VC %0d: %0d-flit packet took %0d cycles",
                         port_name(
                             i
                         ),
                         port_name(
                             o
                         ),
                         v,
                         len,
                         p.arr_tail_cycle - p.arr_cycle + 1
                         ));
              end
            end
            if (k >= 1) break;  // two destinations per pair and VC
          end
        end
      end
    end
    env.check_idle_credits();
    $display("single_hop: %0d input/output pairs, head latency %0d..%0d cycles", pairs, lat_min,
             lat_max);
    $display("MEASURE router_head_latency=%0d cycles (target <= %0d)", lat_max, ROUTER_LAT);
    begin
      longint cmin;
      longint cmax;
      cmin = -1;
      cmax = -1;
      foreach (env.drv[i]) begin
        if (env.drv[i] == null) continue;
        if (cmin < 0 || env.drv[i].crd_int_min < cmin) cmin = env.drv[i].crd_int_min;
        if (env.drv[i].crd_int_max > cmax) cmax = env.drv[i].crd_int_max;
      end
      $display("MEASURE router_input_flit_to_credit=%0d..%0d cycles", cmin, cmax);
      if (cmax > CREDIT_LAT) begin
        tb_error(
            $sformatf(
            "single_hop: input flit-to-credit interval %0d cycles, at most %0d", cmax, CREDIT_LAT));
      end
    end
    back_to_back();
    env.check_idle_credits();
  endtask
  // Two packets back to back on one VC, each half the VC's credits (at least one flit).
  task back_to_back();
    int unsigned d    [$];
    int unsigned len;
    int unsigned gaps;
    len  = (env.vc_depth >= 2) ? env.vc_depth / 2 : 1;
    gaps = 0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int o = 0; o < NUM_PORTS; o++) begin
        env.dsts_to(port_e'(i), port_e'(o), d);
        if (d.size() == 0) continue;
        for (int v = 0; v < NUM_VCS; v++) begin
          bsn_link_pkt a;
          bsn_link_pkt b;
          a = env.make_pkt(port_e'(i), d[0], vc_t'(v), len, 0);
          b = env.make_pkt(port_e'(i), d[d.size()-1], vc_t'(v), len, 0);
          env.drv[i].push(a);
          env.drv[i].push(b);
          env.drain(200);
          env.wait_cycles(4);
          if (!a.delivered || !b.delivered) continue;
          if (b.arr_cycle - a.arr_tail_cycle > HANDOVER_GAP) begin
            gaps++;
            tb_error($sformatf(
                     "single_hop %s->%s VC %0d: second head %0d cycles after %s %0d",
                     port_name(
                         i
                     ),
                     port_name(
                         o
                     ),
                     v,
                     b.arr_cycle - a.arr_tail_cycle,
                     "the first tail (back to back), at most",
                     HANDOVER_GAP
                     ));
          end
        end
      end
    end
    $display("single_hop: back-to-back packets on one VC, %0d handovers above %0d cycles", gaps,
             HANDOVER_GAP);
  endtask
endclass
