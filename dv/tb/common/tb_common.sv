// Unit testbench of the common cells (top). Written from the common-cell specification only.
//
// One harness module per cell family instantiates its cells (at one or two parameter sets),
// drives them and checks them against a reference model written in the harness. The test named
// by +test= starts its harness; the other harnesses stay idle. Tests: fifo, skid_buf,
// async_fifo, sync_2ff, rst_sync, hs_sync, arb_prio, arb_rr, credit_cnt.
// Clock: clk at 1 GHz for the single-clock cells; the two-clock harnesses make their own clocks.
// A watchdog on clk fails the test when it has not finished within WatchdogCycles cycles.
// Prints one final line TEST PASSED or TEST FAILED, then $finish.
module tb_common;

  localparam int unsigned ClkHalfPs = 500;
  localparam longint unsigned WatchdogCycles = 20_000_000;
  localparam int unsigned NumTests = 9;

  typedef enum int unsigned {
    T_FIFO       = 0,
    T_SKID_BUF   = 1,
    T_ASYNC_FIFO = 2,
    T_SYNC_2FF   = 3,
    T_RST_SYNC   = 4,
    T_HS_SYNC    = 5,
    T_ARB_PRIO   = 6,
    T_ARB_RR     = 7,
    T_CREDIT_CNT = 8
  } test_e;

  logic                           clk;
  logic            [NumTests-1:0] run;
  logic            [NumTests-1:0] done;
  int unsigned                    errors    [NumTests];
  string                          test_name;
  string                          names     [NumTests];
  int                             sel;
  longint unsigned                cycles;

  initial begin
    clk = 1'b0;
    forever #(ClkHalfPs) clk = ~clk;
  end

  // Harnesses, one per cell family (each in its own file).
  tb_common_fifo u_fifo (
      .clk   (clk),
      .run   (run[T_FIFO]),
      .done  (done[T_FIFO]),
      .errors(errors[T_FIFO])
  );

  tb_common_skid_buf u_skid_buf (
      .clk   (clk),
      .run   (run[T_SKID_BUF]),
      .done  (done[T_SKID_BUF]),
      .errors(errors[T_SKID_BUF])
  );

  tb_common_async_fifo u_async_fifo (
      .run   (run[T_ASYNC_FIFO]),
      .done  (done[T_ASYNC_FIFO]),
      .errors(errors[T_ASYNC_FIFO])
  );

  tb_common_sync_2ff u_sync_2ff (
      .clk   (clk),
      .run   (run[T_SYNC_2FF]),
      .done  (done[T_SYNC_2FF]),
      .errors(errors[T_SYNC_2FF])
  );

  tb_common_rst_sync u_rst_sync (
      .clk   (clk),
      .run   (run[T_RST_SYNC]),
      .done  (done[T_RST_SYNC]),
      .errors(errors[T_RST_SYNC])
  );

  tb_common_hs_sync u_hs_sync (
      .run   (run[T_HS_SYNC]),
      .done  (done[T_HS_SYNC]),
      .errors(errors[T_HS_SYNC])
  );

  tb_common_arb_prio u_arb_prio (
      .run   (run[T_ARB_PRIO]),
      .done  (done[T_ARB_PRIO]),
      .errors(errors[T_ARB_PRIO])
  );

  tb_common_arb_rr u_arb_rr (
      .clk   (clk),
      .run   (run[T_ARB_RR]),
      .done  (done[T_ARB_RR]),
      .errors(errors[T_ARB_RR])
  );

  tb_common_credit_cnt u_credit_cnt (
      .clk   (clk),
      .run   (run[T_CREDIT_CNT]),
      .done  (done[T_CREDIT_CNT]),
      .errors(errors[T_CREDIT_CNT])
  );

  // Test selection and the final verdict.
  initial begin
    names[T_FIFO]       = "fifo";
    names[T_SKID_BUF]   = "skid_buf";
    names[T_ASYNC_FIFO] = "async_fifo";
    names[T_SYNC_2FF]   = "sync_2ff";
    names[T_RST_SYNC]   = "rst_sync";
    names[T_HS_SYNC]    = "hs_sync";
    names[T_ARB_PRIO]   = "arb_prio";
    names[T_ARB_RR]     = "arb_rr";
    names[T_CREDIT_CNT] = "credit_cnt";
    run                 = '0;
    sel                 = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    for (int i = 0; i < NumTests; i++) begin
      if (names[i] == test_name) sel = i;
    end
    if (sel < 0) begin
      $display("ERROR: unknown or missing +test=%s", test_name);
      $display("TEST FAILED");
      $finish;
    end
    $display("tb_common: running test %s", test_name);
    // Every harness clears its done flag at time zero, before the first delay.
    #1;
    run[sel] = 1'b1;
    wait (done[sel] === 1'b1);
    if (errors[sel] == 0) $display("TEST PASSED");
    else begin
      $display("%0d errors in test %s", errors[sel], test_name);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Watchdog: a hung harness fails the test.
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles == WatchdogCycles) begin
        $display("ERROR: watchdog: test %s not finished after %0d cycles", test_name, cycles);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

endmodule
