// bsn_qos_tb_cfg_drv: stands in for the register block on the regulator's bsn_qos_cfg_if (regs
// side, apb_clk).
// Function: commit() drives a setting set and raises commit_valid until commit_ready, holding
// the set stable meanwhile; clear() raises clear_valid until clear_ready. Between commits the
// set lines carry random values (scramble), so a regulator that samples them at any other time
// than the commit handshake is seen. Every snapshot pulse is kept (the latest one wins) and
// checked for the rules of the snapshot: epochs and the escalation count only step forward.
// The commit history (sets, times of the request and of the handshake) is kept for the model.
// Timing: samples at the rising edge of apb_clk, drives with nonblocking assignments there.
class bsn_qos_tb_cfg_drv;
  qos_cfg_vif_t vif;
  virtual bsn_qos_tb_if tif;
  bit scramble = 1'b1;
  // commit history: sets[0] is the reset set (all zero)
  qos_cfg_t sets[$];
  longint req_time[$];  // commit_valid raised
  longint ack_time[$];  // commit handshake
  int unsigned n_commits;  // commits handed over since reset
  int unsigned n_clears;
  longint clear_req_time;
  longint clear_ack_time;
  // latest snapshot
  qos_snap_t snap;
  bit snap_seen;
  longint snap_time;
  int unsigned n_snaps;
  int unsigned applied;  // commits applied (from commit_epoch, unwrapped)
  int unsigned cleared;  // clears applied (from clear_epoch, unwrapped)
  int unsigned urg_total;  // escalations (from urg_events, unwrapped)
  protected bit in_commit;
  protected bit in_clear;

  function new(qos_cfg_vif_t vif, virtual bsn_qos_tb_if tif);
    this.vif = vif;
    this.tif = tif;
    reset_state();
  endfunction

  function void reset_state();
    sets.delete();
    req_time.delete();
    ack_time.delete();
    sets.push_back('0);
    req_time.push_back(0);
    ack_time.push_back(0);
    n_commits      = 0;
    n_clears       = 0;
    snap_seen      = 1'b0;
    n_snaps        = 0;
    applied        = 0;
    cleared        = 0;
    urg_total      = 0;
    in_commit      = 1'b0;
    in_clear       = 1'b0;
    clear_req_time = 0;
    clear_ack_time = 0;
  endfunction

  // The set that applies after the commits applied so far.
  function qos_cfg_t applied_set();
    return sets[applied];
  endfunction

  // Commits handed over (or being handed over) that the snapshots do not yet show applied.
  function bit window_open();
    return in_commit || n_commits != applied;
  endfunction

  task run();
    vif.commit_valid <= 1'b0;
    vif.clear_valid  <= 1'b0;
    vif.cfg          <= '0;
    forever begin
      @(posedge tif.apb_clk);
      if (tif.apb_rst === 1'b1) begin
        vif.commit_valid <= 1'b0;
        vif.clear_valid  <= 1'b0;
        continue;
      end
      if (vif.snap_valid === 1'b1) take_snap(vif.snap);
      if (!in_commit && scramble) vif.cfg <= qos_cfg_t'({$urandom, $urandom, $urandom});
    end
  endtask

  protected function void take_snap(qos_snap_t s);
    int unsigned d;
    if ($isunknown(s)) begin
      tb_error($sformatf("snapshot with unknown bits: %h", s), "snap_x");
      return;
    end
    d = 4'(s.commit_epoch - 4'(applied));
    if (applied + d > n_commits)
      tb_error($sformatf(
               "snapshot commit_epoch %0d: more than the %0d commits handed over",
               s.commit_epoch,
               n_commits
               ), "snap_epoch");
    else applied += d;
    d = 4'(s.clear_epoch - 4'(cleared));
    if (cleared + d > n_clears)
      tb_error(
          $sformatf(
          "snapshot clear_epoch %0d: more than the %0d clears handed over", s.clear_epoch, n_clears
          ), "snap_clear");
    else cleared += d;
    urg_total += 8'(s.urg_events - 8'(urg_total));
    snap      = s;
    snap_seen = 1'b1;
    snap_time = $time;
    n_snaps++;
  endfunction

  task commit(qos_cfg_t c);
    @(posedge tif.apb_clk);
    in_commit = 1'b1;
    sets.push_back(c);
    req_time.push_back($time);
    ack_time.push_back(0);
    vif.cfg          <= c;
    vif.commit_valid <= 1'b1;
    if ($test$plusargs("qos_debug"))
      tb_info($sformatf(
              "commit %0d: urg_bound %0d urg_qos %0d rd %p wr %p",
              sets.size() - 1,
              c.urg_bound,
              c.urg_qos,
              c.rd,
              c.wr
              ));
    do begin
      @(posedge tif.apb_clk);
      // A reset ends the handshake (the register block side is reset too).
      if (tif.apb_rst === 1'b1) begin
        in_commit = 1'b0;
        return;
      end
    end while (!(vif.commit_valid && vif.commit_ready));
    ack_time[$] = $time;
    n_commits++;
    vif.commit_valid <= 1'b0;
    in_commit = 1'b0;
  endtask

  // Commit and wait until the snapshots show it applied (bounded: a hang fails).
  task commit_wait(qos_cfg_t c, int unsigned max_apb = 20000);
    int unsigned n;
    commit(c);
    n = 0;
    while (applied != n_commits && n < max_apb) begin
      @(posedge tif.apb_clk);
      n++;
    end
    if (applied != n_commits)
      tb_error($sformatf("commit %0d not shown applied after %0d apb_clk cycles", n_commits, n));
  endtask

  task clear();
    @(posedge tif.apb_clk);
    in_clear       = 1'b1;
    clear_req_time = $time;
    vif.clear_valid <= 1'b1;
    do begin
      @(posedge tif.apb_clk);
      if (tif.apb_rst === 1'b1) begin
        in_clear = 1'b0;
        return;
      end
    end while (!(vif.clear_valid && vif.clear_ready));
    clear_ack_time = $time;
    n_clears++;
    vif.clear_valid <= 1'b0;
    in_clear = 1'b0;
  endtask

  task clear_wait(int unsigned max_apb = 20000);
    int unsigned n;
    clear();
    n = 0;
    while (cleared != n_clears && n < max_apb) begin
      @(posedge tif.apb_clk);
      n++;
    end
    if (cleared != n_clears)
      tb_error($sformatf("clear %0d not shown applied after %0d apb_clk cycles", n_clears, n));
  endtask

  // Wait for n fresh snapshots.
  task wait_snaps(int unsigned n, int unsigned max_apb = 20000);
    int unsigned s0;
    int unsigned k;
    s0 = n_snaps;
    k  = 0;
    while (n_snaps < s0 + n && k < max_apb) begin
      @(posedge tif.apb_clk);
      k++;
    end
    if (n_snaps < s0 + n)
      tb_error($sformatf("%0d snapshots in %0d apb_clk cycles, expected %0d", n_snaps - s0, k, n));
  endtask
endclass
