// Mesh testbench top: bsn_mesh of the configuration selected at build time (server-mesh by
// default, edge-pair with BSN_TB_EDGE_PAIR defined), an NI-side driver on every local input
// link and a receiver and monitor on every local output link (bsn_mesh_env), the link checkers
// and flit monitors bound into every router, and the test named by +test=<name>. The bench
// prints one final line TEST PASSED or TEST FAILED. Clock gating: idle_time from +pm_idle=<n>
// (default 0: gating off) or the test; the NI side of every local sleep handshake and the
// bench's accounting of every router's gated clock are bsn_mesh_pm's.
module bsn_mesh_tb
  import bsn_pkg::*;
  import bsn_router_pkg::*;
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
  // The failed router of byp_throughput: an interior one (node 5 of the 4 x 4 mesh; edge-pair
  // has none, node 1 there)
  localparam int unsigned BypThrNode = (MESH_X > 2 && MESH_Y > 2) ? MESH_X + 1 : 1;

  logic                                   clk;
  logic                                   rst;
  cong_t                                  cong_base;
  cong_t    [NumNodes-1:0][NUM_PORTS-1:0] cong_value;

  logic     [        15:0]                idle_time;
  logic     [NumNodes-1:0]                local_sleep_req;
  logic     [NumNodes-1:0]                local_sleep_ack;
  logic     [NumNodes-1:0]                local_wake;
  logic     [NumNodes-1:0]                rtr_asleep;
  logic     [NumNodes-1:0]                rtr_idle;
  logic     [NumNodes-1:0][         31:0] gated_cnt;
  logic                                   gated_sat;
  // Node bypass: the fault map and configuration the bench applies (env fields)
  logic     [NumNodes-1:0]                fault_map;
  byp_cfg_t                               fault_cfg;

  bsn_link_if #(.FLIT_W(FLIT_W)) in_if[NumNodes] ();
  bsn_link_if #(.FLIT_W(FLIT_W)) out_if[NumNodes] ();

  bsn_mesh #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .FLIT_W      (FLIT_W),
      .VC_DEPTH    (VC_DEPTH),
      .SA_AGE_BOUND(SA_AGE_BOUND)
  ) u_dut (
      .clk            (clk),
      .rst            (rst),
      .local_in       (in_if),
      .local_out      (out_if),
      .cong_base      (cong_base),
      .fault_map      (fault_map),
      .fault_cfg      (fault_cfg),
      .cong_value     (cong_value),
      .idle_time      (idle_time),
      .cnt_clear      (1'b0),
      .local_sleep_req(local_sleep_req),
      .local_sleep_ack(local_sleep_ack),
      .local_wake     (local_wake),
      .rtr_asleep     (rtr_asleep),
      .rtr_idle       (rtr_idle),
      .gated_cnt      (gated_cnt),
      .gated_sat      (gated_sat)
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

  // cong_value of every router is checked by its bound flit monitor. The NI side of each local
  // sleep handshake is computed around the agents' tick (it masks the drivers' credits).
  always @(posedge clk) begin
    logic [NumNodes-1:0] want;
    logic [NumNodes-1:0] ack;
    logic [NumNodes-1:0] wake;
    rst <= (env == null) || env.rst_req;
    want = '0;
    ack  = '0;
    wake = '0;
    if (env != null) begin
      for (int n = 0; n < NumNodes; n++) begin
        bit w;
        env.pm.ni_pre(n, rst, w);
        want[n] = w;
      end
      env.tick(rst);
      for (int n = 0; n < NumNodes; n++) begin
        bit a;
        bit k;
        env.pm.ni_post(n, rst, local_sleep_req[n], want[n], a, k);
        ack[n]  = a;
        wake[n] = k;
      end
    end
    local_sleep_ack <= ack;
    local_wake      <= wake;
    cong_base       <= cong_t'((env == null) ? CONG_BASE_RESET : env.cong_base);
    idle_time       <= 16'((env == null) ? 0 : env.pm.idle_time);
    fault_map       <= (env == null) ? '0 : NumNodes'(env.fault_map);
    fault_cfg       <= (env == null) ? '0 : env.fault_cfg;
  end

  // Clock-gating accounting of every router, in the middle of each cycle (the values its next
  // gated edge would sample), and its gated clock's edges.
  for (genvar n = 0; n < NumNodes; n++) begin : g_pm_obs
    localparam logic [NUM_PORTS-1:0] Built = ports_built(MESH_X, MESH_Y, n % MESH_X, n / MESH_X);
    always @(posedge u_dut.g_node[n].gclk) begin
      if (env != null) env.pm.gclk_edge(n);
    end
    always @(negedge clk) begin
      if (env != null) begin
        env.pm.observe(n, rst, u_dut.rtr_clk_en[n], int'(u_dut.g_node[n].u_rtr_pm.state_q),
                       int'(u_dut.g_node[n].u_rtr_pm.idle_cnt_q), {
                       u_dut.g_node[n].rin[4].valid,
                       u_dut.g_node[n].rin[3].valid,
                       u_dut.g_node[n].rin[2].valid,
                       u_dut.g_node[n].rin[1].valid,
                       u_dut.g_node[n].rin[0].valid
                       }, {
                       u_dut.g_node[n].rin[4].crd_valid,
                       u_dut.g_node[n].rin[3].crd_valid,
                       u_dut.g_node[n].rin[2].crd_valid,
                       u_dut.g_node[n].rin[1].crd_valid,
                       u_dut.g_node[n].rin[0].crd_valid
                       }, u_dut.g_node[n].in_sleep_ack, u_dut.g_node[n].in_wake, {
                       u_dut.g_node[n].rout[4].crd_valid,
                       u_dut.g_node[n].rout[3].crd_valid,
                       u_dut.g_node[n].rout[2].crd_valid,
                       u_dut.g_node[n].rout[1].crd_valid,
                       u_dut.g_node[n].rout[0].crd_valid
                       }, u_dut.g_node[n].u_rtr_pm.out_sleep_req, Built, gated_cnt[n]);
      end
    end
  end

  // Node bypass, on the ungated clock: no flit on any input link of a router whose fault-map bit
  // the bench applied (it would enter the failed router); the cycles so watched are counted for
  // the tests' report.
  for (genvar n = 0; n < NumNodes; n++) begin : g_byp_obs
    logic [NUM_PORTS-1:0] in_valid;
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign in_valid[p] = u_dut.g_node[n].rin[p].valid;
    end
    always @(negedge clk) begin
      if (env != null && !rst && fault_map[n]) begin
        env.byp_watch++;
        if (in_valid != '0)
          tb_error($sformatf("node %0d: flit on inputs %b of the failed router", n, in_valid));
      end
    end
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
      env.add_pm(n);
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
      "byp_throughput": begin
        bsn_mesh_test_throughput c;
        c          = new(env);
        c.byp_node = BypThrNode;
        t          = c;
      end
      "byp_all": begin
        bsn_mesh_test_byp_all c;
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
      "pm_phases": begin
        bsn_mesh_test_pm_phases c;
        c = new(env);
        t = c;
      end
      "pm_wake2": begin
        bsn_mesh_test_pm_wake2 c;
        c = new(env);
        t = c;
      end
      "pm_random": begin
        bsn_mesh_test_pm_random c;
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
