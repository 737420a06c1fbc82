// bsn_noc_rst_in: the reset inputs of bsn_noc by tile, for the bound checkers of a shipped top
// (bound into bsn_noc by bsn_noc_chk_bind.sv in a build with BSN_NOC_BINDS). A checker of a port
// is off while the reset input of that port's clock domain is low, which may fall between clock
// edges, two edges before the synchronized reset rises.
// ini_rst_in_n[i]: the reset input of initiator i's agent clock domain (noc_rst_n for a
// synchronous initiator, else agent_rst_n of its agent clock, as bsn_noc picks its clock).
// inv_rst_in_n[k]: the same for the tile of invalidation port k.
// Latency and handshakes: none (wires only).
module bsn_noc_rst_in
  import bsn_pkg::*;
#(
    parameter int unsigned                          MESH_X         = 4,
    parameter int unsigned                          MESH_Y         = 4,
    parameter int unsigned                          NUM_INI        = 12,
    parameter int unsigned                          NUM_AGENT_CLKS = 12,
    parameter node_cfg_t   [MESH_X*MESH_Y-1:0]      NODE_TABLE     = '0,
    parameter node_id_t    [      NUM_INI-1:0]      INI_NODES      = '0,
    parameter logic        [      NUM_INI-1:0][3:0] AGENT_CLK_IDX  = '0,
    parameter int unsigned                          NUM_INV        = 1,
    parameter node_id_t    [      NUM_INV-1:0]      INV_NODES      = '0
) (
    // Reset inputs of bsn_noc, active low
    input logic                      noc_rst_n,
    input logic [NUM_AGENT_CLKS-1:0] agent_rst_n
);

  logic [NUM_INI-1:0] ini_rst_in_n;
  logic [NUM_INV-1:0] inv_rst_in_n;

  for (genvar i = 0; i < NUM_INI; i++) begin : g_ini
    if (NODE_TABLE[INI_NODES[i]].sync) begin : g_sync
      assign ini_rst_in_n[i] = noc_rst_n;
    end else begin : g_async
      assign ini_rst_in_n[i] = agent_rst_n[AGENT_CLK_IDX[i]];
    end
  end

  for (genvar k = 0; k < NUM_INV; k++) begin : g_inv
    assign inv_rst_in_n[k] = ini_rst_in_n[NODE_TABLE[INV_NODES[k]].index];
  end

endmodule
