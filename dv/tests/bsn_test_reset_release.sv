// reset_release: requests from the first rising edge after a reset (AMBA AXI, reset: a manager
// may assert ARVALID, AWVALID or WVALID from the first rising edge of ACLK at which ARESETn is
// high; integration guide, clocks and resets: the fabric synchronizes its resets and the agents
// wait for nothing after the release). In each round every reset (noc_rst_n, agent_rst_n,
// presetn) is asserted together for the harness's reset length (12 apb_clk cycles) and released
// together; while they are asserted every initiator port queues one transaction, which its
// driver presents with VALID high from the (OFS + 1)-th rising edge of the port's clock after the
// release, so that the first handshake can be at the next edge. Rounds: one read (AxLEN 1,
// AxSIZE 3 or the port width if narrower, INCR, ID 1, an own page of a mapped target) with OFS
// 0 to OFS_MAX, then the same with one write (AW and its two W beats, every lane strobed). Each
// request must be held (READY low) until the fabric can keep it, or kept and answered: its R
// beats or its B reach the port within RSP_MAX cycles of the port's clock, with the data and the
// response the reference model expects (scoreboard; memory image at the end). A request lost
// after its handshake shows as a time-out; an AW lost while its W beats were taken, as W beats
// paired with the next AW (monitors, adapter checkers). Watchdog: the environment's (run and
// stall bounds) and RSP_MAX per round.
class bsn_test_reset_release extends bsn_top_test;
  localparam int unsigned OFS_MAX = 4;
  localparam int unsigned RSP_MAX = 3000;  // cycles of the port's clock
  int unsigned n_late;  // requests not answered within RSP_MAX
  int unsigned n_done;
  protected int unsigned waiting;

  function new(bsn_top_env env);
    super.new("reset_release", env, 1);
  endfunction

  virtual function void configure();
    env.set_all_timing_zero_wait();
  endfunction

  // One round: reset, one transaction per initiator presented ofs edges after the release.
  task round(axi_dir_e dir, int unsigned ofs);
    bsn_top_traffic_seq seqs[ $];
    bsn_axi_txn         txns[ $];
    bit                 late[];
    env.reset_assert();
    late = new[cfg.num_ini];
    for (int unsigned i = 0; i < cfg.num_ini; i++) begin
      bsn_top_traffic_seq       s = env.traffic(i, 0);
      int unsigned              tgt = (i + ofs) % cfg.num_tgt;
      bit                 [2:0] size = 3'(bsn_axi_txn::clog2_bytes(cfg.ini_bus_bytes(i)));
      tb_addr_t                 a;
      bsn_axi_txn               t;
      bit                       ok;
      if (size > 3) size = 3;
      a = env.model.own_page(i, tgt) + tb_addr_t'(256 * ofs + (dir == AXI_WR ? 2048 : 0));
      t = s.directed(dir, a, 8'd1, size, 1'b0, 8'd1);
      env.ini[i].drv.release_start = int'(ofs);
      s.place(t, ok, 1'b1);
      if (!ok) bsn_tb_log::error(name, $sformatf("initiator %0d: %s not admitted", i, t.sprint()));
      else s.send_one(t);
      seqs.push_back(s);
      txns.push_back(t);
    end
    foreach (env.ini_cif[i])
      if (env.ini_cif[i].rst_in !== 1'b1)
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: reset released before its request was queued", i));
    waiting = seqs.size();
    foreach (seqs[i]) begin
      automatic int unsigned k = i;
      fork
        begin
          bsn_axi_txn t = txns[k];
          // Wait for the release, then for the answer.
          while (env.ini_cif[k].rst_in !== 1'b0) seqs[k].wait_cycles(1);
          seqs[k].wait_done(t, RSP_MAX);
          if (t.t_done == 0) late[k] = 1'b1;
          waiting--;
        end
      join_none
    end
    while (waiting != 0) noc_cycles(1);
    foreach (late[i]) begin
      if (late[i]) begin
        n_late++;
        bsn_tb_log::error(name, $sformatf(
                          "initiator %0d: %s presented %0d edges after the reset release: %s",
                          i,
                          dir == AXI_RD ? "read" : "write",
                          ofs,
                          txns[i].t_addr != 0 ? "handshake done, no response" : "no handshake"
                          ));
      end else n_done++;
    end
    foreach (env.ini[i]) env.ini[i].drv.release_start = -1;
    env.wait_reset_done();
  endtask

  virtual task body();
    bit any_late = 1'b0;
    for (int d = 0; d < 2; d++)
      for (int unsigned ofs = 0; ofs <= OFS_MAX; ofs++) begin
        int unsigned l0 = n_late;
        round(d == 0 ? AXI_RD : AXI_WR, ofs);
        $display("INFO  %0t %s: %s round, offset %0d: %0d of %0d answered", $time, name,
                 d == 0 ? "read" : "write", ofs, cfg.num_ini - (n_late - l0), cfg.num_ini);
        if (n_late != l0) any_late = 1'b1;
      end
    // A lost request stays outstanding in the model: one more reset clears it, so that the
    // end-of-test checks do not wait for it (the time-outs are already reported).
    if (any_late) env.reset_all();
  endtask

  virtual function void check();
    $display("MEASURE reset_release %0d requests answered, %0d not answered within %0d cycles",
             n_done, n_late, RSP_MAX);
    if (n_done + n_late != 2 * (OFS_MAX + 1) * cfg.num_ini)
      bsn_tb_log::error(name, "not every round ran");
  endfunction
endclass
