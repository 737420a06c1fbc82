// bsn_tb_clk_pair: clock and watchdog harness of a unit testbench with two asynchronous clocks.
// Function: both clocks are low until run is set (the test sets it once it has chosen the
// periods); then clk_a toggles every a_half_ps and clk_b, after a further b_offset_ps, every
// b_half_ps, so that the edges of the two clocks are offset. The half periods are read again at
// every edge. A watchdog counts clk_a cycles from run and fails a test that has not finished
// within WATCHDOG_CYCLES of them: it prints the reason and TEST FAILED and ends the simulation.
// Latency: none. Handshakes: none.
module bsn_tb_clk_pair #(
    parameter longint unsigned WATCHDOG_CYCLES = 1_000_000,
    parameter string           CLK_A_NAME      = "clk_a"
) (
    // Clock settings, written by the test before run is set
    input  bit          run,
    input  int unsigned a_half_ps,
    input  int unsigned b_half_ps,
    input  int unsigned b_offset_ps,
    // Clocks
    output logic        clk_a,
    output logic        clk_b
);

  initial begin : p_clk_a
    clk_a = 1'b0;
    wait (run);
    forever begin
      #(a_half_ps);
      clk_a = ~clk_a;
    end
  end

  initial begin : p_clk_b
    clk_b = 1'b0;
    wait (run);
    #(b_offset_ps);
    forever begin
      #(b_half_ps);
      clk_b = ~clk_b;
    end
  end

  // Watchdog: a hung test fails.
  initial begin : p_watchdog
    longint unsigned cycles;
    cycles = 0;
    wait (run);
    forever begin
      @(posedge clk_a);
      cycles++;
      if (cycles == WATCHDOG_CYCLES) begin
        $display("ERROR watchdog: test not finished after %0d %s cycles", cycles, CLK_A_NAME);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

endmodule
