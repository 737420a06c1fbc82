// bsn_regblock_tb_qos_sub: stands in for the QoS regulator of one initiator on its
// bsn_qos_cfg_if (regulator side, apb_clk).
// Function: takes commits and clears after a random READY delay and applies each after a
// programmable delay (commit_epoch / clear_epoch step then; a clear sets the counters and flags
// to zero), and sends snapshots (snap_valid pulses with snap) every snap_gap cycles. The tests set
// the counters, flags and escalation count through set_snap(), which tells the model. Checks:
// cfg stable while commit_valid waits for commit_ready and, after the first commit, unchanged
// between commits; commit_valid and clear_valid held until READY; no commit raised while the
// previous one is not applied (one commit at a time); cfg and the valids known out of reset.
// Timing: samples at the rising edge of apb_clk, drives with nonblocking assignments there.
class bsn_regblock_tb_qos_sub;
  int unsigned idx;
  virtual bsn_qos_cfg_if vif;
  virtual bsn_regblock_tb_if tif;
  bsn_regblock_tb_model model;
  // knobs (apb_clk cycles)
  int unsigned rdy_max = 6;  // random delay of commit_ready and clear_ready
  int unsigned apply_min = 0;
  int unsigned apply_max = 8;
  int unsigned clear_apply = 4;
  int unsigned snap_gap = 3;
  bit hold_snap;  // stop sending snapshots
  // state
  qos_snap_t snap;
  qos_cfg_t last_cfg;
  qos_cfg_t cfg_hist[$];
  int unsigned n_commits;  // handshakes
  int unsigned n_clears;
  int unsigned applied;
  int unsigned clears_applied;
  protected bit cv_prev;
  protected bit kv_prev;
  protected qos_cfg_t cfg_prev;
  protected int unsigned c_wait;
  protected int unsigned k_wait;
  protected longint apply_q[$];  // apb cycle of each pending application
  protected longint clear_q[$];
  protected longint cyc;
  protected int unsigned gap;

  function new(int unsigned idx, virtual bsn_qos_cfg_if vif, virtual bsn_regblock_tb_if tif,
               bsn_regblock_tb_model model);
    this.idx   = idx;
    this.vif   = vif;
    this.tif   = tif;
    this.model = model;
    reset();
  endfunction

  function void reset();
    snap     = '0;
    last_cfg = '0;
    cfg_hist.delete();
    n_commits      = 0;
    n_clears       = 0;
    applied        = 0;
    clears_applied = 0;
    cv_prev        = 1'b0;
    kv_prev        = 1'b0;
    c_wait         = 0;
    k_wait         = 0;
    apply_q.delete();
    clear_q.delete();
  endfunction

  // Change the snapshot content (counters, flags, escalation count); epochs stay.
  function void set_snap(qos_cnt_t cnt, logic [3:0] sat, logic [7:0] urg);
    qos_snap_t n;
    n            = snap;
    n.cnt        = cnt;
    n.sat        = sat;
    n.urg_events = urg;
    model.qos_snap_change(idx, snap, n);
    snap = n;
  endfunction

  function bit busy();
    return apply_q.size() != 0 || clear_q.size() != 0 || vif.commit_valid === 1'b1 ||
        vif.clear_valid === 1'b1;
  endfunction

  task run();
    vif.commit_ready <= 1'b0;
    vif.clear_ready  <= 1'b0;
    vif.snap_valid   <= 1'b0;
    forever begin
      @(posedge tif.apb_clk);
      cyc++;
      if (tif.apb_rst !== 1'b0) begin
        reset();
        vif.commit_ready <= 1'b0;
        vif.clear_ready  <= 1'b0;
        vif.snap_valid   <= 1'b0;
        continue;
      end
      step();
    end
  endtask

  protected function string who();
    return $sformatf("regulator %0d", idx);
  endfunction

  protected task step();
    bit cv;
    bit kv;
    if ($isunknown(vif.commit_valid) || $isunknown(vif.clear_valid))
      tb_error({who(), ": commit_valid or clear_valid unknown"}, "qos_x");
    cv = vif.commit_valid === 1'b1;
    kv = vif.clear_valid === 1'b1;
    // Commit handshake and the rules of the register block side.
    if (cv && $isunknown(vif.cfg))
      tb_error({who(), ": cfg unknown with commit_valid"}, "qos_cfg_x");
    if (cv_prev && !cv) tb_error({who(), ": commit_valid dropped before commit_ready"}, "qos_cv");
    if (cv_prev && cv && vif.cfg !== cfg_prev)
      tb_error({who(), ": cfg changed while commit_valid waited"}, "qos_cfg_stable");
    if (!cv && n_commits != 0 && vif.cfg !== last_cfg)
      tb_error({who(), ": cfg changed between commits"}, "qos_cfg_held");
    if (cv && !cv_prev && applied != n_commits)
      tb_error($sformatf(
               "%s: commit raised with %0d handed over and %0d applied", who(), n_commits, applied),
               "qos_one_commit");
    if (cv && vif.commit_ready === 1'b1) begin
      last_cfg = vif.cfg;
      cfg_hist.push_back(vif.cfg);
      n_commits++;
      apply_q.push_back(cyc + longint'($urandom_range(apply_max, apply_min)));
      vif.commit_ready <= 1'b0;
      cv_prev = 1'b0;
    end else begin
      if (cv && !cv_prev) c_wait = $urandom_range(rdy_max, 0);
      if (cv) begin
        if (c_wait == 0) vif.commit_ready <= 1'b1;
        else c_wait--;
      end
      cv_prev = cv;
    end
    cfg_prev = vif.cfg;
    // Clear handshake.
    if (kv_prev && !kv) tb_error({who(), ": clear_valid dropped before clear_ready"}, "qos_kv");
    if (kv && vif.clear_ready === 1'b1) begin
      n_clears++;
      clear_q.push_back(cyc + clear_apply);
      vif.clear_ready <= 1'b0;
      kv_prev = 1'b0;
    end else begin
      if (kv && !kv_prev) k_wait = $urandom_range(rdy_max, 0);
      if (kv) begin
        if (k_wait == 0) vif.clear_ready <= 1'b1;
        else k_wait--;
      end
      kv_prev = kv;
    end
    // Applications, in the agent domain of a real regulator.
    if (apply_q.size() != 0 && apply_q[0] <= cyc) begin
      void'(apply_q.pop_front());
      applied++;
      snap.commit_epoch = 4'(applied);
    end
    if (clear_q.size() != 0 && clear_q[0] <= cyc) begin
      void'(clear_q.pop_front());
      clears_applied++;
      snap.clear_epoch = 4'(clears_applied);
      snap.cnt         = '0;
      snap.sat         = '0;
    end
    // Snapshots.
    if (gap != 0) gap--;
    if (gap == 0 && !hold_snap) begin
      vif.snap_valid <= 1'b1;
      vif.snap       <= snap;
      gap = snap_gap;
    end else vif.snap_valid <= 1'b0;
  endtask
endclass
