// Bring-up test of bsn_axi_adapter: every shipped width pair and clocking, plus two more.
//
// Instances (agent width -> NI width, clocking): 128->128 async, 64->128 async, 64->64 sync,
// 128->64 sync, 32->64 async (the shipped uses), 32->128 async and 128->64 async. agent_clk runs
// at 400 MHz, noc_clk at 625 MHz; a synchronous instance runs both sides on noc_clk. Each has
// an agent-side manager with a reference memory and an NI-side subordinate memory model; the
// bound checker runs on every adapter.
// Tests (+test=): adapter_rand (random traffic, backpressure, reordered and interleaved
// responses, DECERR), adapter_edge (directed corner bursts, then random), adapter_rate (streaming throughput on the narrower port, printed as
// MEASURE lines; fails below 0.95 beats per cycle). Prints one TEST PASSED or TEST FAILED.
module bsn_adapter_smoke_tb;
  import bsn_adapter_smoke_pkg::*;

  localparam int unsigned NumCfg = 7;
  localparam int unsigned IdW = 4;
  localparam int unsigned AgentWs[NumCfg] = '{128, 64, 64, 128, 32, 32, 128};
  localparam int unsigned NiWs[NumCfg] = '{128, 128, 64, 64, 64, 128, 64};
  localparam bit Syncs[NumCfg] = '{0, 0, 1, 1, 0, 0, 0};
  localparam longint unsigned WatchdogCycles = 3_000_000;
  localparam real MinRate = 0.95;

  logic                     agent_clk = 1'b0;
  logic                     noc_clk = 1'b0;
  logic                     rst = 1'b1;
  bit                       start = 1'b0;
  int unsigned              mode;
  int unsigned              phases;
  bit          [NumCfg-1:0] done;
  string                    test;

  always #1250 agent_clk = ~agent_clk;
  always #800 noc_clk = ~noc_clk;

  for (genvar c = 0; c < NumCfg; c++) begin : g_cfg
    localparam int unsigned AW = AgentWs[c];
    localparam int unsigned NW = NiWs[c];
    logic a_clk;
    logic a_rst = 1'b1;
    logic n_rst = 1'b1;

    bsn_axi_if #(
        .ADDR_W(40),
        .DATA_W(AW),
        .ID_W  (IdW)
    ) agent ();
    bsn_axi_if #(
        .ADDR_W(40),
        .DATA_W(NW),
        .ID_W  (IdW)
    ) ni ();

    assign a_clk = Syncs[c] ? noc_clk : agent_clk;

    // Resets synchronous to their clocks, released together.
    always @(posedge a_clk) a_rst <= rst;
    always @(posedge noc_clk) n_rst <= rst;

    bsn_axi_adapter #(
        .AGENT_W(AW),
        .NI_W   (NW),
        .ID_W   (IdW),
        .SYNC   (Syncs[c])
    ) u_dut (
        .agent_clk(a_clk),
        .agent_rst(a_rst),
        .agent    (agent),
        .noc_clk  (noc_clk),
        .noc_rst  (n_rst),
        .ni       (ni)
    );

    bsn_adapter_smoke_mgr #(
        .DATA_W(AW),
        .ID_W  (IdW)
    ) u_mgr (
        .clk   (a_clk),
        .rst   (a_rst),
        .start (start),
        .mode  (mode),
        .phases(phases),
        .done  (done[c]),
        .axi   (agent)
    );

    bsn_adapter_smoke_sub #(
        .DATA_W(NW),
        .ID_W  (IdW)
    ) u_sub (
        .clk   (noc_clk),
        .rst   (n_rst),
        .stress(mode != 1),
        .axi   (ni)
    );
  end

  // Beats per cycle of the clock that limits the narrower port: the agent port when it is the
  // narrower or both are equal; the NI port otherwise, per cycle of the slower of noc_clk and
  // the converter's clock (a downsizer converts on agent_clk).
  function automatic real rate(longint unsigned beats, longint unsigned first,
                               longint unsigned last, real scale);
    return (beats < 2) ? 0.0 : real'(beats) / (real'(last - first + 1) * scale);
  endfunction

  task automatic report_one(int c, longint unsigned wb, longint unsigned wf, longint unsigned wl,
                            longint unsigned rb, longint unsigned rf, longint unsigned rl);
    bit  ni_side = AgentWs[c] > NiWs[c];
    real scale = (ni_side && !Syncs[c]) ? (1600.0 / 2500.0) : 1.0;
    real w = rate(wb, wf, wl, scale);
    real r = rate(rb, rf, rl, scale);
    $display("MEASURE adapter %0d->%0d %s: W %.3f R %.3f beats per %s cycle on the %s port",
             AgentWs[c], NiWs[c], Syncs[c] ? "sync" : "async", w, r,
             (Syncs[c] || !ni_side) ? "port clock" : "agent_clk", ni_side ? "NI" : "agent");
    if ((w < MinRate) || (r < MinRate))
      fail($sformatf("throughput below %.2f at %0d->%0d", MinRate, AgentWs[c], NiWs[c]));
  endtask

  // The NI port is measured where the agent is wider (the downsizer's narrow side).
  for (genvar c = 0; c < NumCfg; c++) begin : g_rate
    task automatic report();
      if (AgentWs[c] > NiWs[c])
        report_one(c, g_cfg[c].u_sub.w_beats, g_cfg[c].u_sub.w_first, g_cfg[c].u_sub.w_last_cycle,
                   g_cfg[c].u_sub.r_beats, g_cfg[c].u_sub.r_first, g_cfg[c].u_sub.r_last_cycle);
      else
        report_one(c, g_cfg[c].u_mgr.w_beats, g_cfg[c].u_mgr.w_first, g_cfg[c].u_mgr.w_last_cycle,
                   g_cfg[c].u_mgr.r_beats, g_cfg[c].u_mgr.r_first, g_cfg[c].u_mgr.r_last_cycle);
    endtask

    // Zero-load read latency (the first read of the rate test follows an idle system): AR from
    // the agent handshake to the NI valid, R from the NI valid to the agent valid.
    task automatic latency();
      real ar_ns = (g_cfg[c].u_sub.t_ar_seen - g_cfg[c].u_mgr.t_ar_hs) / 1000.0;
      real r_ns = (g_cfg[c].u_mgr.t_r_seen - g_cfg[c].u_sub.t_r_out) / 1000.0;
      $display("MEASURE adapter %0d->%0d %s: zero-load AR %.1f ns, R %.1f ns", AgentWs[c], NiWs[c],
               Syncs[c] ? "sync" : "async", ar_ns, r_ns);
    endtask

    task automatic traffic();
      $display("INFO adapter %0d->%0d %s: %0d/%0d agent W/R beats, %0d/%0d NI W/R beats",
               AgentWs[c], NiWs[c], Syncs[c] ? "sync" : "async", g_cfg[c].u_mgr.w_beats,
               g_cfg[c].u_mgr.r_beats, g_cfg[c].u_sub.w_beats, g_cfg[c].u_sub.r_beats);
    endtask
  end

  task automatic report_all(bit rates);
    if (rates) begin
      g_rate[0].report();
      g_rate[1].report();
      g_rate[2].report();
      g_rate[3].report();
      g_rate[4].report();
      g_rate[5].report();
      g_rate[6].report();
      g_rate[0].latency();
      g_rate[1].latency();
      g_rate[2].latency();
      g_rate[3].latency();
      g_rate[4].latency();
      g_rate[5].latency();
      g_rate[6].latency();
    end
    g_rate[0].traffic();
    g_rate[1].traffic();
    g_rate[2].traffic();
    g_rate[3].traffic();
    g_rate[4].traffic();
    g_rate[5].traffic();
    g_rate[6].traffic();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "adapter_rand";
    if (test == "adapter_rand") begin
      mode   = 0;
      phases = 8;
    end else if (test == "adapter_rate") begin
      mode   = 1;
      phases = 0;
    end else if (test == "adapter_edge") begin
      mode   = 2;
      phases = 2;
    end else begin
      $display("ERROR: unknown test %s", test);
      $display("TEST FAILED");
      $finish;
    end
    repeat (12) @(posedge agent_clk);
    rst = 1'b0;
    repeat (4) @(posedge agent_clk);
    start = 1'b1;
    wait (done == '1);
    repeat (20) @(posedge noc_clk);
    report_all(mode == 1);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  // Watchdog in noc_clk cycles.
  initial begin
    repeat (WatchdogCycles) @(posedge noc_clk);
    $display("ERROR: watchdog expired, done = %b", done);
    $display("TEST FAILED");
    $finish;
  end

endmodule
