// bsn_cong_agent: drives one bsn_cong_mon and checks it against bsn_cong_ref every cycle.
// Function: ticked once per rising clock edge (tick()); it compares the design's cong_value of
// the cycle that ends with the model's expectation, steps the model with that cycle's inputs,
// and drives the next cycle's inputs with non-blocking assignments. The timestamp is a
// free-running counter that reset clears, as the router's is. Inputs come either from the
// random generator (rand_on: flits take credits of VCs with free space, each credit returns
// after a drawn delay, the returns of different VCs in random order, at most one per cycle) or
// from the test, which sets nxt_take, nxt_ret, nxt_rst and base before the edge. A credit is
// returned only for a flit whose credit was taken in an earlier cycle.
class bsn_cong_agent;
  string                                   name;
  virtual bsn_cong_mon_tb_if               vif;
  int unsigned                             vc_depth;
  bsn_cong_ref                             ref_m;

  longint                                  cycle;
  bit                                      started;
  event                                    cyc_ev;
  // Inputs of the cycle in progress (driven at the last edge).
  bit                                      cur_rst                 = 1'b1;
  int unsigned                             cur_ts;
  bit                        [NUM_VCS-1:0] cur_take;
  bit                        [NUM_VCS-1:0] cur_ret;
  int unsigned                             cur_base;
  int unsigned                             exp_value;
  bit                                      exp_known;
  // Test-set inputs of the next cycle (take and return are one-shot).
  bit                                      nxt_rst;
  bit                        [NUM_VCS-1:0] nxt_take;
  bit                        [NUM_VCS-1:0] nxt_ret;
  int unsigned                             base                    = CONG_BASE_RESET;
  // Random generator.
  bit                                      rand_on;
  int unsigned                             take_pct                = 50;
  int unsigned                             delay_min               = 4;
  int unsigned                             delay_max               = 12;
  int unsigned                             long_pct                = 0;
  int unsigned                             long_min                = 256;
  int unsigned                             long_max                = 400;
  int unsigned                             base_pct                = 0;
  int unsigned                             base_max                = 16;
  longint                                  rel       [NUM_VCS][$];
  longint unsigned                         n_checks;
  longint unsigned                         n_nonzero;
  longint unsigned                         n_alias;
  int unsigned                             max_value;
  longint unsigned                         errors;

  function new(string name, virtual bsn_cong_mon_tb_if vif, int unsigned vc_depth);
    this.name     = name;
    this.vif      = vif;
    this.vc_depth = vc_depth;
    ref_m         = new(vc_depth);
  endfunction

  function void fail(string msg);
    errors++;
    tb_error($sformatf("%s (VC_DEPTH %0d): %s", name, vc_depth, msg));
  endfunction

  function void tick();
    int unsigned               got;
    bit          [NUM_VCS-1:0] take;
    bit          [NUM_VCS-1:0] ret;
    bit                        rst;
    cycle++;
    got = int'(vif.cong_value);
    if (exp_known) begin
      n_checks++;
      if (got != exp_value) begin
        fail($sformatf("cong_value %0d, expected %0d (base %0d)", got, exp_value, cur_base));
      end
      if (got != 0) n_nonzero++;
      if (got > max_value) max_value = got;
    end
    exp_value = ref_m.step(cycle, cur_rst, cur_ts, cur_take, cur_ret, cur_base);
    exp_known = cur_rst || exp_known;
    // Next cycle's inputs.
    rst       = nxt_rst;
    take      = nxt_take;
    ret       = nxt_ret;
    nxt_take  = '0;
    nxt_ret   = '0;
    if (rst) begin
      for (int v = 0; v < NUM_VCS; v++) rel[v].delete();
    end else if (rand_on) begin
      rand_inputs(take, ret);
    end
    if (rand_on && base_pct != 0 && $urandom_range(99) < base_pct) begin
      base = $urandom_range(base_max);
    end
    cur_ts   = cur_rst ? 0 : (cur_ts + 1) % (1 << CONG_TS_W);
    cur_rst  = rst;
    cur_take = take;
    cur_ret  = ret;
    cur_base = base;
    vif.rst       <= rst;
    vif.ts        <= CONG_TS_W'(cur_ts);
    vif.crd_take  <= take;
    vif.crd_ret   <= ret;
    vif.cong_base <= cong_t'(base);
    ->cyc_ev;
  endfunction

  // Random take and return of the next cycle (cycle + 1).
  function void rand_inputs(ref bit [NUM_VCS-1:0] take, ref bit [NUM_VCS-1:0] ret);
    int     due [$];
    int     room[$];
    longint now;
    now = cycle + 1;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (rel[v].size() != 0 && rel[v][0] <= now) due.push_back(v);
    end
    if (due.size() != 0) begin
      int v;
      v      = due[$urandom_range(due.size()-1)];
      ret[v] = 1'b1;
      void'(rel[v].pop_front());
    end
    if ($urandom_range(99) < take_pct) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        if (rel[v].size() < vc_depth) room.push_back(v);
      end
      if (room.size() != 0) begin
        int     v;
        longint d;
        v = room[$urandom_range(room.size()-1)];
        if (long_pct != 0 && $urandom_range(99) < long_pct) d = $urandom_range(long_max, long_min);
        else d = $urandom_range(delay_max, delay_min);
        if (d >= (1 << CONG_TS_W)) n_alias++;
        take[v] = 1'b1;
        // Credits of one VC return in order: never before the previous one of the VC.
        if (rel[v].size() != 0 && rel[v][$] >= now + d) d = rel[v][$] - now + 1;
        rel[v].push_back(now + d);
      end
    end
  endfunction

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    for (int v = 0; v < NUM_VCS; v++) n += rel[v].size();
    return n;
  endfunction

  task wait_cycles(int unsigned n);
    repeat (n) @(cyc_ev);
  endtask
endclass
