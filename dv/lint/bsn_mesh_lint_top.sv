// bsn_mesh_lint_top: flat-port wrapper of bsn_mesh for lint and elaboration at fixed parameters.
// Function: one bsn_link_if per node and direction, every field brought out to a packed array
// indexed by node id. Defaults are the server-mesh configuration; edge-pair is checked with
// parameter overrides (MESH_X=2, MESH_Y=2, FLIT_W=64, VC_DEPTH=2).
// Latency: that of bsn_mesh. Handshakes: those of bsn_link_if.
module bsn_mesh_lint_top
  import bsn_pkg::*;
#(
    parameter int unsigned MESH_X       = 4,
    parameter int unsigned MESH_Y       = 4,
    parameter int unsigned FLIT_W       = 128,
    parameter int unsigned VC_DEPTH     = 4,
    parameter int unsigned SA_AGE_BOUND = 16
) (
    // Clock and synchronous reset
    input  logic                                     clk,
    input  logic                                     rst,
    // Flits from the NIs, credits back to them
    input  logic  [MESH_X*MESH_Y-1:0]                in_valid,
    input  logic  [MESH_X*MESH_Y-1:0][          1:0] in_ftype,
    input  logic  [MESH_X*MESH_Y-1:0][     VC_W-1:0] in_vc,
    input  logic  [MESH_X*MESH_Y-1:0][   FLIT_W-1:0] in_data,
    input  logic  [MESH_X*MESH_Y-1:0][ FLIT_W/8-1:0] in_side,
    output logic  [MESH_X*MESH_Y-1:0]                in_crd_valid,
    output logic  [MESH_X*MESH_Y-1:0][     VC_W-1:0] in_crd_vc,
    // Flits to the NIs, credits from them
    output logic  [MESH_X*MESH_Y-1:0]                out_valid,
    output logic  [MESH_X*MESH_Y-1:0][          1:0] out_ftype,
    output logic  [MESH_X*MESH_Y-1:0][     VC_W-1:0] out_vc,
    output logic  [MESH_X*MESH_Y-1:0][   FLIT_W-1:0] out_data,
    output logic  [MESH_X*MESH_Y-1:0][ FLIT_W/8-1:0] out_side,
    input  logic  [MESH_X*MESH_Y-1:0]                out_crd_valid,
    input  logic  [MESH_X*MESH_Y-1:0][     VC_W-1:0] out_crd_vc,
    // Congestion values of every router port, index [node][port]
    output cong_t [MESH_X*MESH_Y-1:0][NUM_PORTS-1:0] cong_value,
    // Clock gating: settings, local sleep handshakes, router state and counters
    input  logic  [             15:0]                idle_time,
    input  logic                                     cnt_clear,
    output logic  [MESH_X*MESH_Y-1:0]                local_sleep_req,
    input  logic  [MESH_X*MESH_Y-1:0]                local_sleep_ack,
    input  logic  [MESH_X*MESH_Y-1:0]                local_wake,
    output logic  [MESH_X*MESH_Y-1:0]                rtr_asleep,
    output logic  [MESH_X*MESH_Y-1:0]                rtr_idle,
    output logic  [MESH_X*MESH_Y-1:0][         31:0] gated_cnt,
    output logic                                     gated_sat
);

  localparam int unsigned NumNodes = MESH_X * MESH_Y;

  bsn_link_if #(.FLIT_W(FLIT_W)) local_in[NumNodes] ();
  bsn_link_if #(.FLIT_W(FLIT_W)) local_out[NumNodes] ();

  for (genvar n = 0; n < NumNodes; n++) begin : g_node
    assign local_in[n].valid      = in_valid[n];
    assign local_in[n].ftype      = flit_type_e'(in_ftype[n]);
    assign local_in[n].vc         = in_vc[n];
    assign local_in[n].data       = in_data[n];
    assign local_in[n].side       = in_side[n];
    assign in_crd_valid[n]        = local_in[n].crd_valid;
    assign in_crd_vc[n]           = local_in[n].crd_vc;
    assign out_valid[n]           = local_out[n].valid;
    assign out_ftype[n]           = local_out[n].ftype;
    assign out_vc[n]              = local_out[n].vc;
    assign out_data[n]            = local_out[n].data;
    assign out_side[n]            = local_out[n].side;
    assign local_out[n].crd_valid = out_crd_valid[n];
    assign local_out[n].crd_vc    = out_crd_vc[n];
  end

  bsn_mesh #(
      .MESH_X      (MESH_X),
      .MESH_Y      (MESH_Y),
      .FLIT_W      (FLIT_W),
      .VC_DEPTH    (VC_DEPTH),
      .SA_AGE_BOUND(SA_AGE_BOUND)
  ) u_mesh (
      .clk            (clk),
      .rst            (rst),
      .cong_base      (cong_t'(CONG_BASE_RESET)),
      .cong_value     (cong_value),
      .local_in       (local_in),
      .local_out      (local_out),
      .idle_time      (idle_time),
      .cnt_clear      (cnt_clear),
      .local_sleep_req(local_sleep_req),
      .local_sleep_ack(local_sleep_ack),
      .local_wake     (local_wake),
      .rtr_asleep     (rtr_asleep),
      .rtr_idle       (rtr_idle),
      .gated_cnt      (gated_cnt),
      .gated_sat      (gated_sat)
  );

endmodule
