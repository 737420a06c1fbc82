// Testbench of the RAM wrappers: bsn_ram_check at the sizes that the design uses.
//
// Sizes: 1024 x 128 (server-mesh reorder buffer, 16 fakeregfile_128x64), 128 x 66 (edge-pair
// width plus sideband, 2 fakeregfile_128x64), 64 x 128 (2 fakeregfile_64x64), 300 x 20 (10
// fakeregfile_32x46, depth not a multiple of the macro) and 64 x 16 (flops). The same bench runs
// against whichever RAM files the build lists: with the ASAP7 wrappers and the macro models of
// dv/tech it checks the tiling, the registered row select and the read-data hold.
// Test: ram_random. Prints TEST PASSED or TEST FAILED; a cycle watchdog fails the test.
module bsn_ram_asap7_tb;

  localparam int unsigned Checks = 5;
  localparam int unsigned WatchdogCycles = 200000;

  logic               clk;
  logic               rst;
  logic  [Checks-1:0] done;
  int                 errors    [Checks];
  string              test_name;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  bsn_ram_check #(
      .WIDTH(128),
      .DEPTH(1024)
  ) u_check_1024x128 (
      .clk   (clk),
      .rst   (rst),
      .done  (done[0]),
      .errors(errors[0])
  );

  bsn_ram_check #(
      .WIDTH(66),
      .DEPTH(128)
  ) u_check_128x66 (
      .clk   (clk),
      .rst   (rst),
      .done  (done[1]),
      .errors(errors[1])
  );

  bsn_ram_check #(
      .WIDTH(128),
      .DEPTH(64)
  ) u_check_64x128 (
      .clk   (clk),
      .rst   (rst),
      .done  (done[2]),
      .errors(errors[2])
  );

  bsn_ram_check #(
      .WIDTH(20),
      .DEPTH(300)
  ) u_check_300x20 (
      .clk   (clk),
      .rst   (rst),
      .done  (done[3]),
      .errors(errors[3])
  );

  bsn_ram_check #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_check_64x16 (
      .clk   (clk),
      .rst   (rst),
      .done  (done[4]),
      .errors(errors[4])
  );

  initial begin
    int total;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "ram_random";
    end
    if (test_name != "ram_random") begin
      $display("ERROR: unknown test %s", test_name);
      $display("TEST FAILED");
      $finish;
    end
    rst = 1'b1;
    repeat (4) @(posedge clk);
    rst = 1'b0;
    fork
      begin
        wait (&done);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("ERROR: watchdog: no completion after %0d cycles", WatchdogCycles);
      end
    join_any
    total = 0;
    for (int unsigned i = 0; i < Checks; i++) begin
      total += errors[i];
    end
    if ((&done) && (total == 0)) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
