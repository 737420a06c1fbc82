// bsn_qch_mon: Q-Channel monitor and protocol checker, sampling on the device clock.
// Function: every dev_clk cycle out of reset it forms the interface state from QREQn, QACCEPTn
// and QDENY and checks the step from the last sample against the specification's rules:
// QREQn falls only in Q_RUN and rises only in Q_STOPPED or Q_DENIED; QACCEPTn falls only in
// Q_REQUEST and rises only in Q_EXIT; QDENY rises only in Q_REQUEST and falls only in
// Q_CONTINUE; at most one of the three changes between two samples (each is a register of its
// domain and the other side needs a synchronizer before it answers); the two undefined
// combinations never appear. With check_reset set (the reset test), the device must hold
// QACCEPTn and QDENY low while in reset, as the specification requires of a device (checked
// from the fifth cycle of the reset: the device's reset synchronizer delays it).
// It records the time of every state entry (request, accept, deny, exit, return to run), counts
// handshakes, tracks QACTIVE while stopped, and calls the optional callbacks of a test.
// Latency: none; a rule is checked in the cycle its step is seen.
// Handshakes: observes only.
class bsn_qch_mon;
  string           name;
  bsn_qch_vif_t    vif;
  qch_state_e      state                                                             = Q_ILLEGAL;
  qch_state_e      prev                                                              = Q_ILLEGAL;
  longint unsigned cycle;  // dev_clk cycles since the monitor started
  // Cycle of the last entry into each state.
  longint unsigned t_enter                                            [qch_state_e];
  int unsigned     n_request;
  int unsigned     n_accept;
  int unsigned     n_deny;
  int unsigned     n_exit;
  int unsigned     n_errors;
  bit              check_reset;
  // QACTIVE: cycles high while in Q_STOPPED, and rising edges seen in Q_STOPPED.
  int unsigned     active_stopped_cycles;
  int unsigned     active_stopped_rises;
  protected logic  active_q;
  protected bit    seen_run;

  function new(string name, bsn_qch_vif_t vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  protected function void err(string msg);
    n_errors++;
    bsn_tb_log::error(name, msg);
  endfunction

  // Cycles spent in the current state.
  function longint unsigned in_state_cycles();
    return t_enter.exists(state) ? cycle - t_enter[state] : 0;
  endfunction

  // The rules of one sampled step from p to s (both defined states).
  protected function string step_rule(logic [2:0] p, logic [2:0] s);
    // Bits: [2] QREQn, [1] QACCEPTn, [0] QDENY.
    int unsigned nchg = 0;
    for (int b = 0; b < 3; b++) if (p[b] !== s[b]) nchg++;
    if (nchg > 1) return $sformatf("%0d signals changed in one cycle", nchg);
    if (p[2] && !s[2] && !(p[1] && !p[0])) return "QREQn fell outside Q_RUN";
    if (!p[2] && s[2] && !((!p[1] && !p[0]) || (p[1] && p[0])))
      return "QREQn rose outside Q_STOPPED and Q_DENIED";
    if (p[1] && !s[1] && !(!p[2] && !p[0])) return "QACCEPTn fell outside Q_REQUEST";
    if (!p[1] && s[1] && !(p[2] && !p[0])) return "QACCEPTn rose outside Q_EXIT";
    if (!p[0] && s[0] && !(!p[2] && p[1])) return "QDENY rose outside Q_REQUEST";
    if (p[0] && !s[0] && !(p[2] && p[1])) return "QDENY fell outside Q_CONTINUE";
    return "";
  endfunction

  protected function void enter(qch_state_e s);
    t_enter[s] = cycle;
    case (s)
      Q_REQUEST: n_request++;
      Q_STOPPED: n_accept++;
      Q_DENIED:  n_deny++;
      Q_EXIT:    n_exit++;
      default:   ;
    endcase
    bsn_tb_log::debug(name, $sformatf("cycle %0d: %s", cycle, s.name()));
  endfunction

  task run();
    // The previous sample, valid from the second sample after the first reset (the simulation is
    // two-state: an unknown value cannot mark it).
    logic        [2:0] p = 3'b110;
    bit                p_valid = 1'b0;
    bit                reset_seen = 1'b0;
    int unsigned       rst_cycles = 0;
    forever begin
      logic [2:0] s;
      @(posedge vif.dev_clk);
      cycle++;
      s = {vif.qreqn_port, vif.qacceptn, vif.qdeny};
      if (vif.dev_rst === 1'b1) begin
        rst_cycles++;
        if (check_reset && rst_cycles > 4 && (vif.qacceptn !== 1'b0 || vif.qdeny !== 1'b0))
          err($sformatf("QACCEPTn=%b QDENY=%b in reset (both must be low)", vif.qacceptn, vif.qdeny
              ));
        p_valid    = 1'b0;
        reset_seen = 1'b1;
        prev       = Q_ILLEGAL;
        state      = Q_ILLEGAL;
        active_q   = 1'b0;
        continue;
      end
      rst_cycles = 0;
      if (!reset_seen) continue;
      if ($isunknown(s)) begin
        err($sformatf("QREQn/QACCEPTn/QDENY unknown: %b", s));
        continue;
      end
      if ($isunknown(vif.qactive)) err("QACTIVE unknown");
      state = qch_state(s[2], s[1], s[0]);
      if (state == Q_ILLEGAL)
        err($sformatf("undefined Q-Channel state %b (QREQn QACCEPTn QDENY)", s));
      if (p_valid) begin
        string why = step_rule(p, s);
        if (why != "")
          err($sformatf("step %s -> %s: %s", qch_state(p[2], p[1], p[0]).name(), state.name(), why
              ));
      end
      if (!p_valid || p !== s) begin
        prev = p_valid ? qch_state(p[2], p[1], p[0]) : Q_ILLEGAL;
        enter(state);
        if (state == Q_RUN) seen_run = 1'b1;
      end
      if (state == Q_STOPPED) begin
        if (vif.qactive === 1'b1) active_stopped_cycles++;
        if (vif.qactive === 1'b1 && active_q !== 1'b1) active_stopped_rises++;
      end
      active_q = vif.qactive;
      p        = s;
      p_valid  = 1'b1;
    end
  endtask

  // End of test: the channel must be back in Q_RUN (tests exit every quiescence they enter).
  function void final_check();
    if (!seen_run) err("the device never reached Q_RUN (QACCEPTn never rose after reset)");
    else if (state != Q_RUN) err($sformatf("Q-Channel in %s at the end of the test", state.name()));
  endfunction

  function void report();
    bsn_tb_log::info(name, $sformatf(
                     {
                       "%0d requests: %0d accepted, %0d denied, %0d exits; ",
                       "QACTIVE high %0d cycles in Q_STOPPED"
                     },
                     n_request,
                     n_accept,
                     n_deny,
                     n_exit,
                     active_stopped_cycles
                     ));
  endfunction
endclass
