// Test credit_cnt: bsn_credit_cnt at DEPTH 4 and DEPTH 1.
//
// Random legal dec and inc (dec only with credits left; inc only below DEPTH unless dec is also
// high), in phases that drain to zero, fill to DEPTH and hover, with resets in the middle.
// Counter model from the specification: reset to DEPTH, minus dec, plus inc, unchanged when both;
// checked every cycle: count equals the model and avail equals (count != 0). The test also
// requires that zero, DEPTH, and dec together with inc at DEPTH and at 1 occurred.
module tb_common_credit_cnt (
    input  logic        clk,    // test clock
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned NumCfg = 2;
  localparam int unsigned Depths[NumCfg] = '{4, 1};
  localparam int unsigned Cycles = 30_000;
  localparam int unsigned PhaseCycles = 100;

  logic        [NumCfg-1:0] cfg_done;
  int unsigned              cfg_errors[NumCfg];

  assign done = &cfg_done;

  always_comb begin
    errors = 0;
    for (int i = 0; i < NumCfg; i++) errors += cfg_errors[i];
  end

  for (genvar g = 0; g < NumCfg; g++) begin : g_cfg
    localparam int unsigned Depth = Depths[g];
    localparam int unsigned CountW = $clog2(Depth + 1);

    logic              rst;
    logic              dec;
    logic              inc;
    logic [CountW-1:0] count;
    logic              avail;

    bsn_credit_cnt #(
        .DEPTH(Depth)
    ) u_dut (
        .clk  (clk),
        .rst  (rst),
        .dec  (dec),
        .inc  (inc),
        .count(count),
        .avail(avail)
    );

    function automatic void fail(string msg);
      cfg_errors[g]++;
      $display("[%0t] ERROR credit_cnt DEPTH=%0d: %s", $time, Depth, msg);
    endfunction

    initial begin : p_test
      int unsigned model;
      int unsigned dec_pct;
      int unsigned inc_pct;
      int unsigned n_zero;
      int unsigned n_full;
      int unsigned n_both_one;
      int unsigned n_both_full;
      logic        do_dec;
      logic        do_inc;

      cfg_done[g]   = 1'b0;
      cfg_errors[g] = 0;
      rst           = 1'b1;
      dec           = 1'b0;
      inc           = 1'b0;
      model         = Depth;
      n_zero        = 0;
      n_full        = 0;
      n_both_one    = 0;
      n_both_full   = 0;
      dec_pct       = 50;
      inc_pct       = 50;
      wait (run === 1'b1);
      repeat (2) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
        @(posedge clk);
        if (count !== CountW'(model)) fail($sformatf("count=%0d, expected %0d", count, model));
        if (avail !== (model != 0)) fail($sformatf("avail=%b with count %0d", avail, model));
        if (rst) model = Depth;
        else begin
          if (dec && inc && model == 1) n_both_one++;
          if (dec && inc && model == Depth) n_both_full++;
          if (dec && !inc) model--;
          else if (inc && !dec) model++;
        end
        if (model == 0) n_zero++;
        if (model == Depth) n_full++;
        if (cyc % PhaseCycles == 0) begin
          case ($urandom_range(
              2
          ))
            0: begin
              dec_pct = 80;
              inc_pct = 30;
            end
            1: begin
              dec_pct = 30;
              inc_pct = 80;
            end
            default: begin
              dec_pct = $urandom_range(100);
              inc_pct = $urandom_range(100);
            end
          endcase
        end
        do_dec = (model != 0) && ($urandom_range(99) < dec_pct);
        do_inc = ($urandom_range(99) < inc_pct) && ((model < Depth) || do_dec);
        dec <= do_dec;
        inc <= do_inc;
        rst <= ($urandom_range(1999) == 0);
      end
      if (n_zero == 0 || n_full == 0) fail("zero or DEPTH never reached");
      if (n_both_full == 0 || (Depth > 1 && n_both_one == 0))
        fail("dec together with inc not seen at count DEPTH and at count 1");
      $display("credit_cnt DEPTH=%0d: %0d cycles, %0d at zero, %0d at DEPTH", Depth, Cycles,
               n_zero, n_full);
      cfg_done[g] = 1'b1;
    end
  end

endmodule
