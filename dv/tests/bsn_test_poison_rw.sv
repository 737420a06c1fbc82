// poison_rw: AXI5 poison carried end to end on random reads and writes from every initiator
// (the 32-bit asynchronous one included) to every target, with backpressure, in two phases with
// different read-poison patterns. Writes set WPOISON on +wpois_pct percent of the granules that
// carry a strobed byte; subordinates poison +rpois_pct percent of the memory granules they
// return. The model checks WPOISON of every target W granule (the OR of the poison of the
// initiator granules whose bytes it carries, through the width adapter) and RPOISON of every
// initiator R granule (the poison of the 64-bit memory granule its lanes lie in). Poison that
// enters at a port is no parity error: at the end the error log is empty, every counter zero
// and no error-protection interrupt status bit set. With both percentages zero it is the
// random traffic with no error: no poison anywhere and no log entry.
class bsn_test_poison_rw extends bsn_test_ras_base;
  int unsigned wpois_pct;
  int unsigned rpois_pct;

  function new(bsn_top_env env);
    super.new("poison_rw", env, 40);
    if (!$value$plusargs("wpois_pct=%d", wpois_pct)) wpois_pct = 30;
    if (!$value$plusargs("rpois_pct=%d", rpois_pct)) rpois_pct = 30;
  endfunction

  virtual function void configure();
    foreach (env.ini[i]) if (i % 2 == 0) env.ini[i].tim.set_heavy_backpressure();
    foreach (env.tgt[t]) begin
      env.tgt[t].knobs.lat_min      = 0;
      env.tgt[t].knobs.lat_max      = 30;
      env.tgt[t].knobs.order        = SUB_ORDER_RANDOM;
      env.tgt[t].knobs.interleave_r = (t % 2 == 1);
    end
    env.use_poison(rpois_pct);
  endfunction

  virtual task body();
    bsn_top_traffic_seq seqs[$];
    for (int unsigned phase = 0; phase < 2; phase++) begin
      bsn_axi_poison::r_seed = $urandom();
      all_traffic((txns + 1) / 2, seqs);
      foreach (seqs[i]) begin
        int unsigned max_id = (1 << cfg.axi_id_w) - 1;
        seqs[i].proto.id_hi     = (max_id < 3) ? max_id : 3;
        seqs[i].proto.excl_pct  = 0;
        seqs[i].proto.wpois_pct = wpois_pct;
        seqs[i].write_pct       = 50;
        seqs[i].max_out         = 8;
      end
      run_seqs(seqs);
      // The read-poison pattern changes only while nothing is outstanding.
      env.wait_idle();
    end
    check_ras_quiet();
  endtask

  // Poison is never a parity error: nothing logged, counted or raised.
  task check_ras_quiet();
    bit          [31:0] d;
    int unsigned        zero[NUM_KINDS] = '{default: 0};
    rd(bsn_regs_pkg::REG_RAS_LOG, d);
    if (d[bsn_regs_pkg::RAS_LOG_VALID_LSB])
      bsn_tb_log::error(name, $sformatf("RAS_LOG %08h holds an error after error-free traffic", d));
    check_counts("error-free traffic", zero);
    rd(bsn_regs_pkg::REG_IRQ_STATUS, d);
    if ((d & ras_irq_mask()) != 0)
      bsn_tb_log::error(name, $sformatf("IRQ_STATUS %08h after error-free traffic", d));
  endtask

  virtual function void check();
    bsn_tb_log::info(name, $sformatf(
                     "poisoned granules: %0d at target W, %0d at initiator R (%0d and %0d percent)",
                     env.model.n_pois_w,
                     env.model.n_pois_r,
                     wpois_pct,
                     rpois_pct
                     ));
    // A run that asked for poison and saw none checked nothing.
    if (wpois_pct != 0 && env.model.n_pois_w == 0)
      bsn_tb_log::error(name, "no poisoned write granule reached a target");
    if (rpois_pct != 0 && env.model.n_pois_r == 0)
      bsn_tb_log::error(name, "no poisoned read granule reached an initiator");
  endfunction
endclass
