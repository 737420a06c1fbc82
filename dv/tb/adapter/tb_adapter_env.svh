// Environment of the adapter unit test: the agent-side driver and checker, the NI-side
// subordinate model and checker, the reference memory, the burst generator, the conversion
// model, and the run control (generation with an outstanding limit and an overlap rule, reset
// of both domains, throughput window, watchdog, final report).
// Overlap rule: a new burst is not issued while it shares a byte with an outstanding write (or,
// for a write, with any outstanding burst), so that the reference memory is exact at every R
// beat; bursts of one ID still overlap in issue order only through this rule.
class tb_adapter_env;
  tb_adapter_cfg       cfg;
  clk_vif_t            acvif;
  clk_vif_t            ncvif;
  tb_adapter_mem       ref_mem;
  tb_adapter_mem       sub_mem;
  tb_adapter_seq       seq;
  tb_adapter_mgr       mgr;
  tb_adapter_sub       sub;
  tb_adapter_agent_chk achk;
  tb_adapter_ni_chk    nchk;
  tb_adapter_burst     active      [$];
  bit                  stop_gen;
  bit                  gen_running;
  bit                  in_reset;
  int unsigned         n_resets;
  // Statistics of the bursts issued.
  int unsigned         n_launched;
  int unsigned         n_writes;
  int unsigned         n_narrow;
  int unsigned         n_unaligned;
  int unsigned         n_fixed;
  int unsigned         n_wrap;
  int unsigned         n_len256;
  int unsigned         n_excl;
  int unsigned         n_packed;
  int unsigned         n_err_exp;

  function new(tb_adapter_cfg cfg, axi_vif_t agent_vif, clk_vif_t acvif, axi_vif_t ni_vif,
               clk_vif_t ncvif);
    this.cfg    = cfg;
    this.acvif  = acvif;
    this.ncvif  = ncvif;
    ref_mem     = new();
    sub_mem     = new();
    seq         = new(cfg);
    mgr         = new(agent_vif, acvif, cfg);
    sub         = new(ni_vif, ncvif, cfg, sub_mem);
    achk        = new(agent_vif, acvif, cfg, ref_mem);
    nchk        = new(ni_vif, ncvif, cfg);
    stop_gen    = 1'b0;
    gen_running = 1'b0;
    in_reset    = 1'b0;
    n_resets    = 0;
    n_launched  = 0;
    n_writes    = 0;
    n_narrow    = 0;
    n_unaligned = 0;
    n_fixed     = 0;
    n_wrap      = 0;
    n_len256    = 0;
    n_excl      = 0;
    n_packed    = 0;
    n_err_exp   = 0;
  endfunction

  task start();
    mgr.run();
    sub.run();
    achk.run();
    nchk.run();
    fork
      watchdog();
    join_none
  endtask

  local task watchdog();
    repeat (cfg.watchdog_cycles) @(posedge acvif.clk);
    tb_adapter_log::error("env", $sformatf(
                          "watchdog: test not finished after %0d agent cycles", cfg.watchdog_cycles
                          ));
    report();
    $display("TEST FAILED");
    $finish;
  endtask

  // Remove completed bursts from the outstanding list.
  local function void reap();
    tb_adapter_burst b;
    while (achk.completed.size() != 0) begin
      b = achk.completed.pop_front();
      foreach (active[k]) begin
        if (active[k] == b) begin
          active.delete(k);
          break;
        end
      end
    end
  endfunction

  local function bit conflicts(tb_adapter_burst b);
    foreach (active[k]) begin
      if ((b.write || active[k].write) && b.overlaps(active[k])) return 1'b1;
    end
    return 1'b0;
  endfunction

  local function void launch(tb_adapter_burst b);
    tb_adapter_conv::convert(b, cfg.agent_bytes, cfg.ni_bytes);
    nchk.expect_burst(b);
    achk.expect_burst(b);
    mgr.push(b);
    active.push_back(b);
    n_launched++;
    if (b.write) n_writes++;
    if ((1 << b.req.size) < cfg.agent_bytes) n_narrow++;
    if (tb_adapter_axi::align(b.req.addr, 1 << b.req.size) != b.req.addr) n_unaligned++;
    if (b.req.burst == BURST_FIXED) n_fixed++;
    if (b.req.burst == BURST_WRAP) n_wrap++;
    if (b.req.len == 255) n_len256++;
    if (b.req.lock) n_excl++;
    if (cfg.agent_bytes < cfg.ni_bytes && b.parts[0].size != b.req.size) n_packed++;
    if (b.write && !tb_adapter_axi::resp_ok(b.exp_bresp)) n_err_exp++;
  endfunction

  // Generate and issue n bursts (at most two per agent cycle) unless stopped by stop_gen.
  task run_traffic(int unsigned n);
    tb_adapter_burst b;
    int unsigned     made;
    int unsigned     tries;
    int unsigned     n_rd;
    int              dir;
    made        = 0;
    gen_running = 1'b1;
    while (made < n && !stop_gen) begin
      @(posedge acvif.clk);
      if (acvif.rst !== 1'b0 || in_reset) continue;
      reap();
      for (int k = 0; k < 2 && made < n; k++) begin
        // A direction at its outstanding limit leaves the draw to the other one.
        n_rd = 0;
        foreach (active[j]) n_rd += active[j].write ? 0 : 1;
        if (n_rd >= cfg.max_outstanding && active.size() - n_rd >= cfg.max_outstanding) break;
        if (n_rd >= cfg.max_outstanding) begin
          if (cfg.write_pct == 0) break;
          dir = 1;
        end else if (active.size() - n_rd >= cfg.max_outstanding) begin
          if (cfg.write_pct >= 100) break;
          dir = 0;
        end else dir = -1;
        tries = 0;
        do begin
          b = seq.next(dir);
          tries++;
        end while (conflicts(
            b
        ) && tries < 16);
        if (conflicts(b)) break;
        launch(b);
        made++;
      end
    end
    gen_running = 1'b0;
  endtask

  function bit idle();
    reap();
    return active.size() == 0 && mgr.idle() && nchk.idle() && sub.idle();
  endfunction

  // Wait until every issued burst has completed.
  task wait_idle(longint unsigned max_cycles = 400_000);
    longint unsigned c;
    c = 0;
    while (!idle()) begin
      @(posedge acvif.clk);
      c++;
      if (c == max_cycles) begin
        tb_adapter_log::error("env", $sformatf(
                              "%0d bursts outstanding after %0d cycles", active.size(), c));
        tb_adapter_log::info(
            "env", $sformatf(
            "idle: driver %b, NI checker %b, subordinate %b", mgr.idle(), nchk.idle(), sub.idle()));
        foreach (active[k]) begin
          if (k < 8) tb_adapter_log::info("env", {"outstanding: ", active[k].str()});
        end
        return;
      end
    end
  endtask

  // Reset of both domains: asserted together (each on its clock), held for hold_slow cycles of
  // the slower clock once both are high (the specification's minimum is 4), released together.
  task do_reset(int unsigned hold_slow = 12);
    int unsigned slow_ps;
    slow_ps = (cfg.agent_period_ps > cfg.noc_period_ps) ? cfg.agent_period_ps : cfg.noc_period_ps;
    in_reset = 1'b1;
    achk.ignore = 1'b1;
    nchk.ignore = 1'b1;
    @(posedge acvif.clk);
    acvif.rst_req <= 1'b1;
    wait (acvif.rst === 1'b1 && ncvif.rst === 1'b1);
    mgr.flush();
    sub.flush();
    achk.flush();
    nchk.flush();
    active.delete();
    #(hold_slow * slow_ps);
    acvif.rst_req <= 1'b0;
    wait (acvif.rst === 1'b0 && ncvif.rst === 1'b0);
    @(posedge acvif.clk);
    achk.ignore = 1'b0;
    nchk.ignore = 1'b0;
    in_reset    = 1'b0;
    n_resets++;
  endtask

  // Agent-side W and R beats per agent_clk cycle over a window.
  task measure(int unsigned window, output real w_rate, output real r_rate);
    achk.m_cycles  = 0;
    achk.m_w       = 0;
    achk.m_r       = 0;
    achk.measuring = 1'b1;
    wait (achk.m_cycles == window);
    achk.measuring = 1'b0;
    w_rate         = real'(achk.m_w) / real'(window);
    r_rate         = real'(achk.m_r) / real'(window);
  endtask

  function void report();
    tb_adapter_log::info("env", $sformatf(
                         "%0d bursts issued: %0d writes, %0d narrow, %0d unaligned",
                         n_launched,
                         n_writes,
                         n_narrow,
                         n_unaligned
                         ));
    tb_adapter_log::info(
        "env", $sformatf(
        "%0d FIXED, %0d WRAP, %0d of 256 beats, %0d exclusive", n_fixed, n_wrap, n_len256, n_excl));
    tb_adapter_log::info(
        "env", $sformatf(
        "%0d packed, %0d write errors expected, %0d resets", n_packed, n_err_exp, n_resets));
    tb_adapter_log::info("env", $sformatf(
                         "completed: %0d reads, %0d writes, %0d R beats",
                         achk.n_rd_done,
                         achk.n_wr_done,
                         achk.n_r_beats
                         ));
    tb_adapter_log::info(
        "env", $sformatf(
        "%0d error responses, %0d bytes compared", achk.n_err_resp, achk.n_bytes_checked));
    tb_adapter_log::info("env", $sformatf(
                         "NI side: %0d AW, %0d W, %0d AR, %0d R, %0d split",
                         nchk.n_aw,
                         nchk.n_w,
                         nchk.n_ar,
                         sub.n_r,
                         nchk.n_split
                         ));
    tb_adapter_log::info("env", $sformatf(
                         "%0d error B sent while W beats of its ID arrived", sub.n_err_b_w_pending
                         ));
  endfunction
endclass
