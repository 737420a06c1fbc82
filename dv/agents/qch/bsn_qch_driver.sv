// bsn_qch_driver: clock-controller side of a Q-Channel, on the controller's own clock.
// Function: drives QREQn from a register on ctl_clk (high out of reset: the device leaves reset
// through Q_EXIT into Q_RUN) and takes QACCEPTn and QDENY through a two-flop synchronizer of its
// own, as a controller in another clock domain must. request() waits for Q_RUN, drives QREQn low
// and waits for the device to accept (QACCEPTn low) or deny (QDENY high); exit() drives QREQn
// high from Q_STOPPED or Q_DENIED and waits for Q_RUN. QREQn is never withdrawn before the
// device answers (the specification forbids it); a missing answer is an error after the given
// number of ctl_clk cycles and leaves QREQn low.
// Latency: QREQn changes one ctl_clk edge after the call; the device's answers are seen two
// ctl_clk edges after they change.
// Handshakes: four-phase QREQn / QACCEPTn or QDENY.
class bsn_qch_driver;
  string          name;
  bsn_qch_vif_t   vif;
  protected logic acc_s1;
  protected logic acc_s2;
  protected logic deny_s1;
  protected logic deny_s2;
  // ctl_clk cycles of the last request() from QREQn low to the answer seen, and of the last exit.
  int unsigned    req_cycles;
  int unsigned    exit_cycles;

  function new(string name, bsn_qch_vif_t vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  task start();
    vif.qreqn = 1'b1;
    fork
      sync();
    join_none
  endtask

  // The controller's synchronizer of the device's answers.
  protected task sync();
    forever begin
      @(posedge vif.ctl_clk);
      acc_s2  = acc_s1;
      deny_s2 = deny_s1;
      acc_s1  = vif.qacceptn;
      deny_s1 = vif.qdeny;
      if (vif.ctl_rst === 1'b1) vif.qreqn <= 1'b1;
    end
  endtask

  protected task clk();
    @(posedge vif.ctl_clk);
    #1;
  endtask

  // Wait for Q_RUN as the controller sees it, at most max_cycles ctl_clk cycles.
  task wait_run(int unsigned max_cycles, output bit ok, output int unsigned n);
    n = 0;
    while (!(vif.qreqn === 1'b1 && acc_s2 === 1'b1 && deny_s2 === 1'b0) && n < max_cycles) begin
      clk();
      n++;
    end
    ok = (vif.qreqn === 1'b1 && acc_s2 === 1'b1 && deny_s2 === 1'b0);
  endtask

  // One quiescence request: result accepted, denied, or timed out (an error).
  task request(int unsigned max_cycles, output qch_result_e result);
    bit          ok;
    int unsigned n = 0;
    int unsigned w;
    wait_run(max_cycles, ok, w);
    if (!ok) begin
      bsn_tb_log::error(name, $sformatf(
                        "no Q_RUN within %0d ctl_clk cycles before a request", max_cycles));
      result = QCH_TIMEOUT;
      return;
    end
    @(posedge vif.ctl_clk);
    vif.qreqn <= 1'b0;
    clk();
    while (acc_s2 !== 1'b0 && deny_s2 !== 1'b1 && n < max_cycles) begin
      clk();
      n++;
    end
    req_cycles = n;
    if (acc_s2 === 1'b0) result = QCH_ACCEPTED;
    else if (deny_s2 === 1'b1) result = QCH_DENIED;
    else begin
      result = QCH_TIMEOUT;
      bsn_tb_log::error(
          name, $sformatf(
          "quiescence request neither accepted nor denied in %0d ctl_clk cycles", max_cycles));
    end
  endtask

  // Leave Q_STOPPED (exit) or Q_DENIED (continue) and wait for Q_RUN.
  task exit(int unsigned max_cycles);
    bit ok;
    if (vif.qreqn !== 1'b0) return;
    @(posedge vif.ctl_clk);
    vif.qreqn <= 1'b1;
    clk();
    wait_run(max_cycles, ok, exit_cycles);
    if (!ok)
      bsn_tb_log::error(name, $sformatf(
                        "no Q_RUN within %0d ctl_clk cycles after QREQn rose", max_cycles));
  endtask
endclass
