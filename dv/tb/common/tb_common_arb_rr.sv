// Test arb_rr: bsn_arb_rr at N = 4 and N = 5.
//
// Reference pointer model from the specification: a one-hot pointer reset to position 0; the
// grant is the first request at or above the pointer, wrapping; with update high and a non-zero
// grant the pointer moves to the position after the granted one.
// - fairness: after reset, all requesting with update high: the grants run 0, 1, .., N-1 and
//   every window of N consecutive cycles grants each requester exactly once;
// - random: request densities from sparse to full, update at random (also low while requests
//   are present), resets in the middle; gnt compared with the model in every cycle;
// - bound: in the random phase, with update high whenever a request is present, a request held
//   high is granted within N arbitrations.
module tb_common_arb_rr (
    input  logic        clk,    // test clock
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned NumCfg = 2;
  localparam int unsigned Ns[NumCfg] = '{4, 5};
  localparam int unsigned FairCycles = 400;
  localparam int unsigned RandCycles = 30_000;
  localparam int unsigned PhaseCycles = 300;

  logic        [NumCfg-1:0] cfg_done;
  int unsigned              cfg_errors[NumCfg];

  assign done = &cfg_done;

  always_comb begin
    errors = 0;
    for (int i = 0; i < NumCfg; i++) errors += cfg_errors[i];
  end

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    localparam int unsigned N = Ns[g];

    logic         rst;
    logic [N-1:0] req;
    logic         update;
    logic [N-1:0] gnt;

    bsn_arb_rr #(
        .N(N)
    ) u_dut (
        .clk   (clk),
        .rst   (rst),
        .req   (req),
        .update(update),
        .gnt   (gnt)
    );

    function automatic void fail(string msg);
      cfg_errors[g]++;
      $display("[%0t] ERROR arb_rr N=%0d: %s", $time, N, msg);
    endfunction

    // Reference grant: first request at or above the pointer position, wrapping.
    function automatic logic [N-1:0] ref_grant(logic [N-1:0] r, int unsigned ptr);
      for (int unsigned k = 0; k < N; k++) begin
        if (r[(ptr+k)%N]) return N'(1) << ((ptr + k) % N);
      end
      return '0;
    endfunction

    function automatic int unsigned index_of(logic [N-1:0] onehot);
      for (int unsigned i = 0; i < N; i++) begin
        if (onehot[i]) return i;
      end
      return 0;
    endfunction

    initial begin : p_test
      int unsigned         ptr;
      logic        [N-1:0] expected;
      int unsigned         history       [$];
      int unsigned         seen          [N];
      int unsigned         wait_cnt      [N];
      int unsigned         density;
      int unsigned         update_pct;
      bit                  strict_update;
      int unsigned         n_resets;
      logic        [N-1:0] held;

      cfg_done[g]   = 1'b0;
      cfg_errors[g] = 0;
      rst           = 1'b1;
      req           = '0;
      update        = 1'b0;
      ptr           = 0;
      n_resets      = 0;
      wait (run === 1'b1);
      repeat (2) @(posedge clk);
      rst    <= 1'b0;
      req    <= '1;
      update <= 1'b1;
      // Fairness: all requesting, update high in every cycle.
      for (int unsigned cyc = 0; cyc < FairCycles; cyc++) begin
        @(posedge clk);
        expected = ref_grant(req, ptr);
        if (gnt !== expected) fail($sformatf("fairness: gnt=%b, expected %b", gnt, expected));
        if (cyc < N && gnt !== (N'(1) << cyc))
          fail($sformatf("grant %0d after reset: %b", cyc, gnt));
        history.push_back(index_of(gnt));
        if (history.size() > N) void'(history.pop_front());
        if (history.size() == N) begin
          foreach (seen[i]) seen[i] = 0;
          foreach (history[i]) seen[history[i]]++;
          foreach (seen[i]) begin
            if (seen[i] != 1)
              fail($sformatf("requester %0d granted %0d times in %0d cycles", i, seen[i], N));
          end
        end
        if (expected != 0) ptr = (index_of(expected) + 1) % N;
      end
      // Random requests and updates, with resets.
      foreach (wait_cnt[i]) wait_cnt[i] = 0;
      density       = 50;
      update_pct    = 100;
      strict_update = 1'b1;
      held          = '0;
      for (int unsigned cyc = 0; cyc < RandCycles; cyc++) begin
        @(posedge clk);
        if (rst) begin
          ptr = 0;
          foreach (wait_cnt[i]) wait_cnt[i] = 0;
        end else begin
          expected = ref_grant(req, ptr);
          if (gnt !== expected)
            fail($sformatf(
                 "req=%b ptr=%0d update=%b: gnt=%b, expected %b", req, ptr, update, gnt, expected));
          // Bound: with update in every cycle with requests, a held request waits < N cycles.
          for (int unsigned i = 0; i < N; i++) begin
            if (req[i] && !gnt[i]) wait_cnt[i]++;
            else wait_cnt[i] = 0;
            if (strict_update && wait_cnt[i] >= N)
              fail($sformatf("requester %0d held for %0d cycles without a grant", i, wait_cnt[i]));
          end
          if (update && expected != 0) ptr = (index_of(expected) + 1) % N;
        end
        if (cyc % PhaseCycles == 0) begin
          density       = $urandom_range(5, 100);
          strict_update = ($urandom_range(1) == 0);
          update_pct    = strict_update ? 100 : $urandom_range(10, 90);
          foreach (wait_cnt[i]) wait_cnt[i] = 0;
        end
        // Requests are held until granted in strict phases (as a requester would), random else.
        for (int unsigned i = 0; i < N; i++) begin
          if (strict_update && req[i] && !gnt[i] && !rst) held[i] = 1'b1;
          else held[i] = ($urandom_range(99) < density);
        end
        req    <= held;
        update <= ($urandom_range(99) < update_pct);
        if ($urandom_range(999) == 0) begin
          rst <= 1'b1;
          n_resets++;
        end else rst <= 1'b0;
      end
      $display("arb_rr N=%0d: %0d fairness cycles, %0d random cycles, %0d resets", N, FairCycles,
               RandCycles, n_resets);
      cfg_done[g] = 1'b1;
    end
  end

endmodule
