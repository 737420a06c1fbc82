// Congestion monitor testbench top: bsn_cong_mon at VC_DEPTH 4 (server-mesh) and 2 (edge-pair),
// each driven and checked cycle by cycle by a bsn_cong_agent against the reference model, and
// the test named by +test=<name> (directed, random, reset_traffic). +seed=N seeds the random
// stimulus. The bench prints one final line TEST PASSED or TEST FAILED.
module bsn_cong_mon_tb
  import bsn_pkg::*;
  import bsn_cong_mon_tb_pkg::*;
();
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NumCfg = 2;
  localparam int unsigned Depths[NumCfg] = '{4, 2};
  localparam longint MaxCycles = 400_000;

  logic          clk;
  bsn_cong_agent agents  [$];
  bit            started;
  longint        cycle;

  initial clk = 1'b0;
  always #0.8 clk = ~clk;

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    bsn_cong_mon_tb_if u_if (.clk(clk));

    bsn_cong_mon #(
        .VC_DEPTH(Depths[g])
    ) u_dut (
        .clk       (clk),
        .rst       (u_if.rst),
        .ts        (u_if.ts),
        .crd_take  (u_if.crd_take),
        .crd_ret   (u_if.crd_ret),
        .cong_base (u_if.cong_base),
        .cong_value(u_if.cong_value)
    );

    initial begin
      bsn_cong_agent a;
      a              = new($sformatf("cong_mon[%0d]", g), u_if, Depths[g]);
      u_if.rst       = 1'b1;
      u_if.ts        = '0;
      u_if.crd_take  = '0;
      u_if.crd_ret   = '0;
      u_if.cong_base = cong_t'(CONG_BASE_RESET);
      #0.05;
      agents.push_back(a);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (started) foreach (agents[i]) agents[i].tick();
    if (cycle > MaxCycles) begin
      tb_error($sformatf("test watchdog: %0d cycles", MaxCycles));
      finish();
    end
  end

  function automatic void finish();
    foreach (agents[i]) $display("%s: %0d cycles checked", agents[i].name, agents[i].n_checks);
    if (tb_errors == 0) $display("TEST PASSED");
    else begin
      $display("%0d errors", tb_errors);
      $display("TEST FAILED");
    end
    $finish;
  endfunction

  initial begin
    string            name;
    int unsigned      seed;
    bsn_cong_mon_test t;
    cycle = 0;
    #0.1;
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    if (!$value$plusargs("test=%s", name)) name = "random";
    $display("bsn_cong_mon_tb: VC_DEPTH 4 and 2, test %s", name);
    case (name)
      "directed": begin
        bsn_cong_mon_test_directed c;
        c = new(agents);
        t = c;
      end
      "random": begin
        bsn_cong_mon_test_random c;
        c = new(agents);
        t = c;
      end
      "reset_traffic": begin
        bsn_cong_mon_test_reset_traffic c;
        c = new(agents);
        t = c;
      end
      default: begin
        tb_error($sformatf("unknown test %s", name));
        finish();
      end
    endcase
    started = 1'b1;
    // Reset of 4 cycles: every monitor starts from its reset state.
    foreach (agents[i]) agents[i].nxt_rst = 1'b1;
    agents[0].wait_cycles(4);
    foreach (agents[i]) agents[i].nxt_rst = 1'b0;
    agents[0].wait_cycles(2);
    t.run();
    finish();
  end

endmodule
