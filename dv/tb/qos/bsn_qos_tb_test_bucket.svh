// bsn_qos_tb_test_bucket: token-bucket arithmetic over long runs. For several rates (integer and
// fractional, as fractions of the port's bytes per cycle) and depths, with more offered than the
// rate (full-width beats) and random backpressure: every admission is checked against the
// model's token bound, and over each measured interval of T cycles the bytes of the address
// handshakes on dn stay within the specification's bound depth + rate * T + max(0, B - depth),
// B the largest request handshaken in the interval, and at or above 90 percent of rate * T.
class bsn_qos_tb_test_bucket extends bsn_qos_tb_test;
  int unsigned cycles = 20000;

  function new(bsn_qos_tb_env env);
    super.new(env, "bucket");
  endfunction

  task run_case(real rd_frac, int unsigned rd_depth, real wr_frac, int unsigned wr_depth,
                int unsigned lmax);
    qos_cfg_t           s;
    bit          [15:0] rr;
    bit          [15:0] wr;
    longint             b0   [2];
    longint             b1   [2];
    longint             t0;
    real                rate [2];
    int unsigned        depth[2];
    real                avg;
    longint             n;
    rr = env.rate_of(rd_frac * env.bus_bytes);
    wr = env.rate_of(wr_frac * env.bus_bytes);
    s = env.set_of(env.dir_set(1, rr, 16'(rd_depth), 0, 0, 0),
                   env.dir_set(1, wr, 16'(wr_depth), 0, 0, 0));
    rate[0] = real'(rr) / 256.0;
    rate[1] = real'(wr) / 256.0;
    depth[0] = rd_depth;
    depth[1] = wr_depth;
    env.len_max = lmax;
    env.size_min = env.max_size;
    env.drv.commit_wait(s);
    // Offered: 1.5 times what the rate admits over the run, kept topped up.
    avg = (real'(lmax) / 2.0 + 1.0) * env.bus_bytes;
    fork
      env.feed(longint'(1.5 * rate[0] * (cycles + 2000) / avg) + 8,
               longint'(1.5 * rate[1] * (cycles + 2000) / avg) + 8);
    join_none
    env.wait_agent(1000);
    // cyc, the byte totals and the largest request are read and cleared in one step, so they
    // describe the same cycles whether the model has sampled this edge or not.
    t0 = env.model.cyc;
    for (int d = 0; d < 2; d++) b0[d] = env.model.bytes_tot[d];
    env.model.clear_hs_big();
    env.wait_agent(cycles);
    n = env.model.cyc - t0;
    for (int d = 0; d < 2; d++) begin
      real got;
      real hi;
      real lo;
      b1[d] = env.model.bytes_tot[d] - b0[d];
      got   = real'(b1[d]);
      hi    = depth[d] + rate[d] * n;
      if (env.model.hs_big[d] > depth[d]) hi += real'(env.model.hs_big[d] - depth[d]);
      lo = 0.9 * rate[d] * n;
      measure($sformatf(
              "%s rate %0.3f depth %0d: %0.3f bytes per cycle over %0d cycles",
              (d == 0) ? "read" : "write",
              rate[d],
              depth[d],
              got / n,
              n
              ));
      if (got > hi)
        tb_error($sformatf(
                 "%0d bytes in %0d cycles, above depth + rate * T + max(0, B - depth) = %0.1f",
                 b1[d],
                 n,
                 hi
                 ));
      if (got < lo)
        tb_error($sformatf(
                 "%0d bytes in %0d cycles, below 90 percent of rate * T = %0.1f", b1[d], n, lo));
    end
    env.stop_feed();
    // Drain at full speed before the next case.
    env.drv.commit_wait('0);
    env.quiesce();
  endtask

  task body();
    // read fraction, depth, write fraction, depth, longest AxLEN
    run_case(0.25, 256, 0.125, 1024, 7);
    run_case(0.1, 64, 0.3, 4096, 15);
    run_case(0.0206, 16, 0.05, 8, 3);  // fractional rates, depth below the request size
    run_case(0.4, 65535, 0.01, 32, 0);
  endtask
endclass
