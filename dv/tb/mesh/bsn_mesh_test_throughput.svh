// throughput: uniform random traffic of five-flit packets at saturation. Every node keeps a
// source queue of at least QUEUE_MIN packets (uniformly random other destination, the virtual
// network at random per packet, the VC at random within it), the NI receivers return credits at
// once. After WARMUP cycles the flits delivered at all local outputs over WINDOW cycles give the
// accepted throughput per node and cycle; the target is at least 0.45. Then generation stops and
// everything must drain and check. With clock gating on (+pm_idle=<T>) the target is the same;
// it prints the share of router cycles gated in the window and checks every router's gated-cycle
// counter against the bench's count after the drain. As byp_throughput (byp_node set by the
// bench, +byp_node=<n> to choose another) the map with router byp_node failed is applied before
// the traffic (node bypass: requests on VC 0, responses on VC 2, routes R(C, D, M), the
// bypassed NI's traffic through its bypass neighbour); the accepted throughput is printed as its
// own MEASURE line beside the fault-free target, which the specification does not state for a
// failed router, so it is reported, not judged.
class bsn_mesh_test_throughput extends bsn_mesh_test;
  localparam real TARGET = 0.45;
  int unsigned warmup      = 1000;
  int unsigned window      = 4000;
  int unsigned queue_min   = 6;
  bit          generating;
  int          byp_node    = -1;  // router failed during the run (byp_throughput), -1: none

  function new(bsn_mesh_env env);
    super.new(env);
  endfunction

  virtual task run();
    bsn_link_pkt_cfg cfg;
    longint unsigned f0;
    longint unsigned f1;
    real             thr;
    longint unsigned g0;
    longint unsigned e0;
    real             share;
    bit              byp;
    void'($value$plusargs("window=%d", window));
    if (byp_node >= 0) void'($value$plusargs("byp_node=%d", byp_node));
    byp = byp_node >= 0;
    if (byp) begin
      env.apply_map(64'(1) << byp_node);
      env.wait_cycles(4);
    end
    cfg         = env.new_cfg();
    cfg.len_min = 5;
    cfg.len_max = 5;
    env.set_rcv_delay(0, 0);
    foreach (env.drv[s]) env.drv[s].send_pct = 100;
    generating = 1'b1;
    fork
      while (generating) begin
        for (int unsigned s = 0; s < env.num_nodes(); s++) begin
          while (env.drv[s].queued() < queue_min) env.drv[s].push(env.rand_pkt(s, cfg));
        end
        env.wait_cycles(1);
      end
    join_none
    env.wait_cycles(warmup);
    g0 = env.pm.gated_total();
    e0 = env.pm.clk_edges;
    f0 = 0;
    foreach (env.mon[d]) f0 += env.mon[d].flits;
    env.wait_cycles(window);
    f1 = 0;
    foreach (env.mon[d]) f1 += env.mon[d].flits;
    generating = 1'b0;
    thr = real'(f1 - f0) / real'(window) / real'(env.num_nodes());
    share = real'(env.pm.gated_total() - g0) / real'((env.pm.clk_edges - e0) * env.num_nodes());
    $display("throughput: %0d flits delivered in %0d cycles by %0d nodes", f1 - f0, window,
             env.num_nodes());
    if (byp) begin
      $display({"MEASURE uniform_throughput_byp=%0.3f flits/node/cycle (router %0d failed; the ",
                "specification states no target with a failed router, fault-free target >= %0.2f)"
                 }, thr, byp_node, TARGET);
    end else if (env.pm.idle_time != 0) begin
      $display(
          "MEASURE uniform_throughput_gated=%0.3f flits/node/cycle (target >= %0.2f, T=%0d, %s)",
          thr, TARGET, env.pm.idle_time, $sformatf("%0.3f of router cycles gated", share));
    end else begin
      $display("MEASURE uniform_throughput=%0.3f flits/node/cycle (target >= %0.2f)", thr, TARGET);
    end
    if (!byp && thr < TARGET) begin
      tb_error($sformatf("throughput: %0.3f flits/node/cycle below the target %0.2f", thr, TARGET));
    end
    env.wait_cycles(2);
    env.drain(40000);
    env.check_idle_credits();
    if (env.pm.idle_time != 0) pm_check_counts("throughput", share);
  endtask
endclass
