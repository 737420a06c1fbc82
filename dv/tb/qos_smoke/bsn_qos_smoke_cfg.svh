// qos_smoke_cfg: driver of the regulator's configuration port on apb_clk, in the role of the
// register block: commit() hands a setting set over (cfg stable while commit_valid is high),
// clear() requests a counter clear, and every snapshot delivered is kept as the latest.
class qos_smoke_cfg;
  cfg_vif_t    vif;
  clk_vif_t    ck;
  qos_snap_t   snap;
  bit          snap_seen = 1'b0;
  int unsigned snaps     = 0;
  int unsigned commits   = 0;
  int unsigned clears    = 0;

  function new(cfg_vif_t vif, clk_vif_t ck);
    this.vif = vif;
    this.ck  = ck;
  endfunction

  task automatic run();
    vif.cfg          <= '0;
    vif.commit_valid <= 1'b0;
    vif.clear_valid  <= 1'b0;
    fork
      snap_loop();
    join_none
  endtask

  task automatic snap_loop();
    forever begin
      @(posedge ck.apb_clk);
      if (!ck.apb_rst && vif.snap_valid) begin
        // Without a clear in between, no counter of a later snapshot is smaller.
        if (snap_seen && (vif.snap.clear_epoch == snap.clear_epoch)
            && ((vif.snap.cnt.rd_bytes < snap.cnt.rd_bytes)
            || (vif.snap.cnt.wr_bytes < snap.cnt.wr_bytes)
            || (vif.snap.cnt.rd_stall < snap.cnt.rd_stall)
            || (vif.snap.cnt.wr_stall < snap.cnt.wr_stall))) begin
          fail("snapshot counters decreased without a clear");
        end
        snap      = vif.snap;
        snap_seen = 1'b1;
        snaps++;
      end
    end
  endtask

  task automatic commit(qos_cfg_t set);
    @(posedge ck.apb_clk);
    vif.cfg          <= set;
    vif.commit_valid <= 1'b1;
    do @(posedge ck.apb_clk); while (!vif.commit_ready);
    vif.commit_valid <= 1'b0;
    vif.cfg          <= qos_cfg_t'({4{$urandom}});
    commits++;
  endtask

  task automatic clear();
    @(posedge ck.apb_clk);
    vif.clear_valid <= 1'b1;
    do @(posedge ck.apb_clk); while (!vif.clear_ready);
    vif.clear_valid <= 1'b0;
    clears++;
  endtask

  // Waits for a snapshot taken after every commit and clear handed over has been applied, and
  // then for one more (so its counters are at least as recent as that).
  task automatic sync(int unsigned max_cycles);
    int unsigned n = 0;
    while (!(snap_seen && (snap.commit_epoch == QOS_EPOCH_W'(commits))
             && (snap.clear_epoch == QOS_EPOCH_W'(clears)))) begin
      @(posedge ck.apb_clk);
      n++;
      if (n > max_cycles) begin
        fail($sformatf("no snapshot with commit epoch %0d and clear epoch %0d", commits, clears));
        return;
      end
    end
    n = snaps + 2;
    while (snaps < n) @(posedge ck.apb_clk);
  endtask

endclass
