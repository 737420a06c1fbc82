// bsn_cong_readout: congestion read-out of the register block (CONG_VALUE).
// Function: in the noc_clk domain, a registered multiplexer picks the congestion value of the
// output port that CONG_SEL selects (node and port, as they arrived with the control bundle);
// the value is zero for a node or port number outside the mesh. The value and the selection it
// was taken with cross to apb_clk as status snapshots through bsn_hs_sync, sent back to back,
// and the apb_clk side keeps the latest.
// Latency: the multiplexer output is registered one noc_clk cycle after the selection; a
// snapshot reaches apb_clk SYNC_STAGES + 1 apb_clk edges after its capture; a new snapshot is
// captured once per four-phase handshake.
// Handshakes: none at the ports (levels); the crossing is the four-phase handshake inside
// bsn_hs_sync, with the word held stable in its source register until acknowledged.
module bsn_cong_readout
  import bsn_pkg::*;
  import bsn_regs_pkg::*;
#(
    parameter int unsigned MESH_X = 4,
    parameter int unsigned MESH_Y = 4
) (
    // noc_clk domain: clock, synchronous reset, selection and every port's congestion value
    input  logic                                             noc_clk,
    input  logic                                             noc_rst,
    input  logic  [      CONG_SEL_NODE_W-1:0]                sel_node,
    input  logic  [      CONG_SEL_PORT_W-1:0]                sel_port,
    input  cong_t [        MESH_X*MESH_Y-1:0][NUM_PORTS-1:0] cong_value,
    // apb_clk domain: clock, synchronous reset and the latest snapshot
    input  logic                                             apb_clk,
    input  logic                                             apb_rst,
    output logic  [   CONG_VALUE_VALUE_W-1:0]                value,
    output logic  [CONG_VALUE_SEL_NODE_W-1:0]                value_node,
    output logic  [CONG_VALUE_SEL_PORT_W-1:0]                value_port
);
  localparam int unsigned NUM_NODES = MESH_X * MESH_Y;
  localparam int unsigned SNAP_W = CONG_VALUE_VALUE_W + CONG_VALUE_SEL_NODE_W +
      CONG_VALUE_SEL_PORT_W;

  if (NUM_NODES > 2 ** CONG_SEL_NODE_W || NUM_PORTS > 2 ** CONG_SEL_PORT_W) begin : g_bad_sel
    $error("bsn_cong_readout: the mesh does not fit the CONG_SEL fields");
  end
  if ($bits(
          cong_t
      ) != CONG_VALUE_VALUE_W || CONG_SEL_NODE_W != CONG_VALUE_SEL_NODE_W ||
          CONG_SEL_PORT_W != CONG_VALUE_SEL_PORT_W) begin : g_bad_fields
    $error("bsn_cong_readout: CONG_VALUE fields do not match the congestion value or CONG_SEL");
  end

  // ---------------------------------------------------------------------------------------------
  // noc_clk domain: registered multiplexer
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SEL_NODES = 2 ** CONG_SEL_NODE_W;
  localparam int unsigned SEL_PORTS = 2 ** CONG_SEL_PORT_W;

  // The values padded with zeros to every number the selection fields can hold, so that the
  // selection indexes them directly (a multiplexer tree, zero for a node or port outside).
  cong_t [      SEL_NODES-1:0][SEL_PORTS-1:0] padded;
  cong_t                                      mux_value;
  cong_t                                      value_q;
  logic  [CONG_SEL_NODE_W-1:0]                node_q;
  logic  [CONG_SEL_PORT_W-1:0]                port_q;
  logic                                       snap_ready;

  always_comb begin
    padded = '0;
    for (int n = 0; n < NUM_NODES; n++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        padded[n][p] = cong_value[n][p];
      end
    end
  end

  assign mux_value = padded[sel_node][sel_port];

  // The value register and the selection it was taken with load together every cycle, so the
  // snapshot always pairs a value with its own selection.
  always_ff @(posedge noc_clk) begin
    if (noc_rst) begin
      value_q <= '0;
      node_q  <= '0;
      port_q  <= '0;
    end else begin
      value_q <= mux_value;
      node_q  <= sel_node;
      port_q  <= sel_port;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Crossing to apb_clk: snapshots sent back to back
  // ---------------------------------------------------------------------------------------------
  logic              snap_dst_valid;
  logic [SNAP_W-1:0] snap_dst_data;

  bsn_hs_sync #(
      .WIDTH(SNAP_W)
  ) u_snap_sync (
      .src_clk  (noc_clk),
      .src_rst  (noc_rst),
      .src_valid(1'b1),
      .src_ready(snap_ready),
      .src_data ({port_q, node_q, value_q}),
      .dst_clk  (apb_clk),
      .dst_rst  (apb_rst),
      .dst_valid(snap_dst_valid),
      .dst_data (snap_dst_data)
  );

  // The ready of a source that always offers carries no information.
  logic unused_ready;
  assign unused_ready = snap_ready;

  // ---------------------------------------------------------------------------------------------
  // apb_clk domain: latest snapshot
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge apb_clk) begin
    if (apb_rst) begin
      value      <= '0;
      value_node <= '0;
      value_port <= '0;
    end else if (snap_dst_valid) begin
      {value_port, value_node, value} <= snap_dst_data;
    end
  end

endmodule
