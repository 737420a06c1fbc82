// Test fifo: bsn_fifo at DEPTH 2, 3 and 4 (WIDTH 8) against a queue model.
//
// Each depth runs its own random stream of legal pushes and pops, in phases biased towards
// filling, draining and balanced traffic, so that pushes while full together with a pop occur
// often. A reset in the middle of traffic checks that the FIFO empties. Checked in every cycle
// against the model (from the specification: zero-latency read port, no bypass, a push while full
// is legal only with a pop): empty, full, count, and pop_data while not empty. The test also
// requires that the interesting cases occurred (push with pop while full, full, empty).
module tb_common_fifo (
    input  logic        clk,    // test clock
    input  logic        run,    // start the test
    output logic        done,   // test finished
    output int unsigned errors  // number of failed checks
);

  localparam int unsigned Width = 8;
  localparam int unsigned NumCfg = 3;
  localparam int unsigned Depths[NumCfg] = '{2, 3, 4};
  localparam int unsigned Cycles = 40_000;
  localparam int unsigned PhaseCycles = 200;
  localparam int unsigned ResetCycle = Cycles / 2;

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
    logic              push;
    logic [ Width-1:0] push_data;
    logic              full;
    logic              pop;
    logic [ Width-1:0] pop_data;
    logic              empty;
    logic [CountW-1:0] count;

    bsn_fifo #(
        .WIDTH(Width),
        .DEPTH(Depth)
    ) u_dut (
        .clk      (clk),
        .rst      (rst),
        .push     (push),
        .push_data(push_data),
        .full     (full),
        .pop      (pop),
        .pop_data (pop_data),
        .empty    (empty),
        .count    (count)
    );

    function automatic void fail(string msg);
      cfg_errors[g]++;
      $display("[%0t] ERROR fifo DEPTH=%0d: %s", $time, Depth, msg);
    endfunction

    initial begin : p_test
      logic        [Width-1:0] model           [$];
      int unsigned             push_pct;
      int unsigned             pop_pct;
      int unsigned             n_full_push_pop;
      int unsigned             n_full;
      int unsigned             n_empty;
      logic                    do_push;
      logic                    do_pop;
      logic        [Width-1:0] next_data;

      cfg_done[g]     = 1'b0;
      cfg_errors[g]   = 0;
      rst             = 1'b1;
      push            = 1'b0;
      pop             = 1'b0;
      push_data       = '0;
      n_full_push_pop = 0;
      n_full          = 0;
      n_empty         = 0;
      push_pct        = 50;
      pop_pct         = 50;
      next_data       = Width'(g * 16);
      wait (run === 1'b1);
      repeat (3) @(posedge clk);
      rst <= 1'b0;
      @(posedge clk);
      for (int unsigned cyc = 0; cyc < Cycles; cyc++) begin
        @(posedge clk);
        // Outputs before this edge against the model state before this edge.
        if (rst === 1'b0) begin
          if (empty !== (model.size() == 0))
            fail($sformatf("empty=%b, model holds %0d", empty, model.size()));
          if (full !== (model.size() == Depth))
            fail($sformatf("full=%b, model holds %0d", full, model.size()));
          if (count !== CountW'(model.size()))
            fail($sformatf("count=%0d, model holds %0d", count, model.size()));
          if (model.size() != 0 && pop_data !== model[0])
            fail($sformatf("pop_data=%h, expected %h", pop_data, model[0]));
        end
        // The operations driven for this edge.
        if (rst === 1'b1) model.delete();
        else begin
          if (push && model.size() == Depth && pop) n_full_push_pop++;
          if (pop) void'(model.pop_front());
          if (push) model.push_back(push_data);
          if (model.size() == Depth) n_full++;
          if (model.size() == 0) n_empty++;
        end
        // A new traffic mix every phase.
        if (cyc % PhaseCycles == 0) begin
          case ($urandom_range(
              3
          ))
            0: begin
              push_pct = 90;
              pop_pct  = 30;
            end
            1: begin
              push_pct = 30;
              pop_pct  = 90;
            end
            2: begin
              push_pct = 100;
              pop_pct  = 100;
            end
            default: begin
              push_pct = $urandom_range(100);
              pop_pct  = $urandom_range(100);
            end
          endcase
        end
        // Next operations, legal for the state after this edge.
        do_pop  = (model.size() != 0) && ($urandom_range(99) < pop_pct);
        do_push = ($urandom_range(99) < push_pct) && ((model.size() < Depth) || do_pop);
        rst <= (cyc == ResetCycle);
        if (cyc == ResetCycle) begin
          do_push = 1'b0;
          do_pop  = 1'b0;
        end
        push <= do_push;
        pop  <= do_pop;
        if (do_push) begin
          push_data <= next_data;
          next_data = next_data + Width'($urandom_range(1, 3));
        end else push_data <= Width'($urandom);
      end
      if (n_full_push_pop == 0) fail("no push together with a pop while full occurred");
      if (n_full == 0 || n_empty == 0) fail("full or empty never reached");
      $display("fifo DEPTH=%0d: %0d cycles, %0d push+pop while full, %0d full, %0d empty cycles",
               Depth, Cycles, n_full_push_pop, n_full, n_empty);
      cfg_done[g] = 1'b1;
    end
  end

endmodule
