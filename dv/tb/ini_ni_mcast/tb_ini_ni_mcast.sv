// Top of the initiator NI multicast test (build ini_ni_mcast).
//
// Function: runs the directed multicast cases of ini_ni_mcast_harness on two configurations at
// once: the server-mesh NI at node (1,1) (128-bit flits, multicast limit 3 beats) and the
// edge-pair NI at node (0,0) (64-bit flits, two-flit unicast headers, limit 1 beat), with their
// configuration packages' multicast window and invalidation nodes. Prints one final line, TEST
// PASSED or TEST FAILED; a cycle watchdog fails the test.
// Latency: none. Handshakes: none.
module tb_ini_ni_mcast;
  import bsn_pkg::*;

  localparam longint WatchdogCycles = 400_000;

  logic        clk;
  logic        rst;
  longint      cycle;
  bit          done_sm;
  bit          done_ep;
  int unsigned errors_sm;
  int unsigned errors_ep;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  ini_ni_mcast_harness #(
      .NAME          ("server_mesh"),
      .MESH_X        (bsn_cfg_server_mesh_pkg::MESH_X),
      .X             (1),
      .Y             (1),
      .FLIT_W        (bsn_cfg_server_mesh_pkg::FLIT_W),
      .VC_DEPTH      (bsn_cfg_server_mesh_pkg::VC_DEPTH),
      .AXI_ID_W      (bsn_cfg_server_mesh_pkg::AXI_ID_W),
      .ROB_ENTRIES   (bsn_cfg_server_mesh_pkg::ROB_ENTRIES),
      .ID_TRK_ENTRIES(bsn_cfg_server_mesh_pkg::ID_TRK_ENTRIES),
      .NUM_REGIONS   (bsn_cfg_server_mesh_pkg::NUM_REGIONS),
      .REGION_TABLE  (bsn_cfg_server_mesh_pkg::REGION_TABLE),
      .NUM_MEM       (bsn_cfg_server_mesh_pkg::NUM_MEM),
      .MEM_NODES     (bsn_cfg_server_mesh_pkg::MEM_NODES),
      .MCAST_BASE    (bsn_cfg_server_mesh_pkg::MCAST_BASE),
      .INV_NODE_MASK (bsn_cfg_server_mesh_pkg::INV_NODE_MASK)
  ) u_sm (
      .clk   (clk),
      .rst   (rst),
      .done  (done_sm),
      .errors(errors_sm)
  );

  ini_ni_mcast_harness #(
      .NAME          ("edge_pair"),
      .MESH_X        (bsn_cfg_edge_pair_pkg::MESH_X),
      .X             (0),
      .Y             (0),
      .FLIT_W        (bsn_cfg_edge_pair_pkg::FLIT_W),
      .VC_DEPTH      (bsn_cfg_edge_pair_pkg::VC_DEPTH),
      .AXI_ID_W      (bsn_cfg_edge_pair_pkg::AXI_ID_W),
      .ROB_ENTRIES   (bsn_cfg_edge_pair_pkg::ROB_ENTRIES),
      .ID_TRK_ENTRIES(bsn_cfg_edge_pair_pkg::ID_TRK_ENTRIES),
      .NUM_REGIONS   (bsn_cfg_edge_pair_pkg::NUM_REGIONS),
      .REGION_TABLE  (bsn_cfg_edge_pair_pkg::REGION_TABLE),
      .NUM_MEM       (bsn_cfg_edge_pair_pkg::NUM_MEM),
      .MEM_NODES     (bsn_cfg_edge_pair_pkg::MEM_NODES),
      .MCAST_BASE    (bsn_cfg_edge_pair_pkg::MCAST_BASE),
      .INV_NODE_MASK (bsn_cfg_edge_pair_pkg::INV_NODE_MASK)
  ) u_ep (
      .clk   (clk),
      .rst   (rst),
      .done  (done_ep),
      .errors(errors_ep)
  );

  initial begin
    rst = 1'b1;
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    while (!(done_sm && done_ep) && cycle < WatchdogCycles) @(posedge clk);
    if (!(done_sm && done_ep)) begin
      $display("ERROR watchdog: did not finish in %0d cycles", WatchdogCycles);
      $display("TEST FAILED");
    end else if (errors_sm + errors_ep != 0) begin
      $display("%0d errors (server_mesh %0d, edge_pair %0d)", errors_sm + errors_ep, errors_sm,
               errors_ep);
      $display("TEST FAILED");
    end else begin
      $display("test mcast: cycles %0d", cycle);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
