// bsn_router_free_top: flat-port wrapper of bsn_router alone (no power manager, no clock gate,
// the congestion base an input) for the mixed-level gate check (syn/pnr_gate.sh GATE_UNIT=router).
// Latency and handshakes: those of bsn_router.
module bsn_router_free_top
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
    input  cong_t                                   cong_base,
    input  logic     [NUM_PORTS-1:0]                out_hold,
    output logic     [NUM_PORTS-1:0]                out_want,
    output logic     [NUM_PORTS-1:0]                out_busy,
    output logic                                    idle,
    // Header check enable and the header error event of every input port with its VC
    input  logic                                    hpar_en,
    output logic     [NUM_PORTS-1:0]                hdr_err,
    output logic     [NUM_PORTS-1:0][     VC_W-1:0] hdr_err_vc_flat
);

  vc_t err_vc[NUM_PORTS];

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
    assign hdr_err_vc_flat[p]    = err_vc[p];
  end

  bsn_router #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .PORTS_BUILT (PORTS_BUILT),
      .FLIT_W      (FLIT_W),
      .VC_DEPTH    (VC_DEPTH),
      .SA_AGE_BOUND(SA_AGE_BOUND)
  ) u_router (
      .clk       (clk),
      .rst       (rst),
      .tile_x    (tile_x),
      .tile_y    (tile_y),
      .fault_cfg (fault_cfg),
      .byp_in    (byp_in),
      .cong_base (cong_base),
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
