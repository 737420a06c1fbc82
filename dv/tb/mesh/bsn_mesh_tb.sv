// Mesh testbench top: bsn_mesh of the configuration selected at build time (server-mesh by
// default, edge-pair with BSN_TB_EDGE_PAIR defined), an NI-side driver on every local input
// link and a receiver and monitor on every local output link (bsn_mesh_env), the link checkers
// and flit monitors bound into every router, and the test named by +test=<name>. The bench
// prints one final line TEST PASSED or TEST FAILED.
module bsn_mesh_tb
  import bsn_pkg::*;
  import bsn_link_pkg::*;
  import bsn_mesh_tb_pkg::*;
();
  timeunit 1ns; timeprecision 1ps;

`ifdef BSN_TB_EDGE_PAIR
  localparam int unsigned MESH_X = bsn_cfg_edge_pair_pkg::MESH_X;
  localparam int unsigned MESH_Y = bsn_cfg_edge_pair_pkg::MESH_Y;
  localparam int unsigned FLIT_W = bsn_cfg_edge_pair_pkg::FLIT_W;
  localparam int unsigned VC_DEPTH = bsn_cfg_edge_pair_pkg::VC_DEPTH;
  localparam int unsigned SA_AGE_BOUND = bsn_cfg_edge_pair_pkg::SA_AGE_BOUND;
  localparam int unsigned HOT_NODE = bsn_cfg_edge_pair_pkg::TGT_NODES[0];
`else
  localparam int unsigned MESH_X = bsn_cfg_server_mesh_pkg::MESH_X;
  localparam int unsigned MESH_Y = bsn_cfg_server_mesh_pkg::MESH_Y;
  localparam int unsigned FLIT_W = bsn_cfg_server_mesh_pkg::FLIT_W;
  localparam int unsigned VC_DEPTH = bsn_cfg_server_mesh_pkg::VC_DEPTH;
  localparam int unsigned SA_AGE_BOUND = bsn_cfg_server_mesh_pkg::SA_AGE_BOUND;
  localparam int unsigned HOT_NODE = bsn_cfg_server_mesh_pkg::TGT_NODES[0];
`endif
  localparam int unsigned NumNodes = MESH_X * MESH_Y;

  logic                                clk;
  logic                                rst;
  cong_t                               cong_base;
  cong_t [NumNodes-1:0][NUM_PORTS-1:0] cong_value;

  bsn_link_if #(.FLIT_W(FLIT_W)) in_if[NumNodes] ();
  bsn_link_if #(.FLIT_W(FLIT_W)) out_if[NumNodes] ();

  bsn_mesh #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .FLIT_W      (FLIT_W),
      .VC_DEPTH    (VC_DEPTH),
      .SA_AGE_BOUND(SA_AGE_BOUND)
  ) u_dut (
      .clk       (clk),
      .rst       (rst),
      .local_in  (in_if),
      .local_out (out_if),
      .cong_base (cong_base),
      .cong_value(cong_value)
  );

  bsn_link_port_base in_port [NumNodes];
  bsn_link_port_base out_port[NumNodes];
  bsn_mesh_env       env;

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    initial begin
      bsn_link_port #(FLIT_W) pi;
      bsn_link_port #(FLIT_W) po;
      pi          = new(in_if[n]);
      po          = new(out_if[n]);
      in_port[n]  = pi;
      out_port[n] = po;
    end
  end

  initial clk = 1'b0;
  always #0.8 clk = ~clk;

  // cong_value of every router is checked by its bound flit monitor.
  always @(posedge clk) begin
    rst <= (env == null) || env.rst_req;
    if (env != null) env.tick(rst);
    cong_base <= cong_t'((env == null) ? CONG_BASE_RESET : env.cong_base);
  end

  initial begin
    string        name;
    int unsigned  seed;
    bsn_mesh_test t;
    #0.1;
    env = new(MESH_X, MESH_Y, FLIT_W, VC_DEPTH);
    for (int n = 0; n < NumNodes; n++) begin
      env.add_in(n, $sformatf("node%0d_in", n), in_port[n]);
      env.add_out(n, $sformatf("node%0d_out", n), out_port[n]);
    end
    if (!$value$plusargs("test=%s", name)) name = "uniform_random";
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("bsn_mesh_tb: %0dx%0d mesh, FLIT_W %0d, VC_DEPTH %0d, test %s", MESH_X, MESH_Y,
             FLIT_W, VC_DEPTH, name);
    case (name)
      "uniform_random": begin
        bsn_mesh_test_uniform_random c;
        c = new(env);
        t = c;
      end
      "hotspot_flits": begin
        bsn_mesh_test_hotspot_flits c;
        c = new(env, HOT_NODE);
        t = c;
      end
      "transpose": begin
        bsn_mesh_test_transpose c;
        c = new(env);
        t = c;
      end
      "reset_traffic": begin
        bsn_mesh_test_reset_traffic c;
        c = new(env);
        t = c;
      end
      "zero_load_latency": begin
        bsn_mesh_test_zero_load_latency c;
        c = new(env);
        t = c;
      end
      "credit_loop": begin
        bsn_mesh_test_credit_loop c;
        c = new(env);
        t = c;
      end
      "throughput": begin
        bsn_mesh_test_throughput c;
        c = new(env);
        t = c;
      end
      "adaptive_hotspot": begin
        bsn_mesh_test_adaptive_hotspot c;
        c = new(env);
        t = c;
      end
      "deadlock_cycle": begin
        bsn_mesh_test_deadlock_cycle c;
        c = new(env);
        t = c;
      end
      "deadlock_random": begin
        bsn_mesh_test_deadlock_random c;
        c = new(env);
        t = c;
      end
      default: begin
        tb_error($sformatf("unknown test %s", name));
        env.finish();
      end
    endcase
    env.reset(8);
    t.run();
    env.finish();
  end

endmodule
