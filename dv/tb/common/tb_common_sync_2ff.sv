// Test sync_2ff: bsn_sync_2ff at (WIDTH 1, STAGES 2, RESET_VALUE 0) and (WIDTH 4, STAGES 3,
// RESET_VALUE 4'hA).
//
// Synchronous phase: d changes on clk edges at random; q must equal d delayed by exactly STAGES
// cycles (STAGES flops in series), and every edge with rst high loads RESET_VALUE into all
// stages, so q is RESET_VALUE from the first edge of a reset until STAGES edges after its end.
// Resets are applied at random in the middle of traffic.
// Asynchronous phase: d changes at random times between edges and then holds for at least
// STAGES + 2 cycles (the specification allows only such levels through); q must change once,
// to the new value, after STAGES edges plus at most one edge of sampling uncertainty.
module tb_common_sync_2ff (
    input  logic        clk,    // test clock
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned NumCfg = 2;
  localparam int unsigned Widths[NumCfg] = '{1, 4};
  localparam int unsigned StagesCfg[NumCfg] = '{2, 3};
  localparam logic [3:0] ResetValues[NumCfg] = '{4'h0, 4'hA};
  localparam int unsigned SyncCycles = 20_000;
  localparam int unsigned AsyncChanges = 2_000;
  localparam int unsigned ClkPeriodPs = 1000;

  logic        [NumCfg-1:0] cfg_done;
  int unsigned              cfg_errors[NumCfg];

  assign done = &cfg_done;

  always_comb begin
    errors = 0;
    for (int i = 0; i < NumCfg; i++) errors += cfg_errors[i];
  end

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    localparam int unsigned Width = Widths[g];
    localparam int unsigned Stages = StagesCfg[g];
    localparam logic [Width-1:0] ResetValue = ResetValues[g][Width-1:0];

    logic             rst;
    logic [Width-1:0] d;
    logic [Width-1:0] q;

    bsn_sync_2ff #(
        .WIDTH      (Width),
        .STAGES     (Stages),
        .RESET_VALUE(ResetValue)
    ) u_dut (
        .clk(clk),
        .rst(rst),
        .d  (d),
        .q  (q)
    );

    function automatic void fail(string msg);
      cfg_errors[g]++;
      $display("[%0t] ERROR sync_2ff STAGES=%0d: %s", $time, Stages, msg);
    endfunction

    initial begin : p_test
      logic        [Width-1:0] pipe        [Stages];
      logic        [Width-1:0] old_q;
      logic        [Width-1:0] new_d;
      int unsigned             edges;
      int unsigned             change_edge;
      int unsigned             n_resets;

      cfg_done[g]   = 1'b0;
      cfg_errors[g] = 0;
      rst           = 1'b1;
      d             = '0;
      n_resets      = 0;
      wait (run === 1'b1);
      @(posedge clk);
      // Synchronous phase. The model samples the inputs that were driven for this edge.
      for (int unsigned cyc = 0; cyc < SyncCycles; cyc++) begin
        @(posedge clk);
        if (cyc > 0 && q !== pipe[Stages-1])
          fail($sformatf("q=%h, expected %h (cycle %0d)", q, pipe[Stages-1], cyc));
        if (rst) begin
          for (int s = 0; s < Stages; s++) pipe[s] = ResetValue;
        end else begin
          for (int s = Stages - 1; s > 0; s--) pipe[s] = pipe[s-1];
          pipe[0] = d;
        end
        d <= Width'($urandom);
        if (cyc == 0) rst <= 1'b0;
        else if ($urandom_range(999) < 3) begin
          rst <= 1'b1;
          n_resets++;
        end else if ($urandom_range(3) == 0) rst <= 1'b0;
      end
      rst <= 1'b0;
      if (n_resets == 0) fail("no reset in the synchronous phase");
      repeat (Stages + 2) @(posedge clk);
      // Asynchronous phase: changes between edges, at a random point of the period.
      for (int unsigned n = 0; n < AsyncChanges; n++) begin
        old_q = q;
        new_d = Width'($urandom);
        if (new_d == d) new_d = ~d;
        #($urandom_range(ClkPeriodPs / 10, ClkPeriodPs - ClkPeriodPs / 10));
        d           = new_d;
        edges       = 0;
        change_edge = 0;
        repeat (Stages + 2 + $urandom_range(
            3
        )) begin
          @(posedge clk);
          #1;
          edges++;
          if (q !== old_q && change_edge == 0) begin
            change_edge = edges;
            if (q !== new_d) fail($sformatf("q=%h, neither old %h nor new %h", q, old_q, new_d));
          end else if (change_edge != 0 && q !== new_d) fail("q changed twice");
        end
        if (change_edge < Stages || change_edge > Stages + 1)
          fail($sformatf("level crossed after %0d edges, expected %0d (+1)", change_edge, Stages));
      end
      $display(
          "sync_2ff STAGES=%0d WIDTH=%0d: %0d synchronous cycles (%0d resets), %0d level changes",
          Stages, Width, SyncCycles, n_resets, AsyncChanges);
      cfg_done[g] = 1'b1;
    end
  end

endmodule
