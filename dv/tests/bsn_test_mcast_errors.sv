// mcast_errors: the multicast error cases of the specification from every initiator, each on a
// cleared error log with the MCAST_ERR interrupt enabled alone. A read in the window: DECERR
// on every beat, kind MCAST_RD. SLVERR after the W beats, kind MCAST_FMT: a write one flit beat
// longer than the packet limit at the flit width (at a port wider than the flit, one full-width
// beat that the downsizer splits where the limit is one beat); a two-beat FIXED write within
// the limit where the limit allows two beats; a two-beat write from the end of one slot into
// the next; an exclusive write (AWLOCK); an atomic (AWATOP, AtomicStore). A write to a group whose
// set is empty: DECERR after its W beats, kind MCAST_EMPTY. No copy reaches any invalidation
// port (the model flags any copy of a refused write). After each: the error log holds the
// access (address, ID, direction, initiator, count 1) with its kind, IRQ_STATUS.MCAST_ERR is set
// and drives irq, its W1C clear drops irq; a valid write to a programmed group still works.
class bsn_test_mcast_errors extends bsn_test_mcast_base;
  int unsigned n_cases;

  function new(bsn_top_env env);
    super.new("mcast_errors", env, 1);
  endfunction

  virtual function void configure();
    mcast_setup();
  endfunction

  // Send t from initiator i on a cleared log, wait for it, check the log and the interrupt.
  task refused(int unsigned i, bsn_axi_txn t, int unsigned kind, string what);
    bit ok;
    mc.clear_log();
    mc.send_wait(i, t, ok);
    if (!ok) return;
    env.wait_idle(100000, 20);
    mc.check_log(t, kind, $sformatf("initiator %0d, %s", i, what));
    n_cases++;
  endtask

  virtual task body();
    int unsigned e_group = cfg.mcast_groups - 1;
    int unsigned fb = cfg.flit_w / 8;
    int unsigned lim = cfg.vc_depth - 1;  // beats of one multicast packet at the flit width
    bsn_axi_txn  t;
    bit          ok;
    // The refused accesses reach no invalidation port: they run on a top without them too (the
    // test then fails on the missing ports and skips the valid writes).
    bit          ports = have_inv_ports();
    measure_period();
    for (int unsigned g = 0; g < cfg.mcast_groups; g++)
      set_group(g, (g == e_group) ? 64'(0) : rand_mask());
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_mcast_seq s = mcast_traffic(i, 0);
      int unsigned  bus = cfg.ini_bus_bytes(i);
      int unsigned  bsz = bsn_axi_txn::clog2_bytes(bus);
      // A read in the window.
      t = s.directed(AXI_RD, env.model.mcast.slot_base(0) + 64 * i, 8'($urandom_range(3)), 3'(bsz),
                     1'b0, 8'(i));
      refused(i, t, bsn_pkg::ERR_KIND_MCAST_RD, "read in the window");
      // Too long: one flit beat past the limit.
      t = s.directed(AXI_WR, env.model.mcast.slot_base(1) + 256, 8'((lim * fb) / bus), 3'(bsz),
                     1'b0, 8'(i));
      t.cache = 4'b0011;
      if (env.model.mcast.ni_beats(t) <= lim)
        bsn_tb_log::error(name, $sformatf("test error: %s is within the limit", t.sprint()));
      refused(i, t, bsn_pkg::ERR_KIND_MCAST_FMT, "write past the limit");
      // Non-INCR past one beat, within the limit where the limit allows it.
      t = s.directed(AXI_WR, env.model.mcast.slot_base(2) + 128, 8'd1, 3'(bsz > 3 ? 3 : bsz), 1'b0,
                     8'(i));
      t.burst = BURST_FIXED_C;
      t.fill_write_data();
      refused(i, t, bsn_pkg::ERR_KIND_MCAST_FMT, "FIXED write of two beats");
      // Past its slot: two beats of up to 8 bytes, from the last transfer of slot 3 into slot
      // 4 (within the limit where the limit is two flit beats or more).
      t = s.directed(
          AXI_WR,
          env.model.mcast.slot_base(
              4
          ) - (tb_addr_t'(1) << (bsz > 3 ? 3 : bsz)),
          8'd1,
          3'(bsz > 3 ? 3 : bsz),
          1'b0,
          8'(i)
      );
      t.cache = 4'b0011;
      refused(i, t, bsn_pkg::ERR_KIND_MCAST_FMT, "write across its slot's end");
      // Exclusive.
      t = s.directed(AXI_WR, env.model.mcast.slot_base(5) + 64, 8'd0, 3'(bsz > 3 ? 3 : bsz), 1'b1,
                     8'(i));
      refused(i, t, bsn_pkg::ERR_KIND_MCAST_FMT, "exclusive write");
      // Atomic (AtomicStore ADD, little-endian).
      t = s.directed(AXI_WR, env.model.mcast.slot_base(6) + 32, 8'd0, 3'(bsz > 2 ? 2 : bsz), 1'b0,
                     8'(i));
      t.atop = 6'b010000;
      t.fill_write_data();
      refused(i, t, bsn_pkg::ERR_KIND_MCAST_FMT, "atomic");
      // Empty set.
      t = s.make_mcast(e_group);
      refused(i, t, bsn_pkg::ERR_KIND_MCAST_EMPTY, "write to an empty group");
      // A valid multicast still works.
      if (ports) begin
        t = s.make_mcast(0);
        mc.send_wait(i, t, ok);
        env.wait_idle(100000, 20);
      end
    end
  endtask

  virtual function void check();
    $display("MEASURE mcast_errors %0d refused accesses checked with their log and interrupt",
             n_cases);
    if (n_cases != 7 * cfg.num_ini)
      bsn_tb_log::error(name, $sformatf("%0d of %0d cases ran", n_cases, 7 * cfg.num_ini));
    env.model.mcast.report();
  endfunction
endclass
