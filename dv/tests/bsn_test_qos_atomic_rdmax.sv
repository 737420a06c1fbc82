// qos_atomic_rdmax: the regulator's read limit after atomics that return R (QoS regulator
// document, outstanding limit: a count per direction from the address handshake to the last R
// beat or to the B; AMBA AXI, atomic transactions: an AtomicLoad, AtomicSwap or AtomicCompare is
// one transaction of the write direction, AW and its B, that also returns R beats, with no AR).
// One initiator (+qos_ini=<n>, default 0) to target 0, where the atomics execute (edge-pair: the
// subordinate model; server-mesh: the memory target NI). QOS_OUTST with RD_MAX 1 and WR_MAX 0 (no
// write limit), both buckets off, committed over APB and seen applied. Then NUM_AMO AtomicLoad
// ADD transactions (little endian, one after the other, IDs 1 to NUM_AMO), each waited for until
// its R and its B have completed; then NUM_RW single-beat reads and NUM_RW single-beat writes of
// the port width, all presented at once on distinct lines of the initiator's own page. Expected:
// every atomic, read and write completes within RSP_MAX agent cycles with the data and responses
// the reference model expects, and the reads are admitted one at a time: counted at the port
// (AR handshakes less RLAST handshakes, only reads return R in that phase) at most RD_MAX reads
// are outstanding at any edge, and every read's AR handshake is counted.
class bsn_test_qos_atomic_rdmax extends bsn_top_test;
  localparam int unsigned RD_MAX = 1;
  localparam int unsigned NUM_AMO = 3;
  localparam int unsigned NUM_RW = 6;
  localparam int unsigned RSP_MAX = 20000;  // agent cycles
  int unsigned  ini;
  int unsigned  n_ar;  // AR handshakes at the port in the read and write phase
  int unsigned  max_rd;  // most reads outstanding at the port at once
  protected bit counting;
  protected int rd_out;

  function new(bsn_top_env env);
    super.new("qos_atomic_rdmax", env, 1);
  endfunction

  virtual function void configure();
    if (!$value$plusargs("qos_ini=%d", ini)) ini = 0;
    env.use_atomics();
  endfunction

  // Reads outstanding at the port, from its handshakes at every rising edge of its clock.
  task count_reads();
    bsn_axi_vif_t v = env.ini[ini].drv.vif;
    forever begin
      @(posedge env.ini_cif[ini].clk);
      if (!counting) continue;
      if (v.arvalid === 1'b1 && v.arready === 1'b1) begin
        rd_out++;
        n_ar++;
      end
      if (v.rvalid === 1'b1 && v.rready === 1'b1 && v.rlast === 1'b1) rd_out--;
      if (rd_out > int'(max_rd)) max_rd = rd_out;
    end
  endtask

  function bit all_done(bsn_axi_txn q[$]);
    foreach (q[k]) if (q[k].t_done == 0) return 1'b0;
    return 1'b1;
  endfunction

  virtual task body();
    bsn_top_traffic_seq       s = env.traffic(ini, 0);
    tb_addr_t                 page = env.model.own_page(ini, 0);
    bit                 [2:0] full = 3'(bsn_axi_txn::clog2_bytes(cfg.ini_bus_bytes(ini)));
    bsn_axi_txn               rw                                                          [$];
    bit                       ok;
    if (ini >= cfg.num_ini) begin
      bsn_tb_log::error(name, $sformatf("+qos_ini=%0d: no such initiator", ini));
      return;
    end
    env.qos.measure_periods(env.ini_cif);
    env.qos.program_set(ini, bsn_qos_prog::make_set(0, 0, 0, 0, 0, 0, RD_MAX, 0));
    env.qos.wait_applied(ini, ok, 2000);
    if (!ok) return;
    for (int unsigned k = 0; k < NUM_AMO; k++) begin
      bsn_axi_txn a = s.make_amo(1);
      a.atop = {bsn_axi_amo_alu::ATOP_LOAD, 1'b0, bsn_axi_amo_alu::OP_ADD};
      a.id   = tb_id_t'(k + 1);
      a.addr = page + tb_addr_t'(1024 + 256 * k) + (a.addr & tb_addr_t'(255));
      s.fill_amo_data(a, 1'b0);
      s.place(a, ok, 1'b1);
      if (!ok) begin
        bsn_tb_log::error(name, $sformatf("%s not admitted", a.sprint()));
        continue;
      end
      s.send_one(a);
      s.wait_done(a, RSP_MAX);
      if (a.t_done == 0) return;
    end
    env.wait_idle(100000, 20);
    fork
      count_reads();
    join_none
    counting = 1'b1;
    for (int unsigned k = 0; k < 2 * NUM_RW; k++) begin
      axi_dir_e   d = (k % 2 == 0) ? AXI_RD : AXI_WR;
      bsn_axi_txn t = s.directed(d, page + tb_addr_t'(64 * k), 8'd0, full, 1'b0, 8'(k % 4));
      s.place(t, ok, 1'b1);
      if (!ok) bsn_tb_log::error(name, $sformatf("%s not admitted", t.sprint()));
      else begin
        s.send_one(t);
        rw.push_back(t);
      end
    end
    for (int unsigned c = 0; c < RSP_MAX && !all_done(rw); c++) s.wait_cycles(1);
    s.wait_cycles(10);
    counting = 1'b0;
    foreach (rw[k])
      if (rw[k].t_done == 0)
        bsn_tb_log::error(name, $sformatf(
                          "after %0d AtomicLoad, %0d cycles: %s %s",
                          NUM_AMO,
                          RSP_MAX,
                          rw[k].sprint(),
                          rw[k].t_addr == 0 ? "never admitted (no address handshake)" :
                            "admitted, not complete"
                          ));
    // A read that never completed stays outstanding in the model: a reset clears it, so that the
    // end-of-test checks do not wait for it (the time-out is already reported).
    foreach (rw[k])
      if (rw[k].t_done == 0) begin
        env.reset_all();
        break;
      end
  endtask

  virtual function void check();
    $display("MEASURE qos_atomic_rdmax initiator %0d: %0d reads admitted, at most %0d %s %0d", ini,
             n_ar, max_rd, "outstanding at the port, RD_MAX", RD_MAX);
    if (max_rd > RD_MAX)
      bsn_tb_log::error(name, $sformatf(
                        "%0d reads outstanding at the port at once, RD_MAX %0d", max_rd, RD_MAX));
    if (n_ar != NUM_RW)
      bsn_tb_log::error(name, $sformatf("%0d of %0d reads admitted at the port", n_ar, NUM_RW));
  endfunction
endclass
