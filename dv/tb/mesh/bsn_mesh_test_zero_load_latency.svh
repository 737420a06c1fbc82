// zero_load_latency: one packet at a time through an empty mesh, for every distance H of 1 up
// to the mesh diameter (several source/destination pairs per distance, every VC). Head latency
// from local_in at the source to local_out at the destination must be at most 4 * H + 3 (four
// cycles per hop, three for the last router, whose local port has no link register). Prints the
// per-hop figure (least-squares slope of the worst latency over H) against the 4-cycle target,
// the worst head latency of one router (input link to output link, from the bound flit monitor)
// and the interval from a flit on a router-to-router link to its credit on that link.
// With clock gating on (+pm_idle=<T>), every router is gated before each packet, so the packet
// wakes each of the H + 1 routers on its path: the bound is 4 * H + 3 + WAKE_LAT * (H + 1), with
// WAKE_LAT = 3 (router document, clock-gating section, wake latency); it prints the wake cost per
// router (the worst excess over the ungated bound, divided by H + 1) and the per-hop figure;
// latency is then counted from the cycle in which the NI would have sent the head ungated.
class bsn_mesh_test_zero_load_latency extends bsn_mesh_test;
  localparam int HOP_LAT = 4;
  localparam int LAST_ROUTER_LAT = 3;
  localparam int WAKE_LAT = 3;
  int unsigned pairs_per_dist = 6;

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    int unsigned     max_h;
    longint          lat_of   [int unsigned];
    real             sx;
    real             sy;
    real             sxx;
    real             sxy;
    real             n;
    real             slope;
    bsn_link_hop_chk hc;
    bit              gating;
    real             wake_max;
    gating   = (env.pm.idle_time != 0);
    wake_max = 0.0;
    hc       = bsn_link_hop_chk::get();
    hc.clear_stats();
    max_h = (env.mesh_x - 1) + (env.mesh_y - 1);
    env.set_rcv_delay(0, 0);
    for (int unsigned h = 1; h <= max_h; h++) begin
      int unsigned src[$];
      int unsigned dst[$];
      lat_of[h] = -1;
      for (int unsigned s = 0; s < env.num_nodes(); s++) begin
        for (int unsigned d = 0; d < env.num_nodes(); d++) begin
          if (env.hops(s, d) == h) begin
            src.push_back(s);
            dst.push_back(d);
          end
        end
      end
      for (int unsigned k = 0; k < pairs_per_dist && src.size() != 0; k++) begin
        int unsigned j;
        j = $urandom_range(src.size() - 1);
        for (int v = 0; v < NUM_VCS; v++) begin
          bsn_link_pkt p;
          longint      lat;
          longint      bound;
          longint      t_send;
          p = env.make_pkt(src[j], dst[j], vc_t'(v), (v % 2 == 0) ? 1 : 3, $urandom_range(3));
          if (gating) begin
            bit ok;
            pm_wait_all_asleep(1000, ok);
            if (!ok) tb_error("zero_load_latency: not every router gated before a packet");
          end
          // The cycle in which the head would leave the NI with every router awake: the
          // driver's next tick. Gated, the head leaves once its NI has woken the first router.
          t_send = env.cycle + 1;
          env.drv[src[j]].push(p);
          env.drain(500);
          env.wait_cycles(8);
          lat   = p.arr_cycle - (gating ? t_send : p.inj_cycle);
          bound = longint'(HOP_LAT * h + LAST_ROUTER_LAT + (gating ? WAKE_LAT * (h + 1) : 0));
          if (lat > lat_of[h]) lat_of[h] = lat;
          if (gating && real'(lat - longint'(HOP_LAT * h + LAST_ROUTER_LAT)) / real'(h + 1) >
              wake_max)
            wake_max = real'(lat - longint'(HOP_LAT * h + LAST_ROUTER_LAT)) / real'(h + 1);
          if (lat > bound) begin
            tb_error($sformatf(
                     "zero_load_latency: %s over %0d hops: head latency %0d, at most %0d",
                     p.sprint(),
                     h,
                     lat,
                     bound
                     ));
          end
        end
      end
    end
    sx  = 0.0;
    sy  = 0.0;
    sxx = 0.0;
    sxy = 0.0;
    n   = 0.0;
    foreach (lat_of[h]) begin
      $display("zero_load_latency: %0d hops: worst head latency %0d cycles (spec %0d)", h,
               lat_of[h], HOP_LAT * h + LAST_ROUTER_LAT);
      sx += real'(h);
      sy += real'(lat_of[h]);
      sxx += real'(h) * real'(h);
      sxy += real'(h) * real'(lat_of[h]);
      n += 1.0;
    end
    if (n >= 2.0) slope = (n * sxy - sx * sy) / (n * sxx - sx * sx);
    else slope = sy - real'(LAST_ROUTER_LAT);
    if (gating) begin
      real share;
      $display(
          "MEASURE zero_load_head_latency_per_hop_gated=%0.2f cycles (every router gated, T=%0d)",
          slope, env.pm.idle_time);
      $display("MEASURE wake_cost_per_router=%0.2f cycles (worst; specified %0d)", wake_max,
               WAKE_LAT);
      if (wake_max > real'(WAKE_LAT) + 0.001) begin
        tb_error($sformatf(
                 "zero_load_latency: wake cost %0.2f cycles per router, specified %0d",
                 wake_max,
                 WAKE_LAT
                 ));
      end
      pm_check_counts("zero_load_latency", share);
    end else begin
      $display("MEASURE zero_load_head_latency_per_hop=%0.2f cycles (target <= %0d)", slope,
               HOP_LAT);
    end
    $display("MEASURE router_head_latency_max=%0d cycles (zero load, per router)", hc.hop_lat_max);
    $display("MEASURE link_flit_to_credit=%0d..%0d cycles (zero load, router-to-router links)",
             hc.crd_int_min, hc.crd_int_max);
    if (!gating && slope > real'(HOP_LAT) + 0.001) begin
      tb_error($sformatf(
               "zero_load_latency: %0.2f cycles per hop, target at most %0d", slope, HOP_LAT));
    end
    env.check_idle_credits();
  endtask
endclass
