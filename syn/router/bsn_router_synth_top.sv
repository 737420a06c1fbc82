// bsn_router_synth_top: flat-port wrapper of one bsn_router for synthesis and timing.
// Function: brings every field of the five input and five output links of one router out to
// packed arrays indexed by port (L, N, E, S, W), and its position straps out to inputs, so that
// its timing covers every position with the built ports. Defaults: server-mesh, all five ports
// built (the routers inside the mesh, such as (1, 1)). As in bsn_mesh, the router runs on the
// gated clock of its clock gate (bsn_clk_gate, the platform's ICG cell) with the enable from its
// gating controller (bsn_rtr_pm, on the ungated clock), whose handshake ports are brought out too.
// Latency: that of bsn_router. Handshakes: those of bsn_link_if and bsn_pm_if.
module bsn_router_synth_top
  import bsn_pkg::*;
#(
    parameter int unsigned                 MESH_X       = 4,
    parameter int unsigned                 MESH_Y       = 4,
    parameter logic        [NUM_PORTS-1:0] PORTS_BUILT  = '1,
    parameter int unsigned                 FLIT_W       = 128,
    parameter int unsigned                 VC_DEPTH     = 4,
    parameter int unsigned                 SA_AGE_BOUND = 16
) (
    // Clock and synchronous reset
    input  logic                                    clk,
    input  logic                                    rst,
    // Position straps of the router
    input  coord_t                                  tile_x,
    input  coord_t                                  tile_y,
    // Node bypass: applied fault configuration, bypass ports (registers of the mesh in use)
    input  byp_cfg_t                                fault_cfg,
    input  logic     [NUM_PORTS-1:0]                byp_in,
    // Input links: flits in, credits out
    input  logic     [NUM_PORTS-1:0]                in_valid,
    input  logic     [NUM_PORTS-1:0][          1:0] in_ftype,
    input  logic     [NUM_PORTS-1:0][     VC_W-1:0] in_vc,
    input  logic     [NUM_PORTS-1:0][   FLIT_W-1:0] in_data,
    input  logic     [NUM_PORTS-1:0][ FLIT_W/8-1:0] in_side,
    input  logic     [NUM_PORTS-1:0][FLIT_W/64-1:0] in_dpar,
    input  logic     [NUM_PORTS-1:0][FLIT_W/64-1:0] in_poison,
    output logic     [NUM_PORTS-1:0]                in_crd_valid,
    output logic     [NUM_PORTS-1:0][     VC_W-1:0] in_crd_vc,
    // Output links: flits out, credits in
    output logic     [NUM_PORTS-1:0]                out_valid,
    output logic     [NUM_PORTS-1:0][          1:0] out_ftype,
    output logic     [NUM_PORTS-1:0][     VC_W-1:0] out_vc,
    output logic     [NUM_PORTS-1:0][   FLIT_W-1:0] out_data,
    output logic     [NUM_PORTS-1:0][ FLIT_W/8-1:0] out_side,
    output logic     [NUM_PORTS-1:0][FLIT_W/64-1:0] out_dpar,
    output logic     [NUM_PORTS-1:0][FLIT_W/64-1:0] out_poison,
    input  logic     [NUM_PORTS-1:0]                out_crd_valid,
    input  logic     [NUM_PORTS-1:0][     VC_W-1:0] out_crd_vc,
    // Congestion values of the output ports (the base is the reset value of CONG_BASE)
    output cong_t    [NUM_PORTS-1:0]                cong_value,
    input  logic     [         15:0]                idle_time,
    input  logic                                    cnt_clear,
    input  logic                                    hold_run,
    output logic     [NUM_PORTS-1:0]                in_sleep_req,
    input  logic     [NUM_PORTS-1:0]                in_sleep_ack,
    input  logic     [NUM_PORTS-1:0]                in_wake,
    input  logic     [NUM_PORTS-1:0]                out_sleep_req,
    output logic     [NUM_PORTS-1:0]                out_sleep_ack,
    output logic     [NUM_PORTS-1:0]                out_wake,
    output logic                                    asleep,
    output logic                                    idle_q,
    output logic     [         31:0]                gated_cnt,
    output logic                                    gated_sat,
    // Header check enable and the header error event of every input port with its VC
    input  logic                                    hpar_en,
    output logic     [NUM_PORTS-1:0]                hdr_err,
    output logic     [NUM_PORTS-1:0][     VC_W-1:0] hdr_err_vc
);

  logic                 gclk;
  logic                 rtr_clk_en;
  logic                 idle;
  logic [NUM_PORTS-1:0] out_hold;
  logic [NUM_PORTS-1:0] out_want;
  logic [NUM_PORTS-1:0] out_busy;
  vc_t                  err_vc     [NUM_PORTS];

  bsn_rtr_pm #(
      .PORTS_BUILT(PORTS_BUILT),
      .IDLE_W     (16),
      .CNT_W      (32)
  ) u_rtr_pm (
      .clk          (clk),
      .rst          (rst),
      .idle_time    (idle_time),
      .cnt_clear    (cnt_clear),
      .hold_run     (hold_run),
      .rtr_idle     (idle),
      .out_valid    (out_busy),
      .out_want     (out_want),
      .out_hold     (out_hold),
      .in_sleep_req (in_sleep_req),
      .in_sleep_ack (in_sleep_ack),
      .in_wake      (in_wake),
      .out_sleep_req(out_sleep_req),
      .out_sleep_ack(out_sleep_ack),
      .out_wake     (out_wake),
      .clk_en       (rtr_clk_en),
      .asleep       (asleep),
      .idle_q       (idle_q),
      .gated_cnt    (gated_cnt),
      .gated_sat    (gated_sat)
  );

  bsn_clk_gate u_rtr_cg (
      .clk    (clk),
      .en     (rtr_clk_en),
      .test_en(1'b0),
      .gclk   (gclk)
  );

  bsn_link_if #(.FLIT_W(FLIT_W)) in_link[NUM_PORTS] ();
  bsn_link_if #(.FLIT_W(FLIT_W)) out_link[NUM_PORTS] ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign in_link[p].valid      = in_valid[p];
    assign in_link[p].ftype      = flit_type_e'(in_ftype[p]);
    assign in_link[p].vc         = in_vc[p];
    assign in_link[p].data       = in_data[p];
    assign in_link[p].side       = in_side[p];
    assign in_link[p].dpar       = in_dpar[p];
    assign in_link[p].poison     = in_poison[p];
    assign in_crd_valid[p]       = in_link[p].crd_valid;
    assign in_crd_vc[p]          = in_link[p].crd_vc;
    assign out_valid[p]          = out_link[p].valid;
    assign out_ftype[p]          = out_link[p].ftype;
    assign out_vc[p]             = out_link[p].vc;
    assign out_data[p]           = out_link[p].data;
    assign out_side[p]           = out_link[p].side;
    assign out_dpar[p]           = out_link[p].dpar;
    assign out_poison[p]         = out_link[p].poison;
    assign out_link[p].crd_valid = out_crd_valid[p];
    assign out_link[p].crd_vc    = out_crd_vc[p];
    assign hdr_err_vc[p]         = err_vc[p];
  end

  bsn_router #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .PORTS_BUILT (PORTS_BUILT),
      .FLIT_W      (FLIT_W),
      .VC_DEPTH    (VC_DEPTH),
      .SA_AGE_BOUND(SA_AGE_BOUND)
  ) u_router (
      .clk       (gclk),
      .rst       (rst),
      .tile_x    (tile_x),
      .tile_y    (tile_y),
      .fault_cfg (fault_cfg),
      .byp_in    (byp_in),
      .cong_base (cong_t'(CONG_BASE_RESET)),
      .cong_value(cong_value),
      .in_link   (in_link),
      .out_link  (out_link),
      .out_hold  (out_hold),
      .out_want  (out_want),
      .out_busy  (out_busy),
      .idle      (idle),
      .hpar_en   (hpar_en),
      .hdr_err   (hdr_err),
      .hdr_err_vc(err_vc)
  );

endmodule
