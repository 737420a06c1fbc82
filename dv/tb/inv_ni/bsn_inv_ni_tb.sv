// bsn_inv_ni_tb: unit test of the invalidation NI behind its tile link multiplexer, in both
// shipped configurations at once. Two harnesses run the same test (+test=): server-mesh (128-bit
// flits, 4-flit VCs, node (1,1) of a 4-wide mesh) and edge-pair (64-bit flits, 2-flit VCs, node
// (1,0) of a 2-wide mesh). Tests: inv_basic (zero-wait subordinate, invalidation traffic only),
// inv_random (random readiness, B delays, credit delays, initiator NI traffic on the shared
// link), inv_mux (the initiator NI offering a flit in every cycle, so the multiplexer stalls one
// NI whenever both offer), inv_slow (a slow subordinate: the outstanding limit and whole-packet
// acceptance under backpressure). Prints one final TEST PASSED or TEST FAILED; a cycle watchdog
// fails the test.
module bsn_inv_ni_tb;

  localparam int unsigned Period = 10;
  localparam int unsigned WatchdogCycles = 200_000;

  logic        clk;
  logic        rst;
  logic        done_server;
  logic        done_edge;
  int unsigned err_server;
  int unsigned err_edge;

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = ~clk;
  end

  initial begin
    rst = 1'b1;
    repeat (10) @(posedge clk);
    rst <= 1'b0;
  end

  bsn_inv_ni_harness #(
      .NAME    ("server"),
      .MESH_X  (4),
      .X       (1),
      .Y       (1),
      .FLIT_W  (128),
      .VC_DEPTH(4)
  ) u_server (
      .clk   (clk),
      .rst   (rst),
      .done  (done_server),
      .errors(err_server)
  );

  bsn_inv_ni_harness #(
      .NAME    ("edge"),
      .MESH_X  (2),
      .X       (1),
      .Y       (0),
      .FLIT_W  (64),
      .VC_DEPTH(2)
  ) u_edge (
      .clk   (clk),
      .rst   (rst),
      .done  (done_edge),
      .errors(err_edge)
  );

  initial begin
    @(negedge rst);
    @(posedge clk);
    fork
      begin
        wait (done_server && done_edge);
      end
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("watchdog: test did not finish in %0d cycles", WatchdogCycles);
      end
    join_any
    if (done_server && done_edge && err_server == 0 && err_edge == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("server: done %0d, errors %0d; edge: done %0d, errors %0d", done_server, err_server,
               done_edge, err_edge);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
