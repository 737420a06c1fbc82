// Test rst_sync: bsn_rst_sync at STAGES 2 and 3.
//
// rst_n_in is driven asynchronously (changes at random points between clk edges) with low and
// high periods of random length, from one cycle up to many. Checked from the specification:
// - power-up: with rst_n_in low from time zero, rst is 1 (known) once STAGES edges have passed;
// - every edge: rst equals the inverted rst_n_in as sampled STAGES edges earlier (rst_n_in
//   shifted through STAGES flops, rst the inverted last stage), so rst rises within STAGES
//   cycles of rst_n_in falling and falls STAGES cycles after rst_n_in rises;
// - each change of rst comes exactly STAGES edges after a change of rst_n_in, and rst never
//   changes otherwise (no glitch while rst_n_in is stable).
module tb_common_rst_sync (
    input  logic        clk,    // test clock
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned NumCfg = 2;
  localparam int unsigned StagesCfg[NumCfg] = '{2, 3};
  localparam int unsigned Changes = 3_000;
  localparam int unsigned ClkPeriodPs = 1000;

  logic        [NumCfg-1:0] cfg_done;
  int unsigned              cfg_errors[NumCfg];

  assign done = &cfg_done;

  always_comb begin
    errors = 0;
    for (int i = 0; i < NumCfg; i++) errors += cfg_errors[i];
  end

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    localparam int unsigned Stages = StagesCfg[g];

    logic rst_n_in;
    logic rst;
    bit   stim_done;

    bsn_rst_sync #(
        .STAGES(Stages)
    ) u_dut (
        .clk     (clk),
        .rst_n_in(rst_n_in),
        .rst     (rst)
    );

    function automatic void fail(string msg);
      cfg_errors[g]++;
      $display("[%0t] ERROR rst_sync STAGES=%0d: %s", $time, Stages, msg);
    endfunction

    // Stimulus: rst_n_in low from time zero, then random asynchronous changes.
    initial begin : p_stim
      rst_n_in  = 1'b0;
      stim_done = 1'b0;
      wait (run === 1'b1);
      repeat (Stages + 3) @(posedge clk);
      for (int unsigned n = 0; n < Changes; n++) begin
        // Hold for 1 to 12 cycles, then change between two edges.
        repeat ($urandom_range(1, 12)) @(posedge clk);
        #($urandom_range(ClkPeriodPs / 10, ClkPeriodPs - ClkPeriodPs / 10));
        rst_n_in = ~rst_n_in;
      end
      repeat (Stages + 3) @(posedge clk);
      stim_done = 1'b1;
    end

    // Checker: samples just after each edge.
    initial begin : p_check
      logic        sampled       [Stages];
      logic        prev_rst;
      logic        prev_in;
      int unsigned edge_idx;
      int unsigned in_change_edge[     $];
      int unsigned n_assert;
      int unsigned n_deassert;

      cfg_done[g]   = 1'b0;
      cfg_errors[g] = 0;
      edge_idx      = 0;
      n_assert      = 0;
      n_deassert    = 0;
      prev_in       = 1'b0;
      wait (run === 1'b1);
      // Power-up: after STAGES edges with rst_n_in low, rst is known and high.
      repeat (Stages) @(posedge clk);
      #1;
      if (rst !== 1'b1) fail($sformatf("rst=%b after %0d cycles of rst_n_in low", rst, Stages));
      for (int s = 0; s < Stages; s++) sampled[s] = 1'b0;
      prev_rst = rst;
      while (!stim_done) begin
        @(posedge clk);
        // rst_n_in never changes at an edge, so its value now is the value the flops sample.
        for (int s = Stages - 1; s > 0; s--) sampled[s] = sampled[s-1];
        sampled[0] = rst_n_in;
        edge_idx++;
        if (rst_n_in !== prev_in) in_change_edge.push_back(edge_idx);
        prev_in = rst_n_in;
        #1;
        if (rst !== ~sampled[Stages-1])
          fail($sformatf("rst=%b, expected %b", rst, ~sampled[Stages-1]));
        if (rst !== prev_rst) begin
          if (rst) n_assert++;
          else n_deassert++;
          if (in_change_edge.size() == 0) fail("rst changed without a change of rst_n_in");
          else if (edge_idx - in_change_edge[0] + 1 != Stages)
            fail($sformatf(
                 "rst changed %0d edges after rst_n_in, expected %0d",
                 edge_idx - in_change_edge[0] + 1,
                 Stages
                 ));
        end
        // Input changes whose effect is due by now leave the list (pulses may cancel out).
        while (in_change_edge.size() != 0 && edge_idx - in_change_edge[0] + 1 >= Stages)
        void'(in_change_edge.pop_front());
        prev_rst = rst;
      end
      if (n_assert == 0 || n_deassert == 0) fail("reset assertion or deassertion not seen");
      $display("rst_sync STAGES=%0d: %0d input changes, %0d assertions, %0d deassertions seen",
               Stages, Changes, n_assert, n_deassert);
      cfg_done[g] = 1'b1;
    end
  end

endmodule
