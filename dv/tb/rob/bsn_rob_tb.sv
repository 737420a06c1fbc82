// bsn_rob_tb: unit testbench top of the response reorder buffer bsn_rob. The parameters are
// the unit's (set per build with -G). The test is chosen with +test=<name>; it prints one final
// TEST PASSED or TEST FAILED line and ends the simulation. The bound checkers of the unit and of
// the common cells come with the build's file lists.
// Latency: none. Handshakes: the allocation request of the testbench is gated with free_valid
// here, so alloc_valid is only ever high with free_valid, as an initiator NI drives it.
module bsn_rob_tb #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned FLIT_W  = 128,
    parameter int unsigned ID_W    = 8,
    parameter int unsigned STREAMS = 16
);
  import bsn_pkg::*;
  import bsn_rob_tb_pkg::*;

  logic clk;

  bsn_rob_if #(
      .ENTRIES(ENTRIES),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) slot_if ();
  bsn_link_if #(.FLIT_W(FLIT_W)) net_if ();
  bsn_rob_tb_if #(
      .FLIT_W(FLIT_W),
      .ID_W  (ID_W)
  ) tb_if (
      .clk(clk)
  );

  assign slot_if.alloc_valid  = tb_if.alloc_req && slot_if.free_valid;
  // The bench runs without the response timeout: the taking of a part's W beats only decides
  // when an expired write completes, so the bench reports none.
  assign slot_if.wtaken_valid = 1'b0;
  assign slot_if.wtaken_slot  = '0;

  bsn_rob #(
      .ENTRIES(ENTRIES),
      .FLIT_W (FLIT_W),
      .ID_W   (ID_W),
      .STREAMS(STREAMS)
  ) u_dut (
      .clk   (clk),
      .rst   (tb_if.rst),
      .slot  (slot_if.rob),
      .net_in(net_if.rx),
      .rid   (tb_if.rid),
      .rdata (tb_if.rdata),
      .rresp (tb_if.rresp),
      .rlast (tb_if.rlast),
      .rvalid(tb_if.rvalid),
      .rready(tb_if.rready),
      .bid   (tb_if.bid),
      .bresp (tb_if.bresp),
      .bvalid(tb_if.bvalid),
      .bready(tb_if.bready)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    bsn_rob_tb_cfg                                                                        cfg;
    bsn_rob_tb_port #(.ENTRIES(ENTRIES), .FLIT_W(FLIT_W), .ID_W(ID_W), .STREAMS(STREAMS)) port;
    bsn_rob_tb_env                                                                        env;
    bsn_rob_tb_test                                                                       test;
    string                                                                                name;
    cfg  = new(ENTRIES, FLIT_W, ID_W, STREAMS);
    port = new(slot_if, net_if, tb_if);
    env  = new(cfg, port);
    port.put_rst(1'b1);
    port.put_alloc(1'b0, 1'b0, 0, 0, 0, 1'b0, 1'b0, 1);
    port.put_lerr(1'b0, 0);
    port.put_flit(1'b0, FLIT_BODY, VC_RSP_ESCAPE, '0, '0);
    port.put_ready(1'b0, 1'b0);
    if (!$value$plusargs("test=%s", name)) name = "random_ooo";
    case (name)
      "same_id_reversed": begin
        bsn_rob_tb_test_same_id_reversed t;
        t    = new(env);
        test = t;
      end
      "random_ooo": begin
        bsn_rob_tb_test_random_ooo t;
        t    = new(env);
        test = t;
      end
      "r_backpressure": begin
        bsn_rob_tb_test_r_backpressure t;
        t    = new(env);
        test = t;
      end
      "b_gather": begin
        bsn_rob_tb_test_b_gather t;
        t    = new(env);
        test = t;
      end
      "write_merge": begin
        bsn_rob_tb_test_write_merge t;
        t    = new(env);
        test = t;
      end
      "local_decerr": begin
        bsn_rob_tb_test_local_decerr t;
        t    = new(env);
        test = t;
      end
      "latency": begin
        bsn_rob_tb_test_latency t;
        t    = new(env);
        test = t;
      end
      "throughput": begin
        bsn_rob_tb_test_throughput t;
        t    = new(env);
        test = t;
      end
      "reset_traffic": begin
        bsn_rob_tb_test_reset_traffic t;
        t    = new(env);
        test = t;
      end
      default: begin
        $display("ERROR unknown test '%s'", name);
        $display("TEST FAILED");
        $finish;
      end
    endcase
    test.run();
    $finish;
  end
endmodule
