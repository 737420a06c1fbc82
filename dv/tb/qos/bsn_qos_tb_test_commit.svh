// bsn_qos_tb_test_commit: commits under traffic across the apb_clk and agent_clk domains. Every
// set overrides AxQOS of both directions with a value of its own, so the set under which each
// request was admitted is seen on dn; the sets also change the bucket and the outstanding
// limits. Writes have long bursts with slow W beats, so quiet points are rare. Checked by the
// model in every commit window: requests under the old set all precede those under the new one,
// the first under the new set follows the WLAST of every write admitted under the old set, and
// after the snapshots show the commit applied only the new set admits. The set lines carry
// random values outside the commit handshake. No beat is lost or repeated (pass-through checks,
// burst lengths at the subordinate, every request completed).
class bsn_qos_tb_test_commit extends bsn_qos_tb_test;
  int unsigned n_commits = 40;

  function new(bsn_qos_tb_env env);
    super.new(env, "commit");
  endfunction

  virtual function void configure();
    env.mgr.w_gap_pct = 60;
    env.mgr.gap_max   = 6;
  endfunction

  function qos_cfg_t pick_set(int unsigned k);
    qos_dir_cfg_t       rd;
    qos_dir_cfg_t       wr;
    bit           [3:0] q;
    q = 4'(k % 15 + 1);
    rd = env.dir_set(
        $urandom_range(
            1, 0
        ),
        env.rate_of(
            env.bus_bytes * ($urandom_range(60, 5) / 100.0)
        ),
        16'($urandom_range(
            4096, 64
        )),
        8'($urandom_range(
            6, 0
        )),
        1,
        q
    );
    wr = env.dir_set(
        $urandom_range(
            1, 0
        ),
        env.rate_of(
            env.bus_bytes * ($urandom_range(60, 5) / 100.0)
        ),
        16'($urandom_range(
            4096, 64
        )),
        8'($urandom_range(
            6, 0
        )),
        1,
        ~q
    );
    return env.set_of(rd, wr);
  endfunction

  task body();
    env.len_max = 15;
    fork
      env.feed(1000000, 1000000);
    join_none
    for (int k = 0; k < n_commits; k++) begin
      env.wait_agent($urandom_range(600, 20));
      env.drv.commit_wait(pick_set(k));
    end
    env.stop_feed();
    measure($sformatf(
            "%0d commits: %0d requests under the old set and %0d under the new in the windows",
            env.drv.n_commits,
            env.model.n_win_old,
            env.model.n_win_new
            ));
    if (env.model.n_win_new == 0)
      tb_error("no request was admitted inside a commit window under the new set");
  endtask
endclass
