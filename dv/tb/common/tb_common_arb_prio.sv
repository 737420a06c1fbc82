// Test arb_prio: bsn_arb_prio at N = 4 and N = 5, exhaustive.
//
// Every req value (2**N) is applied with every prio value of the contract: zero (behaves as
// position 0) and each one-hot position. The grant is compared with a reference search written
// from the specification: the first requesting position at or above the priority position,
// wrapping around; zero only when req is zero. The reference is a linear search, unlike the
// design's prefix-OR network.
module tb_common_arb_prio (
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned NumCfg = 2;
  localparam int unsigned Ns[NumCfg] = '{4, 5};
  localparam int unsigned MaxN = 5;

  logic        [NumCfg-1:0] cfg_done;
  int unsigned              cfg_errors[NumCfg];

  assign done = &cfg_done;

  always_comb begin
    errors = 0;
    for (int i = 0; i < NumCfg; i++) errors += cfg_errors[i];
  end

  // Reference: search from the priority position upward, wrapping.
  function automatic logic [MaxN-1:0] ref_grant(int unsigned n, logic [MaxN-1:0] req,
                                                logic [MaxN-1:0] prio);
    int unsigned start;
    start = 0;
    for (int unsigned i = 0; i < n; i++) begin
      if (prio[i]) start = i;
    end
    for (int unsigned k = 0; k < n; k++) begin
      if (req[(start+k)%n]) return MaxN'(1) << ((start + k) % n);
    end
    return '0;
  endfunction

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    localparam int unsigned N = Ns[g];

    logic [N-1:0] req;
    logic [N-1:0] prio;
    logic [N-1:0] gnt;

    bsn_arb_prio #(
        .N(N)
    ) u_dut (
        .req (req),
        .prio(prio),
        .gnt (gnt)
    );

    initial begin : p_test
      logic        [MaxN-1:0] expected;
      int unsigned            n_checked;

      cfg_done[g]   = 1'b0;
      cfg_errors[g] = 0;
      n_checked     = 0;
      req           = '0;
      prio          = '0;
      wait (run === 1'b1);
      for (int unsigned r = 0; r < (1 << N); r++) begin
        for (int p = -1; p < int'(N); p++) begin
          req  = N'(r);
          prio = (p < 0) ? '0 : (N'(1) << p);
          #10;
          expected = ref_grant(N, MaxN'(req), MaxN'(prio));
          n_checked++;
          if (gnt !== expected[N-1:0]) begin
            cfg_errors[g]++;
            $display("[%0t] ERROR arb_prio N=%0d: req=%b prio=%b gnt=%b, expected %b", $time, N,
                     req, prio, gnt, expected[N-1:0]);
          end
        end
      end
      $display("arb_prio N=%0d: %0d req/prio pairs checked", N, n_checked);
      cfg_done[g] = 1'b1;
    end
  end

endmodule
