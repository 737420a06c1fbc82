// bsn_qos_tb_test_full_rate: one admission per agent cycle under an enabled bucket. The manager
// offers single-beat requests of the port's width back to back on AR and AW (W beats follow at
// one per cycle), the subordinate takes every request at once, and each direction's bucket
// allows the full rate: rate = the port's bytes per cycle, depth at least twice a request. By
// the specification (K(t+1) = min(K(t) + rate, depth) - a(t), admission when K(t) covers the
// request) the tokens then cover every request in its own cycle, whether the bucket is full or
// not, so over a window of n agent cycles each direction admits n requests, each with no wait.
// Cases: depth twice the request (the least that admits every cycle at this rate: K stays at
// one request), depth four requests, and a rate of two requests per cycle with a deep bucket
// (the clamp taken every cycle, the bucket never settled full).
class bsn_qos_tb_test_full_rate extends bsn_qos_tb_test;
  int unsigned window = 400;

  function new(bsn_qos_tb_env env);
    super.new(env, "full_rate");
  endfunction

  virtual function void configure();
    env.sub.rdy_pct   = 100;
    env.sub.lat_min   = 0;
    env.sub.lat_max   = 0;
    env.sub.gap_pct   = 0;
    env.mgr.rdy_pct   = 100;
    env.mgr.gap_pct   = 0;
    env.mgr.w_gap_pct = 0;
  endfunction

  task run_case(string what, bit [15:0] rate, int unsigned depth);
    qos_cfg_t    s;
    longint      c0;
    longint      c1;
    longint      n0   [2];
    longint      b0   [2];
    longint      n;
    longint      got  [2];
    longint      bytes[2];
    real         hi;
    int unsigned req;
    req = env.bus_bytes;
    s = env.set_of(env.dir_set(1, rate, 16'(depth), 0, 0, 0),
                   env.dir_set(1, rate, 16'(depth), 0, 0, 0));
    env.drv.commit_wait(s);
    env.model.wait_max[0] = 0;
    env.model.wait_max[1] = 0;
    // Single beats of the full port width; enough that neither queue runs dry in the window.
    env.len_max           = 0;
    env.len_min           = 0;
    env.size_min          = env.max_size;
    env.gen(1'b0, window + 200);
    env.gen(1'b1, window + 200);
    env.wait_agent(50);
    c0 = env.model.cyc;
    for (int d = 0; d < 2; d++) begin
      n0[d] = env.model.adm_n[d];
      b0[d] = env.model.bytes_tot[d];
    end
    env.wait_agent(window);
    c1 = env.model.cyc;
    n  = c1 - c0;
    for (int d = 0; d < 2; d++) begin
      got[d]   = env.model.adm_n[d] - n0[d];
      bytes[d] = env.model.bytes_tot[d] - b0[d];
    end
    if (env.mgr.pending_rd() == 0 || env.mgr.pending_wr() == 0)
      tb_error($sformatf("%s: the manager ran out of requests inside the window", what));
    for (int d = 0; d < 2; d++) begin
      measure($sformatf(
              "%s: %s admissions %0d in %0d agent cycles (%0.3f per cycle), %0d bytes",
              what,
              bsn_qos_tb_model::dname(
                  d
              ),
              got[d],
              n,
              real'(got[d]) / real'(n),
              bytes[d]
              ));
      if (got[d] != n)
        tb_error($sformatf(
                 "%s: %s: %0d admissions in %0d cycles, expected one per cycle",
                 what,
                 bsn_qos_tb_model::dname(
                     d
                 ),
                 got[d],
                 n
                 ));
      // The specification's bound over the window (no request exceeds the depth).
      hi = real'(depth) + real'(rate) / 256.0 * real'(n);
      if (real'(bytes[d]) > hi)
        tb_error(
            $sformatf(
            "%s: %0d bytes in %0d cycles, above depth + rate * T = %0.1f", what, bytes[d], n, hi));
      if (env.model.wait_max[d] != 0)
        tb_error($sformatf(
                 "%s: a %s request waited %0d cycles with the tokens covering it",
                 what,
                 bsn_qos_tb_model::dname(
                     d
                 ),
                 env.model.wait_max[d]
                 ));
    end
    env.quiesce();
  endtask

  task body();
    bit [15:0] rate;
    rate = 16'(env.bus_bytes << 8);  // one request per cycle, 8.8 fixed point
    run_case("depth two requests", rate, 2 * env.bus_bytes);
    run_case("depth four requests", rate, 4 * env.bus_bytes);
    run_case("rate two requests per cycle, depth 64 requests", 16'(2 * env.bus_bytes << 8),
             64 * env.bus_bytes);
  endtask
endclass
